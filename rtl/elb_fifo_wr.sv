// Output FIFO write side: block admission, entry tags and the write pointers
//
// A beat spends one cycle in the admission register and is written into the RAM on the
// next edge. At an eligible block start we check, against the read pointer as seen here,
// that the whole block fits. An admitted block is written to its full length whatever the
// aligner does next, and a block that does not fit is dropped whole and stops admission
// until the next frame start. A block whose first beat does not follow a written beat is
// tagged as the first after a break.
module elb_fifo_wr
  import elb_pkg::*;
(
    input  logic                         clk,
    input  logic      [             2:0] rst_n,
    input  out_beat_t                    corr_fifo_beat,
    input  logic                         align_beat_locked,
    input  logic                         align_beat_frame_start,
    input  logic                         align_beat_block_start,
    input  logic      [ BLOCK_LEN_W-1:0] align_block_len,
    output logic                         wr_ram_en,
    output logic      [ FIFO_ADDR_W-1:0] wr_ram_addr,
    output logic      [      BEAT_W-1:0] wr_ram_data,
    output fifo_tag_t [  FIFO_DEPTH-1:0] wr_rd_tags,
    output logic      [  FIFO_PTR_W-1:0] wr_rd_ptr_gray,
    output logic      [  FIFO_PTR_W-1:0] wr_rd_end_count_gray,
    output logic                         wr_rd_reset_req,
    output logic                         wr_rd_reset_ack,
    input  logic      [  FIFO_PTR_W-1:0] rd_wr_ptr_gray,
    input  logic                         rd_wr_reset_req,
    input  logic                         rd_wr_reset_ack,
    output logic                         wr_overflow_pulse,
    output logic      [DROP_COUNT_W-1:0] wr_drop_count
);

  localparam int unsigned FREE_W = FIFO_PTR_W + 1;
  localparam logic [FREE_W-1:0] FREE_MAX = FREE_W'(FIFO_DEPTH);
  localparam logic [BLOCK_LEN_W-1:0] ONE_BEAT = BLOCK_LEN_W'(1);

  // The tags sit beside the RAM data and, like it, keep no reset. The read side samples
  // them from the other clock domain, and a reset here could otherwise change a tag that
  // it is reading just before it learns of the reset.
  localparam logic [2:0] TAG_RST_N = 3'b111;

  // Free entries, signed, without and with the beat in the admission register
  typedef struct packed {
    logic [FREE_W-1:0] idle;
    logic [FREE_W-1:0] busy;
  } free_t;

  localparam free_t FREE_RESET = '{idle: FREE_MAX, busy: FREE_MAX - FREE_W'(1)};

  logic                         link_up;
  logic      [  FIFO_PTR_W-1:0] rd_ptr_sync_gray;
  logic      [  FIFO_PTR_W-1:0] rd_ptr_sync_bin;

  logic      [  FIFO_PTR_W-1:0] wr_ptr_gray_q;
  logic      [  FIFO_PTR_W-1:0] wr_ptr_bin_q;
  logic      [  FIFO_PTR_W-1:0] wr_ptr_next_bin;
  logic                         wr_ptr_load;
  logic      [  FIFO_PTR_W-1:0] end_count_gray_q;
  logic      [ BLOCK_LEN_W-1:0] remain_q;
  logic      [ BLOCK_LEN_W-1:0] remain_d;
  logic                         chain_q;
  logic                         chain_d;
  logic                         overflow_q;
  logic      [DROP_COUNT_W-1:0] drop_count_q;

  logic      [  FIFO_PTR_W-1:0] used_idle;
  logic      [  FIFO_PTR_W-1:0] used_busy;
  free_t                        free_d;
  free_t                        free_q;

  logic                         room_idle_s0;
  logic                         room_busy_s0;
  logic                         room_s0;
  logic                         in_block_s0;
  logic                         eligible_s0;
  logic                         start_s0;
  logic                         drop_s0;
  logic                         admit_s0;
  logic                         last_s0;
  fifo_tag_t                    tag_s0;

  logic                         admit_s1;
  fifo_tag_t                    tag_s1;
  logic      [      BEAT_W-1:0] beat_s1;

  fifo_tag_t [  FIFO_DEPTH-1:0] tag_q;

  // Reset handshake with the read side
  elb_fifo_link u_link (
      .clk           (clk),
      .rst_n         (rst_n),
      .peer_reset_req(rd_wr_reset_req),
      .peer_reset_ack(rd_wr_reset_ack),
      .reset_req     (wr_rd_reset_req),
      .reset_ack     (wr_rd_reset_ack),
      .link_up       (link_up)
  );

  // Read pointer as it will be seen in the next cycle. Nothing uses it before the free
  // count register below, which keeps the cycle that lets the link flags announce a peer
  // reset before a pointer garbled by it can matter.
  elb_ptr_sync #(
      .WIDTH(FIFO_PTR_W)
  ) u_rd_ptr_sync (
      .clk     (clk),
      .rst_n   (rst_n),
      .async_in(rd_wr_ptr_gray),
      .sync_out(rd_ptr_sync_gray)
  );

  assign rd_ptr_sync_bin = gray_to_bin(rd_ptr_sync_gray);

  // Write pointer, binary and Gray, cleared while the link is down
  assign wr_ptr_load = admit_s1 || !link_up;
  assign wr_ptr_next_bin = !link_up ? '0 : wr_ptr_bin_q + FIFO_PTR_W'(admit_s1);

  elb_tmr_reg #(
      .WIDTH(FIFO_PTR_W)
  ) u_wr_ptr (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(wr_ptr_load),
      .d     (bin_to_gray(wr_ptr_next_bin)),
      .q     (wr_ptr_gray_q)
  );

  elb_tmr_reg #(
      .WIDTH(FIFO_PTR_W)
  ) u_wr_ptr_bin (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(wr_ptr_load),
      .d     (wr_ptr_next_bin),
      .q     (wr_ptr_bin_q)
  );

  // Free entries for the next cycle. The admission register may then hold one more beat,
  // so both cases are kept and the room check only picks one.
  assign used_idle = wr_ptr_next_bin - rd_ptr_sync_bin;
  assign used_busy = used_idle + FIFO_PTR_W'(1);
  assign free_d = '{idle: FREE_MAX - {1'b0, used_idle}, busy: FREE_MAX - {1'b0, used_busy}};

  elb_tmr_reg #(
      .WIDTH      ($bits(free_t)),
      .RESET_VALUE(FREE_RESET)
  ) u_free (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(1'b1),
      .d     (free_d),
      .q     (free_q)
  );

  // Room check, counting the beat in the admission register
  assign room_idle_s0 = !free_q.idle[FREE_W-1]
                     && (FIFO_PTR_W'(align_block_len) <= free_q.idle[FIFO_PTR_W-1:0]);
  assign room_busy_s0 = !free_q.busy[FREE_W-1]
                     && (FIFO_PTR_W'(align_block_len) <= free_q.busy[FIFO_PTR_W-1:0]);
  assign room_s0 = admit_s1 ? room_busy_s0 : room_idle_s0;

  // Admission
  assign in_block_s0 = remain_q != '0;
  assign eligible_s0 = link_up && align_beat_locked && align_beat_block_start && !in_block_s0
                    && (align_beat_frame_start || chain_q);
  assign start_s0 = eligible_s0 && room_s0;
  assign drop_s0 = eligible_s0 && !room_s0;
  assign admit_s0 = link_up && (start_s0 || in_block_s0);
  assign last_s0 = in_block_s0 ? (remain_q == ONE_BEAT) : (align_block_len == ONE_BEAT);

  // The beat before a block start sits in the admission register, so a block follows the
  // stream without a gap exactly when that beat is being written. Lock, a drop and a reset
  // or link loss of either side all leave at least one beat unwritten before the next start.
  assign tag_s0 = '{
          after_break: start_s0 && !admit_s1,
          block_start: start_s0,
          block_end: admit_s0 && last_s0
      };

  always_comb begin
    if (!link_up) begin
      remain_d = '0;
    end else if (start_s0) begin
      remain_d = align_block_len - ONE_BEAT;
    end else if (in_block_s0) begin
      remain_d = remain_q - ONE_BEAT;
    end else begin
      remain_d = '0;
    end
  end

  // A dropped block, a block start inside a block and loss of lock all break the chain
  always_comb begin
    if (!link_up || !align_beat_locked) begin
      chain_d = 1'b0;
    end else if (align_beat_block_start) begin
      chain_d = start_s0;
    end else begin
      chain_d = chain_q;
    end
  end

  elb_tmr_reg #(
      .WIDTH(BLOCK_LEN_W)
  ) u_remain (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(1'b1),
      .d     (remain_d),
      .q     (remain_q)
  );

  elb_tmr_reg #(
      .WIDTH(1)
  ) u_chain (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(1'b1),
      .d     (chain_d),
      .q     (chain_q)
  );

  // Admission register. The beat and its tag are taken on every cycle and used only when
  // the admit flag is set, which keeps the room check off the enable of 256 data flops.
  elb_tmr_reg #(
      .WIDTH(1)
  ) u_admit (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(1'b1),
      .d     (admit_s0),
      .q     (admit_s1)
  );

  elb_tmr_reg #(
      .WIDTH($bits(fifo_tag_t))
  ) u_tag_s1 (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(1'b1),
      .d     (tag_s0),
      .q     (tag_s1)
  );

  always_ff @(posedge clk) begin
    beat_s1 <= corr_fifo_beat;
  end

  // Completed blocks, cleared while the link is down
  elb_tmr_reg #(
      .WIDTH(FIFO_PTR_W)
  ) u_end_count (
      .clk   (clk),
      .rst_n (rst_n),
      .enable((admit_s1 && tag_s1.block_end) || !link_up),
      .d     (link_up ? bin_to_gray(gray_to_bin(end_count_gray_q) + FIFO_PTR_W'(1)) : '0),
      .q     (end_count_gray_q)
  );

  // Entry tags
  for (genvar entry = 0; entry < FIFO_DEPTH; entry++) begin : gen_tag
    elb_tmr_reg #(
        .WIDTH($bits(fifo_tag_t))
    ) u_tag (
        .clk   (clk),
        .rst_n (TAG_RST_N),
        .enable(admit_s1 && (wr_ptr_bin_q[FIFO_ADDR_W-1:0] == FIFO_ADDR_W'(entry))),
        .d     (tag_s1),
        .q     (tag_q[entry])
    );
  end

  // Overflow event and drop counter
  elb_tmr_reg #(
      .WIDTH(1)
  ) u_overflow (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(1'b1),
      .d     (drop_s0),
      .q     (overflow_q)
  );

  elb_tmr_reg #(
      .WIDTH(DROP_COUNT_W)
  ) u_drop_count (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(drop_s0 && (drop_count_q != '1)),
      .d     (drop_count_q + DROP_COUNT_W'(1)),
      .q     (drop_count_q)
  );

  assign wr_ram_en = admit_s1;
  assign wr_ram_addr = wr_ptr_bin_q[FIFO_ADDR_W-1:0];
  assign wr_ram_data = beat_s1;
  assign wr_rd_tags = tag_q;
  assign wr_rd_ptr_gray = wr_ptr_gray_q;
  assign wr_rd_end_count_gray = end_count_gray_q;
  assign wr_overflow_pulse = overflow_q;
  assign wr_drop_count = drop_count_q;

endmodule
