// Output FIFO and stream checker bindings
// The checkers leave reset on the majority of the three reset copies, like the logic they watch.
bind elb_fifo_wr elb_fifo_chk #(
    .WRITE_SIDE(1'b1)
) u_fifo_chk (
    .clk            (clk),
    .rst_n          (elb_pkg::reset_vote(rst_n)),
    .link_up        (link_up),
    .access         (wr_ram_en),
    .own_ptr_gray   (wr_ptr_gray_q),
    .own_count_gray (end_count_gray_q),
    .sync_ptr_gray  (rd_ptr_sync_gray),
    .sync_count_gray('0),
    .stream_active  (1'b0),
    .block_start    (align_beat_locked && align_beat_block_start),
    .block_len      (align_block_len)
);

bind elb_fifo_rd elb_fifo_chk #(
    .WRITE_SIDE(1'b0)
) u_fifo_chk (
    .clk            (clk),
    .rst_n          (elb_pkg::reset_vote(rst_n)),
    .link_up        (link_up),
    .access         (rd_ram_en),
    .own_ptr_gray   (rd_ptr_gray_q),
    .own_count_gray (ends_read_gray_q),
    .sync_ptr_gray  (wr_ptr_sync_gray),
    .sync_count_gray(end_count_sync_gray),
    .stream_active  (active_q),
    .block_start    (1'b0),
    .block_len      ('0)
);

bind elb_fifo_rd elb_axis_chk u_axis_chk (
    .clk         (clk),
    .rst_n       (elb_pkg::reset_vote(rst_n)),
    .tvalid      (axis_tvalid),
    .tready      (axis_tready),
    .tdata       (axis_tdata),
    .tuser       (axis_tuser),
    .tlast       (axis_tlast),
    .stream_abort(!link_up)
);
