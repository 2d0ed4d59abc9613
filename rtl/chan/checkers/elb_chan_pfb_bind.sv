// Channelizer filter checker binding
bind elb_chan_pfb elb_chan_pfb_chk #(
    .PASS_BRANCHES(PASS_BRANCHES),
    .HISTORY_SLOTS(HISTORY_SLOTS)
) u_pfb_chk (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .ingress_pfb_beat_valid   (ingress_pfb_beat_valid),
    .ingress_pfb_beat_data    (ingress_pfb_beat_data),
    .ingress_pfb_beat_half    (ingress_pfb_beat_half),
    .ingress_pfb_compute_valid(ingress_pfb_compute_valid),
    .ingress_pfb_compute_tag  (ingress_pfb_compute_tag),
    .pfb_fft_valid            (pfb_fft_valid),
    .pfb_fft_points           (pfb_fft_points),
    .pfb_fft_tag              (pfb_fft_tag),
    .pfb_disagree             (pfb_disagree),
    .select_second_q          (select_second_q),
    .select_first_q           (select_first_q),
    .history_q                (history_q)
);
