// Health monitor invariants, bound to every elb_health_mon
module elb_health_mon_chk
  import elb_pkg::*;
(
    input logic                                           clk,
    input logic       [            2:0]                   rst_n,
    input logic       [STORE_WORDS-1:0][STORE_DATA_W-1:0] store_mon_word,
    input logic                                           mon_lms_gate,
    input mon_flags_t                                     mon_flags,
    input logic       [    SUBADCS-1:0][    SAMPLE_W-1:0] mon_stuck_bits,
    input logic       [    SUBADCS-1:0][             7:0] mon_missing_codes,
    input logic       [    LEAKY_W-1:0]                   mon_leaky,
    input logic       [ MON_EVENTS-1:0]                   mon_events,
    input logic                                           short_eval,
    input logic                                           long_eval,
    input logic                                           settled
);

  localparam int unsigned SHORT_MIN_BEATS = 1 << MON_SHORT_LOG_MIN;
  localparam int unsigned LONG_MIN_BEATS = 1 << MON_LONG_LOG_MIN;

  logic               active;
  logic [        2:0] conditions;
  logic [        2:0] condition_events;
  logic [LEAKY_W-1:0] leaky_limit;

  assign active = reset_vote(rst_n);
  assign conditions = {mon_flags.fs4, mon_flags.over_range, mon_flags.dead};
  assign condition_events = {
    mon_events[MON_EVENT_FS4], mon_events[MON_EVENT_OVR_RATE], mon_events[MON_EVENT_DEAD]
  };
  assign leaky_limit = store_mon_word[WORD_MON_OVR][MON_OVR_LIMIT_LSB+:LEAKY_W];

  // Outputs come out of reset known
  a_outputs_known :
  assert property (@(posedge clk) disable iff (!active) !$isunknown(
      {mon_lms_gate, mon_flags, mon_stuck_bits, mon_missing_codes, mon_leaky, mon_events}
  ));

  a_settled_stays :
  assert property (@(posedge clk) disable iff (!active) settled |=> settled);

  // Windows are at least as long as the shortest legal length
  a_short_window_spacing :
  assert property (@(posedge clk) disable iff (!active)
      short_eval |=> !short_eval [* SHORT_MIN_BEATS - 1]);

  a_long_window_spacing :
  assert property (@(posedge clk) disable iff (!active)
      long_eval |=> !long_eval [* LONG_MIN_BEATS - 1]);

  // Gate and conditions move only on a short-window evaluation
  a_gate_flag_matches :
  assert property (@(posedge clk) disable iff (!active) mon_flags.gate == mon_lms_gate);

  a_gate_changes_on_eval :
  assert property (@(posedge clk) disable iff (!active) $changed(
      mon_lms_gate
  ) |-> $past(
      short_eval
  ));

  a_conditions_change_on_eval :
  assert property (@(posedge clk) disable iff (!active) $changed(conditions) |-> $past(short_eval));

  a_bad_window_holds_gate :
  assert property (@(posedge clk) disable iff (!active) (|conditions) |-> mon_lms_gate);

  a_gate_falls_on_clean_window :
  assert property (@(posedge clk) disable iff (!active) $fell(mon_lms_gate) |-> !(|conditions));

  // Events are single pulses after an evaluation, one per condition that held
  a_condition_events_after_eval :
  assert property (@(posedge clk) disable iff (!active) (|condition_events) |-> $past(short_eval));

  a_condition_events_match :
  assert property (@(posedge clk) disable iff (!active) $past(
      short_eval
  ) |-> condition_events == conditions);

  a_long_events_after_eval :
  assert property (@(posedge clk) disable iff (!active)
      (mon_events[MON_EVENT_STUCK] || mon_events[MON_EVENT_MISSING]) |-> $past(
      long_eval
  ));

  a_stuck_event_match :
  assert property (@(posedge clk) disable iff (!active) $past(
      long_eval
  ) |-> mon_events[MON_EVENT_STUCK] == (|mon_flags.stuck));

  a_missing_event_match :
  assert property (@(posedge clk) disable iff (!active) $past(
      long_eval
  ) |-> mon_events[MON_EVENT_MISSING] == (|mon_flags.missing));

  a_long_flags_change_on_eval :
  assert property (@(posedge clk) disable iff (!active) $changed(
      {mon_stuck_bits, mon_missing_codes}
  ) |-> $past(
      long_eval
  ));

  for (genvar sub = 0; sub < SUBADCS; sub++) begin : gen_sub
    a_stuck_flag_matches :
    assert property (@(posedge clk) disable iff (!active)
        mon_flags.stuck[sub] == (|mon_stuck_bits[sub]));

    a_missing_flag_matches :
    assert property (@(posedge clk) disable iff (!active)
        mon_flags.missing[sub] == (|mon_missing_codes[sub]));
  end

  // Leaky counter moves by one beat's worth or to the limit
  a_leaky_step :
  assert property (@(posedge clk) disable iff (!active) $past(
      active
  ) |-> (mon_leaky == $past(
      mon_leaky
  )) || ({1'b0, mon_leaky} == {1'b0, $past(
      mon_leaky
  )} + (LEAKY_W + 1)'(LEAKY_GAIN)) || ({1'b0, mon_leaky} + (LEAKY_W + 1)'(1) == {1'b0, $past(
      mon_leaky
  )}) || (mon_leaky == $past(
      leaky_limit
  )));

  a_leaky_within_limit :
  assert property (@(posedge clk) disable iff (!active) $changed(
      mon_leaky
  ) |-> mon_leaky <= $past(
      leaky_limit
  ));

endmodule
