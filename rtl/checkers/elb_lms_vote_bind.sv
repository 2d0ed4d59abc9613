// Estimator vote unit checker binding
bind elb_lms_vote elb_lms_vote_chk #(
    .VARIANT(VARIANT)
) u_lms_vote_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .step_vote_done (step_vote_done),
    .vote_step_close(vote_step_close),
    .vote_step_sign (vote_step_sign),
    .vote_step_clear(vote_step_clear)
);
