// Estimator vote unit invariants, bound to every elb_lms_vote
module elb_lms_vote_chk
  import elb_pkg::*;
#(
    parameter variant_e VARIANT = VARIANT_GOS
) (
    input logic                       clk,
    input logic      [           2:0] rst_n,
    input logic                       step_vote_done,
    input logic      [LOOP_TYPES-1:0] vote_step_close,
    input sum_sign_e [ DECISIONS-1:0] vote_step_sign,
    input logic      [LOOP_TYPES-1:0] vote_step_clear
);

  localparam int unsigned SETTLE_BEATS = (VARIANT == VARIANT_GOS) ? VOTE_SETTLE_GOS : VOTE_SETTLE_GO;
  localparam int unsigned QUIET_W = $clog2(VOTE_WINDOW);
  localparam logic [QUIET_W-1:0] WINDOW_QUIET = QUIET_W'(VOTE_WINDOW - 1);
  localparam logic [QUIET_W-1:0] SETTLE_QUIET = QUIET_W'(SETTLE_BEATS + 1);

  function automatic int unsigned decision_type(input int unsigned decision);
    if (decision < DECISION_GAIN1) begin
      return LOOP_OFFSET;
    end else if (decision < DECISION_SKEW1) begin
      return LOOP_GAIN;
    end
    return LOOP_SKEW;
  endfunction

  logic reset_n;
  logic active;
  logic enabled;
  logic open_q;
  logic open_now;
  logic [QUIET_W-1:0] settle_quiet_q;
  logic [LOOP_TYPES-1:0][QUIET_W-1:0] window_quiet_q;

  assign reset_n = reset_vote(rst_n);

  // Checks start one cycle after reset
  always_ff @(posedge clk or negedge reset_n) begin
    if (!reset_n) begin
      active <= 1'b0;
    end else begin
      active <= 1'b1;
    end
  end

  assign enabled  = reset_n && active;

  // Step sequence as seen at the ports, from the close cycle to the done cycle
  assign open_now = open_q || (vote_step_close != '0);

  always_ff @(posedge clk or negedge reset_n) begin
    if (!reset_n) begin
      open_q <= 1'b0;
    end else begin
      open_q <= open_now && !step_vote_done;
    end
  end

  // Cycles without a close: the settling beats after the sequence, and the rest of a window
  // after a clear or a close. Counters stand in for long repetitions, which not every
  // simulator checks.
  always_ff @(posedge clk or negedge reset_n) begin
    if (!reset_n) begin
      settle_quiet_q <= '0;
      window_quiet_q <= '0;
    end else begin
      if (step_vote_done) begin
        settle_quiet_q <= SETTLE_QUIET;
      end else if (settle_quiet_q != '0) begin
        settle_quiet_q <= settle_quiet_q - QUIET_W'(1);
      end
      for (int loop_type = 0; loop_type < LOOP_TYPES; loop_type++) begin
        if (vote_step_clear[loop_type] || vote_step_close[loop_type]) begin
          window_quiet_q[loop_type] <= WINDOW_QUIET;
        end else if (window_quiet_q[loop_type] != '0) begin
          window_quiet_q[loop_type] <= window_quiet_q[loop_type] - QUIET_W'(1);
        end
      end
    end
  end

  // Known outputs
  a_outputs_known :
  assert property (@(posedge clk) disable iff (!enabled) !$isunknown(
      {vote_step_close, vote_step_sign, vote_step_clear}
  ));

  // The step engine ends only a sequence that was opened
  a_done_in_sequence :
  assert property (@(posedge clk) disable iff (!enabled) step_vote_done |-> open_now);

  // No window closes during a sequence or its settling beats
  a_no_close_in_sequence :
  assert property (@(posedge clk) disable iff (!enabled) (vote_step_close != '0) |-> !open_q);

  a_no_close_settling :
  assert property (@(posedge clk) disable iff (!enabled)
      (settle_quiet_q != '0) |-> (vote_step_close == '0));

  for (genvar loop_type = 0; loop_type < LOOP_TYPES; loop_type++) begin : gen_type
    a_clear_close_exclusive :
    assert property (@(posedge clk) disable iff (!enabled)
        !(vote_step_clear[loop_type] && vote_step_close[loop_type]));

    // A window needs that many counted beats after a clear or a close
    a_full_window :
    assert property (@(posedge clk) disable iff (!enabled)
        (window_quiet_q[loop_type] != '0) |-> !vote_step_close[loop_type]);
  end

  for (genvar decision = 0; decision < DECISIONS; decision++) begin : gen_decision
    localparam int unsigned LOOP = decision_type(decision);

    a_sign_legal :
    assert property (@(posedge clk) disable iff (!enabled)
        vote_step_sign[decision] inside {SUM_ZERO, SUM_POSITIVE, SUM_NEGATIVE});

    a_sign_at_close :
    assert property (@(posedge clk) disable iff (!enabled) $changed(
        vote_step_sign[decision]
    ) |-> vote_step_close[LOOP]);
  end

  // GO has no skew loop
  if (VARIANT == VARIANT_GO) begin : gen_go
    a_no_skew_close :
    assert property (@(posedge clk) disable iff (!enabled) !vote_step_close[LOOP_SKEW]);

    for (genvar sub = 1; sub < SUBADCS; sub++) begin : gen_skew
      a_no_skew_sign :
      assert property (@(posedge clk) disable iff (!enabled)
          vote_step_sign[DECISION_SKEW1+sub-1] == SUM_ZERO);
    end
  end

endmodule
