// Step drop checker binding
bind elb_lms_step elb_step_drop_chk #(
    .SLOTS(SLOTS)
) u_step_drop_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .step_store_valid (step_store_valid),
    .step_store_index (step_store_index),
    .store_step_grant (store_step_grant),
    .store_write_valid(store_write_valid),
    .store_write_index(store_write_index),
    .close_slots      (close_slots),
    .pending          (seq_q.pending),
    .select           (seq_q.select)
);
