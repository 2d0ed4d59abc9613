// Control checker bindings
bind elb_apb_regs elb_control_chk u_control_chk (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .apb_psel                 (apb_psel),
    .apb_penable              (apb_penable),
    .apb_prdata               (apb_prdata),
    .apb_pready               (apb_pready),
    .apb_pslverr              (apb_pslverr),
    .sys_conv_request         (sys_conv_request),
    .sys_conv_tag             (sys_conv_tag),
    .sys_conv_write           (sys_conv_write),
    .sys_conv_addr            (sys_conv_addr),
    .sys_conv_wdata           (sys_conv_wdata),
    .sys_conv_strobe          (sys_conv_strobe),
    .conv_ack_seen            (conv_seen.ack),
    .conv_down_seen           (conv_seen.down),
    .conv_sys_ack_tag         (conv_sys_ack_tag),
    .sys_conv_mailbox_ack     (sys_conv_mailbox_ack),
    .conv_mailbox_request_seen(conv_seen.mailbox_request),
    .alarm_set                (alarm_set),
    .alarm_q                  (alarm_q),
    .mask_q                   (mask_q),
    .alarm_irq                (alarm_irq)
);

bind elb_reg_bridge elb_reg_bridge_chk u_reg_bridge_chk (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .request_seen              (sys_seen.request),
    .link_up                   (bridge_q.link == LINK_UP),
    .sys_conv_tag              (sys_conv_tag),
    .sys_conv_write            (sys_conv_write),
    .sys_conv_addr             (sys_conv_addr),
    .sys_conv_wdata            (sys_conv_wdata),
    .sys_conv_strobe           (sys_conv_strobe),
    .payload_seen              (payload_q),
    .conv_sys_ack              (conv_sys_ack),
    .conv_sys_ack_tag          (conv_sys_ack_tag),
    .conv_sys_mailbox_request  (conv_sys_mailbox_request),
    .conv_sys_mailbox_status   (conv_sys_mailbox_status),
    .conv_sys_mailbox_toggle   (conv_sys_mailbox_toggle),
    .conv_sys_mailbox_fresh    (conv_sys_mailbox_fresh),
    .mailbox_ack_seen          (mailbox_acked),
    .bridge_store_valid        (bridge_store_valid),
    .bridge_store_index        (bridge_store_index),
    .bridge_store_data         (bridge_store_data),
    .bridge_ingress_clear_valid(bridge_ingress_clear_valid)
);

bind elb_tmr_store elb_tmr_store_chk #(
    .VARIANT(VARIANT)
) u_tmr_store_chk (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .requester_store_valid  (requester_store_valid),
    .requester_store_index  (requester_store_index),
    .requester_store_data   (requester_store_data),
    .store_requester_grant  (store_requester_grant),
    .write_valid            (write_valid),
    .write_index            (write_index),
    .write_data             (write_data),
    .write_source           (write_source),
    .word_write             (word_write),
    .store_word             (store_word),
    .store_copies           (store_copies),
    .store_frame_cfg_written(store_frame_cfg_written)
);
