// Estimator vote unit
//
// We form the decisions of each corrected output beat over two cycles. Everything inside the
// beat is decided and summed as the beat arrives, and only the skew compare of sub-converter 3
// in the last group waits a cycle for lane 0 of the next beat. On the following edge every loop
// type clears, skips or counts the beat, and the 256th counted beat closes the window and hands
// the signs of the sums to the step engine. From a close until the step sequence has ended and
// its last write has reached the output, every beat is skipped.
module elb_lms_vote
  import elb_pkg::*;
#(
    parameter variant_e VARIANT = VARIANT_GOS
) (
    input  logic                         clk,
    input  logic        [           2:0] rst_n,
    input  out_beat_t                    corr_lms_beat,
    input  beat_flags_t                  corr_lms_flags,
    input  logic                         mon_lms_gate,
    input  logic        [LOOP_TYPES-1:0] cfg_enable,
    input  logic        [LOOP_TYPES-1:0] cfg_hold,
    input  logic                         step_vote_done,
    output logic        [LOOP_TYPES-1:0] vote_step_close,
    output sum_sign_e   [ DECISIONS-1:0] vote_step_sign,
    output logic        [LOOP_TYPES-1:0] vote_step_clear
);

  // Built loop types and decisions, skew last
  localparam bit HAS_SKEW = VARIANT == VARIANT_GOS;
  localparam int unsigned BUILT_TYPES = HAS_SKEW ? LOOP_TYPES : LOOP_SKEW;
  localparam int unsigned BUILT_DECISIONS = HAS_SKEW ? DECISIONS : DECISION_SKEW1;

  // Beats skipped after the last slot of a step sequence
  localparam int unsigned SETTLE_BEATS = HAS_SKEW ? VOTE_SETTLE_GOS : VOTE_SETTLE_GO;
  localparam int unsigned SETTLE_W = $clog2(SETTLE_BEATS + 1);
  localparam logic [SETTLE_W-1:0] SETTLE_LOAD = SETTLE_W'(SETTLE_BEATS - 1);

  localparam logic [WINDOW_COUNT_W-1:0] WINDOW_LAST = WINDOW_COUNT_W'(VOTE_WINDOW - 1);

  // Sums of two samples, and of three with one doubled
  localparam int unsigned WIDE_W = OUT_W + 1;
  localparam int unsigned TRIPLE_W = OUT_W + 2;
  localparam int unsigned LANE_LAST = LANES - 1;

  typedef logic signed [WIDE_W-1:0] wide_t;
  typedef logic signed [TRIPLE_W-1:0] triple_t;
  typedef logic signed [1:0] unit_sign_t;

  // Gating of one beat per loop type
  typedef struct packed {
    logic [LOOP_TYPES-1:0]  cleared;
    logic [BUILT_TYPES-1:0] skipped;
  } beat_gate_t;

  // After a reset LOOP_CTRL is zero, so the beats still in flight count as cleared
  localparam beat_gate_t BEAT_GATE_RESET = '{cleared: '1, skipped: '0};

  function automatic int unsigned decision_type(input int unsigned decision);
    if (decision < DECISION_GAIN1) begin
      return LOOP_OFFSET;
    end else if (decision < DECISION_SKEW1) begin
      return LOOP_GAIN;
    end
    return LOOP_SKEW;
  endfunction

  // Magnitudes are compared without forming them: |a| - |b| has the sign of
  // (a - b)(a + b) = a^2 - b^2, which is the sign of a - b times the sign of a + b.
  function automatic unit_sign_t product_sign(input logic difference_negative,
                                              input logic difference_zero, input logic sum_negative,
                                              input logic sum_zero);
    if (difference_zero || sum_zero) begin
      return 2'sd0;
    end else if (difference_negative != sum_negative) begin
      return -2'sd1;
    end
    return 2'sd1;
  endfunction

  // sign(|left| - |right|) of two samples
  function automatic unit_sign_t level_compare(input out_sample_t left, input out_sample_t right);
    wide_t difference;
    wide_t sum;
    difference = wide_t'(left) - wide_t'(right);
    sum = wide_t'(left) + wide_t'(right);
    return product_sign(difference[WIDE_W-1], left == right, sum[WIDE_W-1], sum == '0);
  endfunction

  // sign(|middle - left| - |right - middle|) of three neighbours
  function automatic unit_sign_t gap_compare(input out_sample_t left, input out_sample_t middle,
                                             input out_sample_t right);
    triple_t bend;
    wide_t   span;
    bend = (triple_t'(middle) <<< 1) - triple_t'(left) - triple_t'(right);
    span = wide_t'(right) - wide_t'(left);
    return product_sign(bend[TRIPLE_W-1], bend == '0, span[WIDE_W-1], left == right);
  endfunction

  function automatic unit_sign_t sample_sign(input out_sample_t sample);
    if (sample[OUT_W-1]) begin
      return -2'sd1;
    end else if (sample != '0) begin
      return 2'sd1;
    end
    return 2'sd0;
  endfunction

  function automatic decision_t group_sum(input unit_sign_t [GROUPS-1:0] signs);
    decision_t sum;
    sum = '0;
    for (int group = 0; group < GROUPS; group++) begin
      sum = sum + decision_t'(signs[group]);
    end
    return sum;
  endfunction

  function automatic sum_sign_e sum_sign(input vote_sum_t sum);
    if (sum[VOTE_SUM_W-1]) begin
      return SUM_NEGATIVE;
    end else if (sum != '0) begin
      return SUM_POSITIVE;
    end
    return SUM_ZERO;
  endfunction

  // In-beat decisions and gating, stage 1
  unit_sign_t [        SUBADCS-1:0][GROUPS-1:0] offset_signs;
  unit_sign_t [        SUBADCS-1:1][GROUPS-1:0] gain_signs;
  decision_t  [ DECISION_SKEW1-1:0]             offset_gain_decision;
  decision_t  [ DECISION_SKEW1-1:0]             offset_gain_s1;
  beat_gate_t                                   gate_d;
  beat_gate_t                                   gate_s1;

  // Decisions and gating, stage 2
  decision_t  [BUILT_DECISIONS-1:0]             decision_d;
  decision_t  [BUILT_DECISIONS-1:0]             decision_s2;
  beat_gate_t                                   gate_s2;

  // Entry of the stage 2 beat
  logic                                         settling;
  logic       [    BUILT_TYPES-1:0]             counted;
  logic       [    BUILT_TYPES-1:0]             close;

  // Step sequence and settling
  logic                                         sequence_q;
  logic                                         sequence_d;
  logic                                         sequence_end;
  logic                                         done_q;
  logic       [       SETTLE_W-1:0]             settle_q;
  logic       [       SETTLE_W-1:0]             settle_d;
  logic                                         settle_en;

  // Outputs
  logic       [    BUILT_TYPES-1:0]             close_q;
  logic       [     LOOP_TYPES-1:0]             clear_q;

  // Gating sampled with the beat
  always_comb begin
    gate_d.cleared = ~cfg_enable;
    gate_d.skipped = cfg_hold[BUILT_TYPES-1:0]
                   | {BUILT_TYPES{(|corr_lms_flags.over_range) || mon_lms_gate}};
  end

  // The frame flag is for the aligner
  logic unused_frame_sync;
  assign unused_frame_sync = corr_lms_flags.frame_sync;

  // Offset and gain decisions
  always_comb begin
    for (int group = 0; group < GROUPS; group++) begin
      for (int sub = 0; sub < SUBADCS; sub++) begin
        offset_signs[sub][group] = sample_sign(corr_lms_beat[group*SUBADCS+sub]);
      end
      for (int sub = 1; sub < SUBADCS; sub++) begin
        gain_signs[sub][group] =
            level_compare(corr_lms_beat[group*SUBADCS], corr_lms_beat[group*SUBADCS+sub]);
      end
    end
  end

  always_comb begin
    for (int sub = 0; sub < SUBADCS; sub++) begin
      offset_gain_decision[DECISION_OFFSET0+sub] = group_sum(offset_signs[sub]);
    end
    for (int sub = 1; sub < SUBADCS; sub++) begin
      offset_gain_decision[DECISION_GAIN1+sub-1] = group_sum(gain_signs[sub]);
    end
  end

  always_ff @(posedge clk) begin
    offset_gain_s1 <= offset_gain_decision;
  end

  assign decision_d[DECISION_SKEW1-1:0] = offset_gain_s1;

  // Skew decisions compare the gap to the left neighbour with the gap to the right one. The
  // right neighbour of the last lane is lane 0 of the next beat, so for that lane we hold
  // 2 y_15 - y_14 and y_14 and finish the compare when the next beat is at the input.
  if (HAS_SKEW) begin : gen_skew_decision
    unit_sign_t  [SUBADCS-1:1][GROUPS-1:0] skew_signs;
    decision_t   [SUBADCS-1:1]             skew_decision;
    decision_t   [SUBADCS-1:1]             skew_s1;
    triple_t                               last_bend_s1;
    out_sample_t                           last_left_s1;
    out_sample_t                           next_first;
    triple_t                               last_bend;
    wide_t                                 last_span;
    unit_sign_t                            last_sign;

    always_comb begin
      for (int group = 0; group < GROUPS; group++) begin
        for (int sub = 1; sub < SUBADCS; sub++) begin
          if (group * SUBADCS + sub < LANE_LAST) begin
            skew_signs[sub][group] = gap_compare(
              corr_lms_beat[group*SUBADCS+sub-1],
              corr_lms_beat[group*SUBADCS+sub],
              corr_lms_beat[group*SUBADCS+sub+1]
            );
          end else begin
            skew_signs[sub][group] = 2'sd0;
          end
        end
      end
    end

    always_comb begin
      for (int sub = 1; sub < SUBADCS; sub++) begin
        skew_decision[sub] = group_sum(skew_signs[sub]);
      end
    end

    always_ff @(posedge clk) begin
      skew_s1 <= skew_decision;
      last_bend_s1 <= (triple_t'(corr_lms_beat[LANE_LAST]) <<< 1)
                    - triple_t'(corr_lms_beat[LANE_LAST-1]);
      last_left_s1 <= corr_lms_beat[LANE_LAST-1];
    end

    // Gap compare of the last lane
    assign next_first = corr_lms_beat[0];
    assign last_bend = last_bend_s1 - triple_t'(next_first);
    assign last_span = wide_t'(next_first) - wide_t'(last_left_s1);
    assign last_sign = product_sign(
        last_bend[TRIPLE_W-1],
        last_bend_s1 == triple_t'(next_first),
        last_span[WIDE_W-1],
        next_first == last_left_s1
    );

    assign decision_d[DECISIONS-2:DECISION_SKEW1] = skew_s1[SUBADCS-2:1];
    assign decision_d[DECISIONS-1] = skew_s1[SUBADCS-1] + decision_t'(last_sign);
  end else begin : gen_no_skew_decision
    // GO has no skew loop to hold
    logic unused_skew_hold;
    assign unused_skew_hold = cfg_hold[LOOP_SKEW];
  end

  always_ff @(posedge clk) begin
    decision_s2 <= decision_d;
  end

  // Gating pipeline
  elb_tmr_reg #(
      .WIDTH      ($bits(beat_gate_t)),
      .RESET_VALUE(BEAT_GATE_RESET)
  ) u_gate_s1_reg (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(1'b1),
      .d     (gate_d),
      .q     (gate_s1)
  );

  elb_tmr_reg #(
      .WIDTH      ($bits(beat_gate_t)),
      .RESET_VALUE(BEAT_GATE_RESET)
  ) u_gate_s2_reg (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(1'b1),
      .d     (gate_s1),
      .q     (gate_s2)
  );

  // Entry classification
  assign settling = sequence_q || (settle_q != '0);

  // Windows per loop type
  for (genvar loop_type = 0; loop_type < BUILT_TYPES; loop_type++) begin : gen_window
    logic [WINDOW_COUNT_W-1:0] count_q;
    logic [WINDOW_COUNT_W-1:0] count_d;
    logic                      count_en;

    assign counted[loop_type] = !gate_s2.cleared[loop_type] && !gate_s2.skipped[loop_type]
                              && !settling;
    assign close[loop_type] = counted[loop_type] && (count_q == WINDOW_LAST);

    assign count_en = gate_s2.cleared[loop_type] || counted[loop_type];
    assign count_d = (gate_s2.cleared[loop_type] || close[loop_type]) ?
        '0 : count_q + WINDOW_COUNT_W'(1);

    elb_tmr_reg #(
        .WIDTH      (WINDOW_COUNT_W),
        .RESET_VALUE('0)
    ) u_count_reg (
        .clk   (clk),
        .rst_n (rst_n),
        .enable(count_en),
        .d     (count_d),
        .q     (count_q)
    );
  end

  // Window sums and closed signs per decision
  for (genvar decision = 0; decision < DECISIONS; decision++) begin : gen_sum
    localparam int unsigned LOOP = decision_type(decision);

    if (decision < BUILT_DECISIONS) begin : gen_built
      vote_sum_t                         sum_q;
      vote_sum_t                         sum_next;
      vote_sum_t                         sum_d;
      logic                              sum_en;
      logic      [$bits(sum_sign_e)-1:0] sign_q;

      assign sum_next = sum_q + vote_sum_t'(decision_s2[decision]);
      assign sum_en = gate_s2.cleared[LOOP] || counted[LOOP];
      assign sum_d = (gate_s2.cleared[LOOP] || close[LOOP]) ? '0 : sum_next;

      elb_tmr_reg #(
          .WIDTH      (VOTE_SUM_W),
          .RESET_VALUE('0)
      ) u_sum_reg (
          .clk   (clk),
          .rst_n (rst_n),
          .enable(sum_en),
          .d     (sum_d),
          .q     (sum_q)
      );

      elb_tmr_reg #(
          .WIDTH      ($bits(sum_sign_e)),
          .RESET_VALUE(SUM_ZERO)
      ) u_sign_reg (
          .clk   (clk),
          .rst_n (rst_n),
          .enable(close[LOOP]),
          .d     (sum_sign(sum_next)),
          .q     (sign_q)
      );

      assign vote_step_sign[decision] = sum_sign_e'(sign_q);
    end else begin : gen_absent
      assign vote_step_sign[decision] = SUM_ZERO;
    end
  end

  // A close opens the step sequence, whose last slot starts the settle count. The end is
  // registered for timing, and the settle count is one shorter to make up for it, so the
  // same entries are skipped.
  elb_tmr_reg #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_done_reg (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(1'b1),
      .d     (step_vote_done),
      .q     (done_q)
  );

  assign sequence_end = sequence_q && done_q;
  assign sequence_d = (|close) || (sequence_q && !done_q);

  assign settle_en = sequence_end || (settle_q != '0);
  assign settle_d = sequence_end ? SETTLE_LOAD : settle_q - SETTLE_W'(1);

  elb_tmr_reg #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_sequence_reg (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(1'b1),
      .d     (sequence_d),
      .q     (sequence_q)
  );

  elb_tmr_reg #(
      .WIDTH      (SETTLE_W),
      .RESET_VALUE('0)
  ) u_settle_reg (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(settle_en),
      .d     (settle_d),
      .q     (settle_q)
  );

  // Close and clear pulses
  elb_tmr_reg #(
      .WIDTH      (BUILT_TYPES),
      .RESET_VALUE('0)
  ) u_close_reg (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(1'b1),
      .d     (close),
      .q     (close_q)
  );

  elb_tmr_reg #(
      .WIDTH      (LOOP_TYPES),
      .RESET_VALUE('0)
  ) u_clear_reg (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(1'b1),
      .d     (gate_s2.cleared),
      .q     (clear_q)
  );

  assign vote_step_close[BUILT_TYPES-1:0] = close_q;
  if (!HAS_SKEW) begin : gen_no_skew_close
    assign vote_step_close[LOOP_SKEW] = 1'b0;
  end
  assign vote_step_clear = clear_q;

endmodule
