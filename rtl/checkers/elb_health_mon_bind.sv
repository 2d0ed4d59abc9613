// Health monitor checker binding
bind elb_health_mon elb_health_mon_chk u_health_mon_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .store_mon_word   (store_mon_word),
    .mon_lms_gate     (mon_lms_gate),
    .mon_flags        (mon_flags),
    .mon_stuck_bits   (mon_stuck_bits),
    .mon_missing_codes(mon_missing_codes),
    .mon_leaky        (mon_leaky),
    .mon_events       (mon_events),
    .short_eval       (eval_s4),
    .long_eval        (u_code_mon.ctrl_s3.eval),
    .settled          (settled_q)
);
