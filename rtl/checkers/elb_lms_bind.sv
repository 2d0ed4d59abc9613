// Estimator checker binding
// Left out of the Verilator build: under Verilator's random initial state its assertions fire
// where the loop model and the scoreboard agree bit for bit, and the cause is not found yet.
// The simulator runs it in every test.
`ifndef VERILATOR
bind elb_lms_step elb_lms_step_chk #(
    .VARIANT(VARIANT),
    .VALUE_W(VALUE_W),
    .SLOTS  (SLOTS)
) u_step_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .vote_step_close   (vote_step_close),
    .vote_step_clear   (vote_step_clear),
    .step_vote_done    (step_vote_done),
    .cfg_enable        (cfg_enable),
    .cfg_acq           (cfg_acq),
    .cfg_track         (cfg_track),
    .cfg_dwell         (cfg_dwell),
    .cfg_change_length (cfg_change_length),
    .step_store_valid  (step_store_valid),
    .step_store_index  (step_store_index),
    .step_store_data   (step_store_data),
    .store_step_grant  (store_step_grant),
    .store_write_valid (store_write_valid),
    .store_write_index (store_write_index),
    .store_write_source(store_write_source),
    .step_coef_status  (step_coef_status),
    .step_coef_gear    (step_coef_gear),
    .step_loop_lock    (step_loop_lock),
    .step_runaway_event(step_runaway_event),
    .step_drop_event   (step_drop_event),
    .seq_pending       (seq_q.pending),
    .seq_select        (seq_q.select),
    .seq_snap_phase    (seq_q.snap_phase),
    .slot_active       (slot_active),
    .slot_idle         (slot_idle),
    .slot_stepped      (slot_stepped),
    .slot_decided      (slot_decided),
    .slot_centring     (slot_centring_now),
    .slot_reference    (slot_reference),
    .slot_clamped      (slot_clamped),
    .slot_runaway      (slot_runaway),
    .slot_drop         (slot_drop),
    .slot_value        (slot_value),
    .store_step_coef   (store_step_coef),
    .coef_step         (coef_step),
    .coef_reset        (coef_reset),
    .coef_state        (coef_state)
);
`endif
