// Checkers bound at the top level
bind elb_tiadc elb_datapath_chk #(
    .VARIANT(VARIANT)
) u_datapath_chk (
    .clk              (adc_clk),
    .rst_n            (adc_rst_n_sync),
    .adc_sample       (adc_sample),
    .adc_over_range   (adc_over_range),
    .adc_frame_sync   (adc_frame_sync),
    .store_gain       (store_og_gain),
    .store_offset     (store_og_offset),
    .store_skew       (store_og_skew),
    .clear_valid      (bridge_ingress_clear_valid),
    .clear_mask       (bridge_ingress_clear_mask),
    .over_range_sticky(ingress_bridge_over_range),
    .over_range_event (ingress_bridge_over_range_event),
    .out_beat         (corr_fifo_beat),
    .out_flags        (corr_align_flags),
    .out_coef         (corr_fifo_coef)
);
