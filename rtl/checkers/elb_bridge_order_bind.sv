// Bridge, mailbox and scrub order checker bindings
bind elb_reg_bridge elb_mailbox_chk u_mailbox_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .conv_bridge_event(conv_bridge_event),
    .mailbox_load     (mailbox_load),
    .mailbox_answer   (mailbox_q.state == MAILBOX_REQUEST && mailbox_acked),
    .mailbox_baseline (sys_seen.mailbox_baseline),
    .toggle_before    (mailbox_q.toggle),
    .toggle_after     (mailbox_d.toggle)
);

bind elb_apb_regs elb_bridge_answer_chk u_bridge_answer_chk (
    .clk(clk),
    .rst_n(rst_n),
    .response_load(response_load),
    .payload_load(payload_load),
    .access_idle(bridge_q.access == ACCESS_IDLE),
    .ack_held({
      u_conv_sync.gen_copy[2].u_sync.meta_q[3] || u_conv_sync.gen_copy[2].u_sync.sync_q[3],
      u_conv_sync.gen_copy[1].u_sync.meta_q[3] || u_conv_sync.gen_copy[1].u_sync.sync_q[3],
      u_conv_sync.gen_copy[0].u_sync.meta_q[3] || u_conv_sync.gen_copy[0].u_sync.sync_q[3]
    }),
    .conv_sys_ack_tag(conv_sys_ack_tag),
    .conv_sys_error(conv_sys_error),
    .conv_sys_rdata(conv_sys_rdata),
    .sys_conv_tag(sys_conv_tag),
    .mailbox_request_held({
      u_conv_sync.gen_copy[2].u_sync.meta_q[0] || u_conv_sync.gen_copy[2].u_sync.sync_q[0],
      u_conv_sync.gen_copy[1].u_sync.meta_q[0] || u_conv_sync.gen_copy[1].u_sync.sync_q[0],
      u_conv_sync.gen_copy[0].u_sync.meta_q[0] || u_conv_sync.gen_copy[0].u_sync.sync_q[0]
    }),
    .mailbox_capture(mailbox_capture),
    .mailbox_primed(mailbox_q.primed),
    .mailbox_ack(mailbox_q.ack),
    .mailbox_baseline(mailbox_q.baseline),
    .conv_sys_mailbox_status(conv_sys_mailbox_status),
    .conv_sys_mailbox_fresh(conv_sys_mailbox_fresh),
    .conv_sys_mailbox_toggle(conv_sys_mailbox_toggle),
    .mailbox_toggle(mailbox_q.toggle),
    .mailbox_event(mailbox_event)
);

bind elb_scrubber elb_scrub_order_chk u_scrub_order_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .store_write_valid   (store_write_valid),
    .store_write_index   (store_write_index),
    .recovery_store_valid(recovery_store_valid),
    .recovery_store_index(recovery_store_index),
    .scrub_store_valid   (scrub_store_valid),
    .scrub_store_index   (scrub_store_index)
);
