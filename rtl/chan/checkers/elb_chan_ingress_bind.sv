// Channelizer ingress checker binding
bind elb_chan_ingress elb_chan_ingress_chk u_ingress_chk (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .s_axis_tvalid            (s_axis_tvalid),
    .s_axis_tready            (s_axis_tready),
    .s_axis_tdata             (s_axis_tdata),
    .s_axis_tuser             (s_axis_tuser),
    .s_axis_tlast             (s_axis_tlast),
    .regs_ingress_enable      (regs_ingress_enable),
    .regs_ingress_block_len   (regs_ingress_block_len),
    .regs_ingress_realign     (regs_ingress_realign),
    .ingress_pfb_beat_valid   (ingress_pfb_beat_valid),
    .ingress_pfb_beat_data    (ingress_pfb_beat_data),
    .ingress_pfb_beat_half    (ingress_pfb_beat_half),
    .ingress_pfb_compute_valid(ingress_pfb_compute_valid),
    .ingress_pfb_compute_tag  (ingress_pfb_compute_tag),
    .ingress_regs_align_error (ingress_regs_align_error),
    .ingress_regs_break       (ingress_regs_break),
    .ingress_regs_aligned     (ingress_regs_aligned),
    .ingress_regs_history_full(ingress_regs_history_full),
    .ingress_disagree         (ingress_disagree)
);
