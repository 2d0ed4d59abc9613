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

bind elb_tiadc elb_transfer_once_chk u_transfer_once_chk (
    .adc_clk                       (adc_clk),
    .sys_clk                       (sys_clk),
    .adc_rst_n                     (adc_rst_n),
    .adc_rst_n_sync                (adc_rst_n_sync),
    .sys_rst_n_sync                (sys_rst_n_sync),
    .apb_psel                      (apb_psel),
    .apb_penable                   (apb_penable),
    .regs_payload_load             (u_apb_regs.payload_load),
    .regs_response_load            (u_apb_regs.response_load),
    .regs_ack_seen                 (u_apb_regs.conv_seen.ack),
    .conv_sys_error                (conv_sys_error),
    .bridge_respond                (u_reg_bridge.respond),
    .bridge_answer_load            (u_reg_bridge.u_answer.enable),
    .bridge_store_valid            (bridge_store_valid),
    .store_bridge_grant            (store_requester_grant[REQ_BRIDGE]),
    .bridge_ingress_clear_valid    (bridge_ingress_clear_valid),
    .bridge_scrub_clear_corrections(bridge_scrub_clear_corrections),
    .bridge_scrub_clear_recoveries (bridge_scrub_clear_recoveries)
);
