// Estimator checker binding
bind elb_lms_step elb_lms_step_chk #(
    .VARIANT(VARIANT),
    .VALUE_W(VALUE_W)
) u_step_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .vote_step_close   (vote_step_close),
    .vote_step_clear   (vote_step_clear),
    .step_vote_done    (step_vote_done),
    .cfg_enable        (cfg_enable),
    .step_store_valid  (step_store_valid),
    .step_store_index  (step_store_index),
    .step_store_data   (step_store_data),
    .store_step_grant  (store_step_grant),
    .store_write_valid (store_write_valid),
    .store_write_index (store_write_index),
    .step_coef_status  (step_coef_status),
    .step_loop_lock    (step_loop_lock),
    .step_runaway_event(step_runaway_event),
    .seq_pending       (seq_q.pending),
    .seq_snap_phase    (seq_q.snap_phase),
    .slot_active       (slot_active),
    .slot_idle         (slot_idle),
    .slot_stepped      (slot_stepped),
    .slot_clamped      (slot_clamped),
    .slot_runaway      (slot_runaway),
    .slot_value        (slot_value),
    .slot_coef_word    (store_step_coef[slot_coef])
);
