// Block admission checker binding
bind elb_fifo_wr elb_fifo_block_chk u_fifo_block_chk (
    .clk                   (clk),
    .rst_n                 (elb_pkg::reset_vote(rst_n)),
    .link_up               (link_up),
    .corr_fifo_beat        (corr_fifo_beat),
    .align_beat_locked     (align_beat_locked),
    .align_beat_block_start(align_beat_block_start),
    .align_block_len       (align_block_len),
    .wr_ram_en             (wr_ram_en),
    .wr_ram_data           (wr_ram_data),
    .drop                  (drop_s0),
    .tag                   (tag_s1)
);
