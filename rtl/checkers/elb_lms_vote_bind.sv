// Estimator vote unit checker binding
bind elb_lms_vote elb_lms_vote_chk #(
    .VARIANT        (VARIANT),
    .SKEW_DECISION_W(SKEW_DECISION_W),
    .SKEW_SUM_W     (SKEW_SUM_W)
) u_lms_vote_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .corr_lms_beat       (corr_lms_beat),
    .corr_lms_flags      (corr_lms_flags),
    .mon_lms_gate        (mon_lms_gate),
    .cfg_enable          (cfg_enable),
    .cfg_hold            (cfg_hold),
    .cfg_alpha           (cfg_alpha),
    .step_vote_done      (step_vote_done),
    .vote_step_close     (vote_step_close),
    .vote_step_sign      (vote_step_sign),
    .vote_step_clear     (vote_step_clear),
    .entry_cleared       (gate_s4.cleared),
    .entry_skipped       (LOOP_TYPES'(gate_s4.skipped)),
    .entry_counted       (LOOP_TYPES'(counted)),
    .window_count        ((LOOP_TYPES * WINDOW_COUNT_W)'(window_count_q)),
    .offset_gain_decision(offset_gain_s4),
    .offset_gain_sum     (offset_gain_sum_q),
    .skew_decision       (skew_entry),
    .skew_sum            (skew_sum_q)
);
