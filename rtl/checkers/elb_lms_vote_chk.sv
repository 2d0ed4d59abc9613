// Estimator vote unit invariants, bound to every elb_lms_vote
//
// We recompute the decisions and the gating of every beat from the unit's own inputs, kept in a
// short history, and check the entry of each beat, the window sums, the closes and the signs
// against them, together with the settling that follows each step sequence.
module elb_lms_vote_chk
  import elb_pkg::*;
#(
    parameter variant_e    VARIANT         = VARIANT_GOS,
    parameter int unsigned SKEW_DECISION_W = 20,
    parameter int unsigned SKEW_SUM_W      = 28
) (
    input logic                                                  clk,
    input logic        [               2:0]                      rst_n,
    input out_beat_t                                             corr_lms_beat,
    input beat_flags_t                                           corr_lms_flags,
    input logic                                                  mon_lms_gate,
    input logic        [    LOOP_TYPES-1:0]                      cfg_enable,
    input logic        [    LOOP_TYPES-1:0]                      cfg_hold,
    input alpha_cfg_t                                            cfg_alpha,
    input logic                                                  step_vote_done,
    input logic        [    LOOP_TYPES-1:0]                      vote_step_close,
    input sum_sign_e   [     DECISIONS-1:0]                      vote_step_sign,
    input logic        [    LOOP_TYPES-1:0]                      vote_step_clear,
    input logic        [    LOOP_TYPES-1:0]                      entry_cleared,
    input logic        [    LOOP_TYPES-1:0]                      entry_skipped,
    input logic        [    LOOP_TYPES-1:0]                      entry_counted,
    input logic        [    LOOP_TYPES-1:0][ WINDOW_COUNT_W-1:0] window_count,
    input decision_t   [DECISION_SKEW0-1:0]                      offset_gain_decision,
    input vote_sum_t   [DECISION_SKEW0-1:0]                      offset_gain_sum,
    input logic        [       SUBADCS-1:0][SKEW_DECISION_W-1:0] skew_decision,
    input logic        [       SUBADCS-1:0][     SKEW_SUM_W-1:0] skew_sum
);

  localparam bit HAS_SKEW = VARIANT == VARIANT_GOS;
  localparam int unsigned BUILT_TYPES = HAS_SKEW ? LOOP_TYPES : LOOP_SKEW;

  // A beat's decisions enter four edges after it leaves the datapath
  localparam int unsigned ENTRY = 4;
  localparam int unsigned HISTORY = ENTRY + 1;

  // Entry edges skipped after the edge that ends the last slot
  localparam int unsigned SETTLE_EDGES = HAS_SKEW ? DP_STAGES_GOS + 5 : DP_STAGES_GO + 4;
  localparam int unsigned SETTLE_W = $clog2(SETTLE_EDGES + 1);

  // Four gap differences of at most 65535 and three alpha terms of at most 65536 each
  localparam longint GAP_MAX = 65535;
  localparam longint ALPHA_TERM_MAX = 65536;
  localparam longint SKEW_DECISION_MAX = GROUPS * GAP_MAX + ALPHA_TERMS * ALPHA_TERM_MAX;
  // The skew window sum is a signed 28-bit number, whatever width the unit was built with
  localparam int unsigned WINDOW_SUM_W = 28;
  localparam longint SKEW_SUM_MAX = 2 ** (WINDOW_SUM_W - 1) - 1;
  localparam int unsigned FILL_W = $clog2(HISTORY + 1);

  // Packed, so that the simulators' $past takes it
  typedef logic signed [63:0] long_sum_t;

  function automatic int loop_of(input int unsigned decision);
    return (decision < DECISION_GAIN1) ? LOOP_OFFSET : LOOP_GAIN;
  endfunction

  function automatic int lane_value(input out_beat_t beat, input int lane);
    out_sample_t sample;
    sample = beat[lane];
    return int'(sample);
  endfunction

  function automatic int sign_of(input int value);
    if (value > 0) begin
      return 1;
    end else if (value < 0) begin
      return -1;
    end
    return 0;
  endfunction

  function automatic int magnitude(input int value);
    return (value < 0) ? -value : value;
  endfunction

  function automatic int offset_expect(input out_beat_t beat, input int sub);
    int sum;
    sum = 0;
    for (int group = 0; group < GROUPS; group++) begin
      sum += sign_of(lane_value(beat, group * SUBADCS + sub));
    end
    return sum;
  endfunction

  function automatic int gain_expect(input out_beat_t beat, input int sub);
    int sum;
    sum = 0;
    for (int group = 0; group < GROUPS; group++) begin
      sum += sign_of(
          magnitude(
              lane_value(beat, group * SUBADCS)
          ) - magnitude(
              lane_value(beat, group * SUBADCS + sub))
      );
    end
    return sum;
  endfunction

  // Skew decision of sub-converter sub from its parts. The boundary part of s_0 (group 0) and
  // of s_3 (group 3) counts only when its neighbour beat was clean.
  function automatic longint skew_expect(input out_beat_t beat, input out_beat_t before_beat,
                                         input out_beat_t next_beat, input alpha_cfg_t alpha,
                                         input bit keep_before, input bit keep_next,
                                         input int sub);
    longint total;
    longint gaps     [2];
    longint plus     [2];
    longint minus    [2];
    int     part;
    int     lane;
    int     middle;
    int     left;
    int     right;
    for (int index = 0; index < 2; index++) begin
      gaps[index]  = 0;
      plus[index]  = 0;
      minus[index] = 0;
    end
    for (int group = 0; group < GROUPS; group++) begin
      lane   = group * SUBADCS + sub;
      middle = lane_value(beat, lane);
      left   = (lane == 0) ? lane_value(before_beat, LANES - 1) : lane_value(beat, lane - 1);
      right  = (lane == LANES - 1) ? lane_value(next_beat, 0) : lane_value(beat, lane + 1);
      part   = ((sub == 0 && group == 0) || (sub == SUBADCS - 1 && group == GROUPS - 1)) ? 1 : 0;
      gaps[part] += longint'(magnitude(middle - left) - magnitude(right - middle));
      plus[part] += longint'(magnitude(right));
      minus[part] += longint'(magnitude(left));
    end
    total = 0;
    for (int index = 0; index < 2; index++) begin
      if (index == 1 && !((sub == 0 && keep_before) || (sub == SUBADCS - 1 && keep_next))) begin
        continue;
      end
      total += gaps[index];
      for (int term = 0; term < ALPHA_TERMS; term++) begin
        if (alpha[term].on) begin
          if (alpha[term].negative) begin
            total -= (plus[index] >> alpha[term].shift) - (minus[index] >> alpha[term].shift);
          end else begin
            total += (plus[index] >> alpha[term].shift) - (minus[index] >> alpha[term].shift);
          end
        end
      end
    end
    return total;
  endfunction

  function automatic sum_sign_e sign_code(input longint value);
    if (value > 0) begin
      return SUM_POSITIVE;
    end else if (value < 0) begin
      return SUM_NEGATIVE;
    end
    return SUM_ZERO;
  endfunction

  logic                                           reset_n;
  logic                                           active;
  logic                                           enabled;
  logic      [    FILL_W-1:0]                     fill_q;
  logic                                           filled;

  // Inputs of the last beats, index i holding the beat that left the datapath i cycles ago
  out_beat_t [     HISTORY:1]                     beat_q;
  logic      [     HISTORY:1]                     over_range_q;
  logic      [     HISTORY:1]                     gate_q;
  logic      [     HISTORY:1][    LOOP_TYPES-1:0] enable_q;
  logic      [     HISTORY:1][    LOOP_TYPES-1:0] hold_q;
  alpha_cfg_t [    HISTORY:1]                     alpha_q;

  // Expected entry of the beat in the entry stage
  logic                                           open_q;
  logic                                           open_now;
  logic      [  SETTLE_W-1:0]                     settle_left_q;
  logic                                           blocked;
  logic                                           blocked_q;
  logic                                           next_blocked;
  logic                                           before_clean;
  logic                                           next_clean;
  logic      [LOOP_TYPES-1:0]                     expect_cleared;
  logic      [LOOP_TYPES-1:0]                     expect_skipped;
  logic      [LOOP_TYPES-1:0]                     expect_counted;
  logic                                           history_known;

  // Window model
  logic      [LOOP_TYPES-1:0][WINDOW_COUNT_W-1:0] model_count_q;
  logic      [LOOP_TYPES-1:0]                     close_now;
  logic      [LOOP_TYPES-1:0]                     expect_close_q;
  sum_sign_e [ DECISIONS-1:0]                     expect_sign_q;
  long_sum_t [ DECISIONS-1:0]                     sum_next;

  assign reset_n = reset_vote(rst_n);

  // Checks start one cycle after reset, and the ones that use the history once it is full
  always_ff @(posedge clk or negedge reset_n) begin
    if (!reset_n) begin
      active <= 1'b0;
      fill_q <= '0;
    end else begin
      active <= 1'b1;
      if (!filled) begin
        fill_q <= fill_q + FILL_W'(1);
      end
    end
  end

  // The reset level counts as well. A reset that is already low at time 0 has no falling
  // edge, so until the first clock edge active and fill_q still hold their initial values.
  assign enabled = reset_n && active;
  assign filled  = fill_q == FILL_W'(HISTORY);

  // Input history
  always_ff @(posedge clk) begin
    beat_q[1] <= corr_lms_beat;
    over_range_q[1] <= |corr_lms_flags.over_range;
    gate_q[1] <= mon_lms_gate;
    enable_q[1] <= cfg_enable;
    hold_q[1] <= cfg_hold;
    alpha_q[1] <= cfg_alpha;
    for (int age = 2; age <= HISTORY; age++) begin
      alpha_q[age] <= alpha_q[age-1];
      beat_q[age] <= beat_q[age-1];
      over_range_q[age] <= over_range_q[age-1];
      gate_q[age] <= gate_q[age-1];
      enable_q[age] <= enable_q[age-1];
      hold_q[age] <= hold_q[age-1];
    end
  end

  // Step sequence as seen at the ports, from the close cycle to the done cycle, then the
  // settling entries
  assign open_now = open_q || (vote_step_close != '0);

  always_ff @(posedge clk or negedge reset_n) begin
    if (!reset_n) begin
      open_q <= 1'b0;
      settle_left_q <= '0;
    end else begin
      open_q <= open_now && !step_vote_done;
      if (step_vote_done) begin
        settle_left_q <= SETTLE_W'(SETTLE_EDGES);
      end else if (settle_left_q != '0) begin
        settle_left_q <= settle_left_q - SETTLE_W'(1);
      end
    end
  end

  // The entry in the cycle of the close pulse is on edge C + 1, the first settling one
  assign blocked = open_now || (settle_left_q != '0);

  // Settling of the neighbours of the entry stage beat: the one before it entered on the last
  // edge, and the one after it enters on the next edge, after any close of this entry
  always_ff @(posedge clk or negedge reset_n) begin
    if (!reset_n) begin
      blocked_q <= 1'b1;
    end else begin
      blocked_q <= blocked;
    end
  end

  assign next_blocked = (close_now != '0) || (open_now && !step_vote_done) || step_vote_done
                      || (settle_left_q > SETTLE_W'(1));

  // Clean neighbours for the boundary parts
  assign before_clean = enable_q[ENTRY+1][LOOP_SKEW] && !hold_q[ENTRY+1][LOOP_SKEW]
                      && !gate_q[ENTRY+1] && !over_range_q[ENTRY+1] && !blocked_q;
  assign next_clean = enable_q[ENTRY-1][LOOP_SKEW] && !hold_q[ENTRY-1][LOOP_SKEW]
                    && !gate_q[ENTRY-1] && !over_range_q[ENTRY-1] && !next_blocked;

  // Expected gating of the entry stage beat
  always_comb begin
    for (int loop_type = 0; loop_type < LOOP_TYPES; loop_type++) begin
      expect_cleared[loop_type] = !enable_q[ENTRY][loop_type];
      expect_skipped[loop_type] = hold_q[ENTRY][loop_type] || over_range_q[ENTRY] || gate_q[ENTRY];
      if (loop_type == LOOP_SKEW) begin
        expect_skipped[loop_type] = expect_skipped[loop_type]
                                  || over_range_q[ENTRY-1] || over_range_q[ENTRY+1];
      end
      expect_counted[loop_type] = loop_type < BUILT_TYPES && !expect_cleared[loop_type]
                                && !expect_skipped[loop_type] && !blocked;
    end
  end

  assign history_known = filled && !$isunknown(
      {over_range_q, gate_q, enable_q, hold_q, alpha_q[ENTRY]}
  );

  // Window model, driven by the entries that the checks below tie to the expected ones
  always_comb begin
    for (int loop_type = 0; loop_type < LOOP_TYPES; loop_type++) begin
      close_now[loop_type] = entry_counted[loop_type]
                           && model_count_q[loop_type] == WINDOW_COUNT_W'(VOTE_WINDOW - 1);
    end
    for (int decision = 0; decision < DECISIONS; decision++) begin
      if (decision < DECISION_SKEW0) begin
        sum_next[decision] = longint'(offset_gain_sum[decision])
                           + longint'(offset_gain_decision[decision]);
      end else begin
        sum_next[decision] = longint'($signed(skew_sum[decision-DECISION_SKEW0])) +
            longint'($signed(skew_decision[decision-DECISION_SKEW0]));
      end
    end
  end

  always_ff @(posedge clk or negedge reset_n) begin
    if (!reset_n) begin
      model_count_q  <= '0;
      expect_close_q <= '0;
      expect_sign_q  <= {DECISIONS{SUM_ZERO}};
    end else begin
      for (int loop_type = 0; loop_type < LOOP_TYPES; loop_type++) begin
        if (entry_cleared[loop_type] || close_now[loop_type]) begin
          model_count_q[loop_type] <= '0;
        end else if (entry_counted[loop_type]) begin
          model_count_q[loop_type] <= model_count_q[loop_type] + WINDOW_COUNT_W'(1);
        end
      end
      expect_close_q <= close_now;
      for (int decision = 0; decision < DECISIONS; decision++) begin
        if (close_now[(decision<DECISION_SKEW0)?loop_of(decision) : LOOP_SKEW]) begin
          expect_sign_q[decision] <= sign_code(sum_next[decision]);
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

  a_no_close_in_sequence :
  assert property (@(posedge clk) disable iff (!enabled) (vote_step_close != '0) |-> !open_q);

  // No beat counts from the close until the settling entries are over
  a_no_count_settling :
  assert property (@(posedge clk) disable iff (!enabled) blocked |-> (entry_counted == '0));

  for (genvar loop_type = 0; loop_type < LOOP_TYPES; loop_type++) begin : gen_type
    // Entry of each beat as the gate, LOOP_CTRL and flags of its own cycle and of its neighbours
    // say, and settling ends on exactly its last edge
    a_entry_cleared :
    assert property (@(posedge clk) disable iff (!enabled)
        history_known |-> entry_cleared[loop_type] == expect_cleared[loop_type]);

    a_entry_counted :
    assert property (@(posedge clk) disable iff (!enabled)
        history_known |-> entry_counted[loop_type] == expect_counted[loop_type]);

    a_clear_close_exclusive :
    assert property (@(posedge clk) disable iff (!enabled)
        !(vote_step_clear[loop_type] && vote_step_close[loop_type]));

    // A close exactly on the 256th counted beat since the last clear or close
    a_close_on_window :
    assert property (@(posedge clk) disable iff (!enabled)
        vote_step_close[loop_type] == expect_close_q[loop_type]);

    a_clear_follows_entry :
    assert property (@(posedge clk) disable iff (!enabled)
        entry_cleared[loop_type] |=> vote_step_clear[loop_type]);

    if (loop_type < BUILT_TYPES) begin : gen_built
      a_entry_skipped :
      assert property (@(posedge clk) disable iff (!enabled)
          history_known |-> entry_skipped[loop_type] == expect_skipped[loop_type]);

      a_count_model :
      assert property (@(posedge clk) disable iff (!enabled)
          window_count[loop_type] == model_count_q[loop_type]);

      a_count_skipped :
      assert property (@(posedge clk) disable iff (!enabled)
          !entry_cleared[loop_type] && !entry_counted[loop_type] |=> $stable(
          window_count[loop_type]
      ));
    end else begin : gen_absent
      a_never_counted :
      assert property (@(posedge clk) disable iff (!enabled) !entry_counted[loop_type]);
    end
  end

  for (genvar decision = 0; decision < DECISION_SKEW0; decision++) begin : gen_offset_gain
    localparam int LOOP = loop_of(decision);
    localparam int SUB = (decision < DECISION_GAIN1) ? decision : decision - DECISION_GAIN1 + 1;

    a_decision :
    assert property (@(posedge clk) disable iff (!enabled)
        entry_counted[LOOP] |-> int'(offset_gain_decision[decision]) == (
        (LOOP == LOOP_OFFSET) ? offset_expect(
        beat_q[ENTRY], SUB
    ) : gain_expect(
        beat_q[ENTRY], SUB
    )));

    a_sum_cleared :
    assert property (@(posedge clk) disable iff (!enabled)
        entry_cleared[LOOP] || close_now[LOOP] |=> offset_gain_sum[decision] == '0);

    a_sum_skipped :
    assert property (@(posedge clk) disable iff (!enabled)
        !entry_cleared[LOOP] && !entry_counted[LOOP] |=> $stable(
        offset_gain_sum[decision]
    ));

    a_sum_counted :
    assert property (@(posedge clk) disable iff (!enabled)
        entry_counted[LOOP] && !close_now[LOOP] |=>
        longint'(offset_gain_sum[decision]) == $past(
        sum_next[decision]
    ));

    a_sign :
    assert property (@(posedge clk) disable iff (!enabled)
        vote_step_sign[decision] == expect_sign_q[decision]);
  end

  if (HAS_SKEW) begin : gen_skew
    for (genvar sub = 0; sub < SUBADCS; sub++) begin : gen_sub
      localparam int unsigned DECISION = DECISION_SKEW0 + sub;

      // Boundary parts are dropped whole when the neighbour beat is not clean
      a_decision :
      assert property (@(posedge clk) disable iff (!enabled)
          entry_counted[LOOP_SKEW] && history_known |-> longint'($signed(
          skew_decision[sub]
      )) == skew_expect(
          beat_q[ENTRY],
          beat_q[ENTRY+1],
          beat_q[ENTRY-1],
          alpha_q[ENTRY],
          before_clean,
          next_clean,
          sub
      ));

      a_sum_cleared :
      assert property (@(posedge clk) disable iff (!enabled)
          entry_cleared[LOOP_SKEW] || close_now[LOOP_SKEW] |=> skew_sum[sub] == '0);

      a_sum_skipped :
      assert property (@(posedge clk) disable iff (!enabled)
          !entry_cleared[LOOP_SKEW] && !entry_counted[LOOP_SKEW] |=> $stable(
          skew_sum[sub]
      ));

      a_sum_counted :
      assert property (@(posedge clk) disable iff (!enabled)
          entry_counted[LOOP_SKEW] && !close_now[LOOP_SKEW] |=>
          longint'($signed(
          skew_sum[sub]
      )) == $past(
          sum_next[DECISION]
      ));

      // The window sum never overflows: it stays within the counted beats' largest decisions
      a_decision_bound :
      assert property (@(posedge clk) disable iff (!enabled)
          entry_counted[LOOP_SKEW] |->
          longint'($signed(
          skew_decision[sub]
      )) <= SKEW_DECISION_MAX && longint'($signed(
          skew_decision[sub]
      )) >= -SKEW_DECISION_MAX);

      a_sum_bound :
      assert property (@(posedge clk) disable iff (!enabled) longint'($signed(
          skew_sum[sub]
      )) <= longint'(window_count[LOOP_SKEW]) * SKEW_DECISION_MAX && longint'($signed(
          skew_sum[sub]
      )) >= -longint'(window_count[LOOP_SKEW]) * SKEW_DECISION_MAX);

      a_no_overflow :
      assert property (@(posedge clk) disable iff (!enabled)
          entry_counted[LOOP_SKEW] |->
          sum_next[DECISION] <= SKEW_SUM_MAX && sum_next[DECISION] >= -SKEW_SUM_MAX - 1);

      a_sign :
      assert property (@(posedge clk) disable iff (!enabled)
          vote_step_sign[DECISION] == expect_sign_q[DECISION]);
    end
  end else begin : gen_go
    for (genvar sub = 0; sub < SUBADCS; sub++) begin : gen_sub
      a_no_skew_sign :
      assert property (@(posedge clk) disable iff (!enabled)
          vote_step_sign[DECISION_SKEW0+sub] == SUM_ZERO);
    end
  end

endmodule
