// Scrubber checker binding
bind elb_scrubber elb_scrubber_chk #(
    .VARIANT(VARIANT)
) u_scrubber_chk (
    .clk                           (clk),
    .rst_n                         (rst_n),
    .address                       (address_q),
    .store_copies                  (store_copies),
    .store_word                    (store_word),
    .store_write_valid             (store_write_valid),
    .store_write_index             (store_write_index),
    .recovery_store_valid          (recovery_store_valid),
    .recovery_store_index          (recovery_store_index),
    .recovery_store_data           (recovery_store_data),
    .store_recovery_grant          (store_recovery_grant),
    .scrub_store_valid             (scrub_store_valid),
    .scrub_store_index             (scrub_store_index),
    .scrub_store_data              (scrub_store_data),
    .store_scrub_grant             (store_scrub_grant),
    .bridge_scrub_clear_corrections(bridge_scrub_clear_corrections),
    .bridge_scrub_clear_recoveries (bridge_scrub_clear_recoveries),
    .scrub_corrections             (scrub_corrections),
    .scrub_recoveries              (scrub_recoveries),
    .scrub_tmr_event               (scrub_tmr_event)
);
