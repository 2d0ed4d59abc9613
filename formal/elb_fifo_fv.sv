// Output FIFO across its two clocks: write side, read side, pointer crossings, link and RAM
//
// With TWO_CLOCKS set, each clock toggles on the steps of the solver on which its tick input
// is set, so the two clocks keep no fixed ratio. Without it both sides run on one clock,
// which reaches much deeper for the same effort. Each side leaves reset on its own first
// clock edge. Only the low DATA_W bits of a beat are kept, since the design never looks
// inside the data, and the counts of beats written, read and taken do not wrap within the
// depth.
module elb_fifo_fv
  import elb_pkg::*;
#(
    parameter int unsigned DATA_W = 1,
    parameter int unsigned LEN_MAX = 6,
    parameter int unsigned COUNT_W = 6,
    parameter bit          TWO_CLOCKS = 1'b1
) (
    input logic                   clk,
    input logic                   wr_tick,
    input logic                   rd_tick,
    input logic [     DATA_W-1:0] beat_data,
    input logic                   align_locked,
    input logic                   align_frame_start,
    input logic                   align_block_start,
    input logic                   axis_tready,
    input logic [BLOCK_LEN_W-1:0] block_len,
    input logic [    COUNT_W-1:0] tracked
);

  logic                                   wr_clk;
  logic                                   rd_clk;
  logic                                   wr_started_q = 1'b0;
  logic                                   rd_started_q = 1'b0;
  logic      [                 2:0]       wr_rst_n;
  logic      [                 2:0]       rd_rst_n;

  logic      [         BLOCK_LEN_W-1:0]   block_len_q;

  logic                                   wr_ram_en;
  logic      [         FIFO_ADDR_W-1:0]   wr_ram_addr;
  logic      [              BEAT_W-1:0]   wr_ram_data;
  fifo_tag_t [          FIFO_DEPTH-1:0]   wr_rd_tags;
  logic      [          FIFO_PTR_W-1:0]   wr_rd_ptr_gray;
  logic      [          FIFO_PTR_W-1:0]   wr_rd_end_count_gray;
  logic                                   wr_rd_reset_req;
  logic                                   wr_rd_reset_ack;
  logic      [          FIFO_PTR_W-1:0]   rd_wr_ptr_gray;
  logic                                   rd_wr_reset_req;
  logic                                   rd_wr_reset_ack;
  logic                                   wr_overflow_pulse;
  logic      [        DROP_COUNT_W-1:0]   wr_drop_count;
  logic                                   rd_ram_en;
  logic      [         FIFO_ADDR_W-1:0]   rd_ram_addr;
  logic      [              BEAT_W-1:0]   ram_rd_data;
  logic                                   axis_tvalid;
  logic      [              BEAT_W-1:0]   axis_tdata;
  logic      [         AXIS_USER_W-1:0]   axis_tuser;
  logic                                   axis_tlast;
  logic      [          FIFO_PTR_W-1:0]   rd_level;
  logic                                   rd_stream_active;
  logic                                   rd_underflow_pulse;

  // Clocks and resets
  if (TWO_CLOCKS) begin : gen_two_clocks
    elb_fv_clock u_wr_clock (
        .tick(wr_tick),
        .clk (wr_clk)
    );

    elb_fv_clock u_rd_clock (
        .tick(rd_tick),
        .clk (rd_clk)
    );

    always_comb assume (wr_tick || rd_tick);
  end else begin : gen_one_clock
    assign wr_clk = clk;
    assign rd_clk = clk;
  end

  always_ff @(posedge wr_clk) wr_started_q <= 1'b1;
  always_ff @(posedge rd_clk) rd_started_q <= 1'b1;

  assign wr_rst_n = {3{wr_started_q}};
  assign rd_rst_n = {3{rd_started_q}};

  // Block length, any legal value up to LEN_MAX, fixed for the run
  always_ff @(posedge wr_clk) block_len_q <= block_len;

  always_comb begin
    assume (block_len >= BLOCK_LEN_W'(1) && block_len <= BLOCK_LEN_W'(LEN_MAX));
    if (wr_started_q) assume (block_len == block_len_q);
  end

  // A frame start is always a block start
  always_comb assume (!align_frame_start || align_block_start);

  // Design under proof
  elb_fifo_wr u_wr (
      .clk                   (wr_clk),
      .rst_n                 (wr_rst_n),
      .corr_fifo_beat        (out_beat_t'(beat_data)),
      .align_beat_locked     (align_locked),
      .align_beat_frame_start(align_frame_start),
      .align_beat_block_start(align_block_start),
      .align_block_len       (block_len),
      .wr_ram_en             (wr_ram_en),
      .wr_ram_addr           (wr_ram_addr),
      .wr_ram_data           (wr_ram_data),
      .wr_rd_tags            (wr_rd_tags),
      .wr_rd_ptr_gray        (wr_rd_ptr_gray),
      .wr_rd_end_count_gray  (wr_rd_end_count_gray),
      .wr_rd_reset_req       (wr_rd_reset_req),
      .wr_rd_reset_ack       (wr_rd_reset_ack),
      .rd_wr_ptr_gray        (rd_wr_ptr_gray),
      .rd_wr_reset_req       (rd_wr_reset_req),
      .rd_wr_reset_ack       (rd_wr_reset_ack),
      .wr_overflow_pulse     (wr_overflow_pulse),
      .wr_drop_count         (wr_drop_count)
  );

  elb_fifo_rd u_rd (
      .clk                 (rd_clk),
      .rst_n               (rd_rst_n),
      .rd_ram_en           (rd_ram_en),
      .rd_ram_addr         (rd_ram_addr),
      .ram_rd_data         (ram_rd_data),
      .wr_rd_tags          (wr_rd_tags),
      .wr_rd_ptr_gray      (wr_rd_ptr_gray),
      .wr_rd_end_count_gray(wr_rd_end_count_gray),
      .wr_rd_reset_req     (wr_rd_reset_req),
      .wr_rd_reset_ack     (wr_rd_reset_ack),
      .rd_wr_ptr_gray      (rd_wr_ptr_gray),
      .rd_wr_reset_req     (rd_wr_reset_req),
      .rd_wr_reset_ack     (rd_wr_reset_ack),
      .axis_tvalid         (axis_tvalid),
      .axis_tready         (axis_tready),
      .axis_tdata          (axis_tdata),
      .axis_tuser          (axis_tuser),
      .axis_tlast          (axis_tlast),
      .rd_level            (rd_level),
      .rd_stream_active    (rd_stream_active),
      .rd_underflow_pulse  (rd_underflow_pulse)
  );

  // RAM model, one cycle of read latency and no reset
  logic [FIFO_DEPTH-1:0][DATA_W-1:0] ram_q;
  logic [    DATA_W-1:0]             ram_rd_q;

  always_ff @(posedge wr_clk) begin
    for (int unsigned entry = 0; entry < FIFO_DEPTH; entry++) begin
      if (wr_ram_en && wr_ram_addr == FIFO_ADDR_W'(entry)) ram_q[entry] <= wr_ram_data[DATA_W-1:0];
    end
  end

  always_ff @(posedge rd_clk) begin
    if (rd_ram_en) ram_rd_q <= ram_q[rd_ram_addr];
  end

  assign ram_rd_data = BEAT_W'(ram_rd_q);

  // One written beat, picked by the solver, is followed to the stream. Its data is free like
  // every other beat's, so a read of any other entry could show a difference. Blocks enter
  // the RAM whole, so a beat's place in its block is its count modulo the block length.
  logic [COUNT_W-1:0]     tracked_q;
  logic [DATA_W-1:0]      tracked_data_q;

  always_ff @(posedge wr_clk) tracked_q <= tracked;

  always_comb begin
    if (wr_started_q) assume (tracked == tracked_q);
  end

  // Write side reference
  logic [BLOCK_LEN_W-1:0] written_in_block_q = '0;
  logic                   offered_start_q = 1'b0;
  logic [     DATA_W-1:0] offered_data_q;
  logic [    COUNT_W-1:0] written_q = '0;
  logic [    COUNT_W-1:0] ends_written_q = '0;
  logic [ FIFO_PTR_W-1:0] wr_ptr_gray_seen_q = '0;
  logic [ FIFO_PTR_W-1:0] end_count_gray_seen_q = '0;
  logic                   written_first;
  logic                   written_last;
  logic                   wrote_q = 1'b0;
  logic                   tracked_break_q;

  assign written_first = written_in_block_q == '0;
  assign written_last  = written_in_block_q == block_len - BLOCK_LEN_W'(1);

  always_ff @(posedge wr_clk) begin
    offered_start_q <= align_locked && align_block_start;
    offered_data_q  <= beat_data;
    wr_ptr_gray_seen_q <= wr_rd_ptr_gray;
    end_count_gray_seen_q <= wr_rd_end_count_gray;
    wrote_q <= wr_ram_en;
    if (wr_ram_en) begin
      if (written_q == tracked) begin
        tracked_data_q  <= wr_ram_data[DATA_W-1:0];
        tracked_break_q <= written_first && !wrote_q;
      end
      written_q <= written_q + COUNT_W'(1);
      ends_written_q <= ends_written_q + COUNT_W'(written_last);
      written_in_block_q <= written_last ? '0 : written_in_block_q + BLOCK_LEN_W'(1);
    end
  end

  // Read side reference: reads issued and beats taken, with their places in their blocks
  logic [    COUNT_W-1:0] issued_q = '0;
  logic [    COUNT_W-1:0] ends_issued_q = '0;
  logic [BLOCK_LEN_W-1:0] issued_in_block_q = '0;
  logic [    COUNT_W-1:0] taken_q = '0;
  logic [BLOCK_LEN_W-1:0] taken_in_block_q = '0;
  logic [ FIFO_PTR_W-1:0] rd_ptr_gray_seen_q = '0;
  logic                   issued_first;
  logic                   issued_last;
  logic                   taken_last;

  assign issued_first = issued_in_block_q == '0;
  assign issued_last  = issued_in_block_q == block_len - BLOCK_LEN_W'(1);
  assign taken_last   = taken_in_block_q == block_len - BLOCK_LEN_W'(1);

  always_ff @(posedge rd_clk) begin
    rd_ptr_gray_seen_q <= rd_wr_ptr_gray;
    if (rd_ram_en) begin
      issued_q <= issued_q + COUNT_W'(1);
      ends_issued_q <= ends_issued_q + COUNT_W'(issued_last);
      issued_in_block_q <= issued_last ? '0 : issued_in_block_q + BLOCK_LEN_W'(1);
    end
    if (axis_tvalid && axis_tready) begin
      taken_q <= taken_q + COUNT_W'(1);
      taken_in_block_q <= taken_last ? '0 : taken_in_block_q + BLOCK_LEN_W'(1);
    end
  end

  // Blocks enter the RAM whole, on an offered block start, with the beat offered before,
  // and never over an entry that was not read yet
  always_ff @(posedge wr_clk) begin
    if (wr_started_q) begin
      if (written_in_block_q != '0) assert (wr_ram_en);
      if (wr_ram_en && written_first) assert (offered_start_q);
      if (wr_ram_en) begin
        assert (written_q - issued_q < COUNT_W'(FIFO_DEPTH));
        assert (wr_ram_data[DATA_W-1:0] == offered_data_q);
      end
      assert ($countones(wr_rd_ptr_gray ^ wr_ptr_gray_seen_q) <= 1);
      assert ($countones(wr_rd_end_count_gray ^ end_count_gray_seen_q) <= 1);
    end
  end

  // Reads only of written entries, a block released only at the fill level or once its
  // last beat is in, and the stream gives back every beat once, in order, framed
  always_ff @(posedge rd_clk) begin
    if (rd_started_q) begin
      if (rd_ram_en) begin
        assert (written_q != issued_q);
        if (issued_first) begin
          assert (written_q - issued_q >= COUNT_W'(FIFO_FILL_LEVEL)
                  || ends_written_q != ends_issued_q);
        end
      end
      if (axis_tvalid && axis_tready) begin
        assert (written_q != taken_q);
        assert (axis_tuser[0] == (taken_in_block_q == '0));
        assert (!axis_tuser[1] || axis_tuser[0]);
        if (taken_q == tracked) assert (axis_tuser[1] == tracked_break_q);
        assert (axis_tlast == taken_last);
        if (taken_q == tracked) assert (axis_tdata[DATA_W-1:0] == tracked_data_q);
      end
      assert ($countones(rd_wr_ptr_gray ^ rd_ptr_gray_seen_q) <= 1);
    end
  end

  // Reachability of the cases above
  always_ff @(posedge rd_clk) begin
    cover (axis_tvalid && axis_tready && axis_tlast);
  end

  always_ff @(posedge wr_clk) begin
    cover (wr_overflow_pulse);
  end

endmodule
