// Output FIFO read side: block release and the AXI4-Stream master
//
// The block at the head of the FIFO is released when the FIFO holds the fill level or the
// block's last beat, both as seen through the synchronized write side counters, and is then
// read to its end. The RAM answers one cycle after a read, so a two-entry output buffer
// sits behind it, and a read is issued only when the buffer can take its data; this keeps
// one beat per cycle under any tready pattern and holds the presented beat steady.
module elb_fifo_rd
  import elb_pkg::*;
(
    input  logic                        clk,
    input  logic      [            2:0] rst_n,
    output logic                        rd_ram_en,
    output logic      [FIFO_ADDR_W-1:0] rd_ram_addr,
    input  logic      [     BEAT_W-1:0] ram_rd_data,
    input  fifo_tag_t [ FIFO_DEPTH-1:0] wr_rd_tags,
    input  logic      [ FIFO_PTR_W-1:0] wr_rd_ptr_gray,
    input  logic      [ FIFO_PTR_W-1:0] wr_rd_end_count_gray,
    input  logic                        wr_rd_reset_req,
    input  logic                        wr_rd_reset_ack,
    output logic      [ FIFO_PTR_W-1:0] rd_wr_ptr_gray,
    output logic                        rd_wr_reset_req,
    output logic                        rd_wr_reset_ack,
    output logic                        axis_tvalid,
    input  logic                        axis_tready,
    output logic      [     BEAT_W-1:0] axis_tdata,
    output logic      [AXIS_USER_W-1:0] axis_tuser,
    output logic                        axis_tlast,
    output logic      [ FIFO_PTR_W-1:0] rd_level,
    output logic                        rd_stream_active,
    output logic                        rd_underflow_pulse
);

  localparam logic [FIFO_PTR_W-1:0] FILL_LEVEL = FIFO_PTR_W'(FIFO_FILL_LEVEL);
  localparam logic [FIFO_PTR_W-1:0] ONE_ENTRY = FIFO_PTR_W'(1);
  localparam int unsigned OCCUPANCY_W = 2;

  // Control part of a buffer entry or of the read in flight
  typedef struct packed {
    logic      valid;
    fifo_tag_t tag;
  } entry_ctrl_t;

  // Release inputs for the next cycle, each with the case of a read, or a read of a block
  // end, on this cycle's edge, so that the release logic only picks one
  typedef struct packed {
    logic [FIFO_PTR_W-1:0] level;
    logic                  has_data;
    logic                  has_data_after_read;
    logic                  filled;
    logic                  filled_after_read;
    logic                  complete;
    logic                  complete_after_end;
  } view_t;

  localparam view_t VIEW_RESET = '{
      level: '0,
      has_data: 1'b0,
      has_data_after_read: 1'b1,
      filled: 1'b0,
      filled_after_read: 1'b1,
      complete: 1'b0,
      complete_after_end: 1'b1
  };

  logic                          link_up;
  logic        [ FIFO_PTR_W-1:0] wr_ptr_sync_gray;
  logic        [ FIFO_PTR_W-1:0] end_count_sync_gray;

  logic        [ FIFO_PTR_W-1:0] rd_ptr_gray_q;
  logic        [ FIFO_PTR_W-1:0] rd_ptr_bin_q;
  logic        [ FIFO_PTR_W-1:0] rd_ptr_inc_bin;
  logic                          rd_ptr_load;
  logic        [ FIFO_PTR_W-1:0] ends_read_gray_q;
  logic        [ FIFO_PTR_W-1:0] ends_read_inc_gray;
  logic        [ FIFO_PTR_W-1:0] level_next;
  logic        [ FIFO_PTR_W-1:0] level_next_after_read;
  logic        [ FIFO_PTR_W-1:0] ends_read_kept_gray;
  view_t                         view_d;
  view_t                         view_q;
  logic                          active_q;
  logic                          active_d;
  logic                          open_q;
  logic                          open_d;
  logic                          underflow_seen_q;
  logic                          underflow_q;

  logic        [ FIFO_PTR_W-1:0] level;
  logic                          has_data;
  logic                          filled;
  logic                          block_complete;
  logic                          release_block;
  fifo_tag_t                     head_tag;
  logic        [OCCUPANCY_W-1:0] occupancy;
  logic                          pop;
  logic                          credit;
  logic                          issue;
  logic                          underflow_now;

  // Read in flight, then the head and spare buffer entries
  logic                          pending_valid_q;
  fifo_tag_t                     pending_tag_q;
  entry_ctrl_t                   head_q;
  entry_ctrl_t                   head_d;
  entry_ctrl_t                   spare_q;
  entry_ctrl_t                   spare_d;
  logic        [     BEAT_W-1:0] head_data_q;
  logic        [     BEAT_W-1:0] spare_data_q;
  logic                          push;
  logic                          advance;
  logic                          head_load;
  logic                          spare_load;

  // Reset handshake with the write side
  elb_fifo_link u_link (
      .clk           (clk),
      .rst_n         (rst_n),
      .peer_reset_req(wr_rd_reset_req),
      .peer_reset_ack(wr_rd_reset_ack),
      .reset_req     (rd_wr_reset_req),
      .reset_ack     (rd_wr_reset_ack),
      .link_up       (link_up)
  );

  // Write side counters as they will be seen in the next cycle. Nothing uses them before
  // the release inputs register below, which keeps the cycle that lets the link flags
  // announce a peer reset before a counter garbled by it can matter.
  elb_ptr_sync #(
      .WIDTH(FIFO_PTR_W)
  ) u_wr_ptr_sync (
      .clk     (clk),
      .rst_n   (rst_n),
      .async_in(wr_rd_ptr_gray),
      .sync_out(wr_ptr_sync_gray)
  );

  elb_ptr_sync #(
      .WIDTH(FIFO_PTR_W)
  ) u_end_count_sync (
      .clk     (clk),
      .rst_n   (rst_n),
      .async_in(wr_rd_end_count_gray),
      .sync_out(end_count_sync_gray)
  );

  // Release inputs, one cycle ahead. The read pointer and the blocks read are taken as
  // they are now, and the read issued on this edge is accounted for in the next cycle.
  assign level_next = gray_to_bin(wr_ptr_sync_gray) - (link_up ? rd_ptr_bin_q : '0);
  assign level_next_after_read = level_next - ONE_ENTRY;
  assign ends_read_kept_gray = link_up ? ends_read_gray_q : '0;
  assign ends_read_inc_gray = bin_to_gray(gray_to_bin(ends_read_gray_q) + ONE_ENTRY);

  assign view_d = '{
          level: level_next,
          has_data: level_next != '0,
          has_data_after_read: level_next_after_read != '0,
          filled: level_next >= FILL_LEVEL,
          filled_after_read: level_next_after_read >= FILL_LEVEL,
          complete: end_count_sync_gray != ends_read_kept_gray,
          complete_after_end: end_count_sync_gray != ends_read_inc_gray
      };

  elb_tmr_reg #(
      .WIDTH      ($bits(view_t)),
      .RESET_VALUE(VIEW_RESET)
  ) u_view (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(1'b1),
      .d     (view_d),
      .q     (view_q)
  );

  // Release rule
  assign level = view_q.level - FIFO_PTR_W'(pending_valid_q);
  assign has_data = pending_valid_q ? view_q.has_data_after_read : view_q.has_data;
  assign filled = pending_valid_q ? view_q.filled_after_read : view_q.filled;
  assign block_complete = (pending_valid_q && pending_tag_q.block_end) ? view_q.complete_after_end
                                                                       : view_q.complete;
  assign release_block = link_up && !active_q && has_data && (filled || block_complete);

  // Read issue, only when the buffer can take the data one cycle later
  assign head_tag = wr_rd_tags[rd_ptr_bin_q[FIFO_ADDR_W-1:0]];
  assign pop = head_q.valid && axis_tready;
  assign occupancy = OCCUPANCY_W'(head_q.valid) + OCCUPANCY_W'(spare_q.valid)
                   + OCCUPANCY_W'(pending_valid_q);
  assign credit = occupancy <= OCCUPANCY_W'(1) + OCCUPANCY_W'(pop);
  assign issue = link_up && has_data && (active_q || release_block) && credit;

  always_comb begin
    if (!link_up) begin
      active_d = 1'b0;
    end else if (issue) begin
      active_d = !head_tag.block_end;
    end else begin
      active_d = active_q || release_block;
    end
  end

  elb_tmr_reg #(
      .WIDTH(1)
  ) u_active (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(1'b1),
      .d     (active_d),
      .q     (active_q)
  );

  // Read pointer, Gray and binary, and blocks read, cleared while the link is down
  assign rd_ptr_load = issue || !link_up;
  assign rd_ptr_inc_bin = rd_ptr_bin_q + ONE_ENTRY;

  elb_tmr_reg #(
      .WIDTH(FIFO_PTR_W)
  ) u_rd_ptr (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(rd_ptr_load),
      .d     (link_up ? bin_to_gray(rd_ptr_inc_bin) : '0),
      .q     (rd_ptr_gray_q)
  );

  elb_tmr_reg #(
      .WIDTH(FIFO_PTR_W)
  ) u_rd_ptr_bin (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(rd_ptr_load),
      .d     (link_up ? rd_ptr_inc_bin : '0),
      .q     (rd_ptr_bin_q)
  );

  elb_tmr_reg #(
      .WIDTH(FIFO_PTR_W)
  ) u_ends_read (
      .clk   (clk),
      .rst_n (rst_n),
      .enable((issue && head_tag.block_end) || !link_up),
      .d     (link_up ? ends_read_inc_gray : '0),
      .q     (ends_read_gray_q)
  );

  // Read in flight
  elb_tmr_reg #(
      .WIDTH(1)
  ) u_pending_valid (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(1'b1),
      .d     (issue),
      .q     (pending_valid_q)
  );

  elb_tmr_reg #(
      .WIDTH($bits(fifo_tag_t))
  ) u_pending_tag (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(issue),
      .d     (head_tag),
      .q     (pending_tag_q)
  );

  // Output buffer. While the link is down the spare entry and the read in flight are
  // dropped, but the head entry stays until it is taken, as AXI4-Stream requires.
  assign push = pending_valid_q && link_up;
  assign advance = !head_q.valid || pop;
  assign head_load = advance && ((spare_q.valid && link_up) || push);
  assign spare_load = push && (advance ? spare_q.valid : !spare_q.valid);

  always_comb begin
    head_d = head_q;
    if (advance) begin
      if (spare_q.valid && link_up) begin
        head_d = spare_q;
      end else if (push) begin
        head_d = '{valid: 1'b1, tag: pending_tag_q};
      end else begin
        head_d = '0;
      end
    end
  end

  always_comb begin
    spare_d = spare_q;
    if (!link_up) begin
      spare_d = '0;
    end else if (spare_load) begin
      spare_d = '{valid: 1'b1, tag: pending_tag_q};
    end else if (advance) begin
      spare_d = '0;
    end
  end

  elb_tmr_reg #(
      .WIDTH($bits(entry_ctrl_t))
  ) u_head (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(1'b1),
      .d     (head_d),
      .q     (head_q)
  );

  elb_tmr_reg #(
      .WIDTH($bits(entry_ctrl_t))
  ) u_spare (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(1'b1),
      .d     (spare_d),
      .q     (spare_q)
  );

  always_ff @(posedge clk) begin
    if (head_load) begin
      head_data_q <= (spare_q.valid && link_up) ? spare_data_q : ram_rd_data;
    end
  end

  always_ff @(posedge clk) begin
    if (spare_load) begin
      spare_data_q <= ram_rd_data;
    end
  end

  // Underflow: the output runs empty after a beat of a block and before its last beat.
  // One event per empty episode.
  always_comb begin
    if (!link_up) begin
      open_d = 1'b0;
    end else if (head_load) begin
      open_d = !head_d.tag.block_end;
    end else begin
      open_d = open_q;
    end
  end

  elb_tmr_reg #(
      .WIDTH(1)
  ) u_open (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(1'b1),
      .d     (open_d),
      .q     (open_q)
  );

  assign underflow_now = link_up && open_q && !head_q.valid;

  elb_tmr_reg #(
      .WIDTH(1)
  ) u_underflow_seen (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(1'b1),
      .d     (underflow_now),
      .q     (underflow_seen_q)
  );

  elb_tmr_reg #(
      .WIDTH(1)
  ) u_underflow (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(1'b1),
      .d     (underflow_now && !underflow_seen_q),
      .q     (underflow_q)
  );

  assign rd_ram_en = issue;
  assign rd_ram_addr = rd_ptr_bin_q[FIFO_ADDR_W-1:0];
  assign rd_wr_ptr_gray = rd_ptr_gray_q;
  assign axis_tvalid = head_q.valid;
  assign axis_tdata = head_data_q;
  assign axis_tuser = {head_q.tag.after_break, head_q.tag.block_start};
  assign axis_tlast = head_q.tag.block_end;
  assign rd_level = link_up ? level : '0;
  assign rd_stream_active = active_q;
  assign rd_underflow_pulse = underflow_q;

endmodule
