// Estimator vote unit
//
// Every corrected output beat becomes one decision per coefficient, and all decisions enter the
// window sums four edges after the beat leaves the datapath. Offset and gain decisions are signs
// taken as the beat arrives and then delayed. The skew decision is a sum of gap magnitudes that
// needs lane 0 of the next beat, so it is reduced over the same four stages ahead of the wide
// accumulate. The 256th counted beat closes a window, and from a close until the last write of
// the step sequence has reached every beat in flight, every beat is skipped.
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
  localparam int unsigned OFFSET_GAIN_DECISIONS = DECISION_SKEW1;

  // Entry edges skipped after the edge that ends the last slot of a step sequence
  localparam int unsigned SETTLE_EDGES = HAS_SKEW ? DP_STAGES_GOS + 5 : DP_STAGES_GO + 4;
  localparam int unsigned SETTLE_W = $clog2(SETTLE_EDGES + 1);
  localparam logic [SETTLE_W-1:0] SETTLE_LOAD = SETTLE_W'(SETTLE_EDGES - 1);

  localparam logic [WINDOW_COUNT_W-1:0] WINDOW_LAST = WINDOW_COUNT_W'(VOTE_WINDOW - 1);

  // Skew magnitudes: one gap, four gaps, one decision and a window sum
  localparam int unsigned GAP_W = OUT_W;
  localparam int unsigned GAP_SUM_W = GAP_W + 2;
  localparam int unsigned SKEW_DECISION_W = GAP_SUM_W + 1;
  localparam int unsigned SKEW_SUM_W = 28;

  localparam int unsigned WIDE_W = OUT_W + 1;
  localparam int unsigned LANE_LAST = LANES - 1;

  typedef logic signed [WIDE_W-1:0] wide_t;
  typedef logic signed [1:0] unit_sign_t;
  typedef logic [GAP_W-1:0] gap_t;
  typedef logic [GAP_SUM_W-1:0] gap_sum_t;
  typedef logic signed [SKEW_DECISION_W-1:0] skew_decision_t;
  typedef logic signed [SKEW_SUM_W-1:0] skew_sum_t;

  // Gating of one beat per loop type
  typedef struct packed {
    logic [LOOP_TYPES-1:0]  cleared;
    logic [BUILT_TYPES-1:0] skipped;
  } beat_gate_t;

  // After a reset LOOP_CTRL is zero, so the beats still in flight count as cleared
  localparam beat_gate_t BEAT_GATE_RESET = '{cleared: '1, skipped: '0};

  // Magnitudes are compared without forming them: |a| - |b| has the sign of
  // (a - b)(a + b) = a^2 - b^2, which is the sign of a - b times the sign of a + b.
  function automatic unit_sign_t level_compare(input out_sample_t left, input out_sample_t right);
    wide_t difference;
    wide_t sum;
    difference = wide_t'(left) - wide_t'(right);
    sum = wide_t'(left) + wide_t'(right);
    if (left == right || sum == '0) begin
      return 2'sd0;
    end else if (difference[WIDE_W-1] != sum[WIDE_W-1]) begin
      return -2'sd1;
    end
    return 2'sd1;
  endfunction

  // |right - left|, with both differences formed in parallel
  function automatic gap_t gap_magnitude(input out_sample_t right, input out_sample_t left);
    wide_t rise;
    gap_t  fall;
    rise = wide_t'(right) - wide_t'(left);
    fall = gap_t'(wide_t'(left) - wide_t'(right));
    return rise[WIDE_W-1] ? fall : rise[GAP_W-1:0];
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

  function automatic sum_sign_e vote_sign(input vote_sum_t sum);
    if (sum[VOTE_SUM_W-1]) begin
      return SUM_NEGATIVE;
    end else if (sum != '0) begin
      return SUM_POSITIVE;
    end
    return SUM_ZERO;
  endfunction

  function automatic sum_sign_e skew_sign(input skew_sum_t sum);
    if (sum[SKEW_SUM_W-1]) begin
      return SUM_NEGATIVE;
    end else if (sum != '0) begin
      return SUM_POSITIVE;
    end
    return SUM_ZERO;
  endfunction

  // Beat at the datapath output
  logic                                                           beat_over_range;
  logic                                                           beat_gated;
  beat_gate_t                                                     gate_d;

  // Offset and gain decisions
  unit_sign_t     [              SUBADCS-1:0][        GROUPS-1:0] offset_signs;
  unit_sign_t     [              SUBADCS-1:1][        GROUPS-1:0] gain_signs;
  decision_t      [OFFSET_GAIN_DECISIONS-1:0]                     offset_gain_decision;
  decision_t      [OFFSET_GAIN_DECISIONS-1:0]                     offset_gain_s1;
  decision_t      [OFFSET_GAIN_DECISIONS-1:0]                     offset_gain_s2;
  decision_t      [OFFSET_GAIN_DECISIONS-1:0]                     offset_gain_s3;
  decision_t      [OFFSET_GAIN_DECISIONS-1:0]                     offset_gain_s4;

  // Gating pipeline, with the skew span rule applied on the way into stage 2
  beat_gate_t                                                     gate_s1;
  beat_gate_t                                                     gate_span;
  beat_gate_t                                                     gate_s2;
  beat_gate_t                                                     gate_s3;
  beat_gate_t                                                     gate_s4;

  // Entry of the stage 4 beat
  logic                                                           settling;
  logic           [          BUILT_TYPES-1:0]                     counted;
  logic           [          BUILT_TYPES-1:0]                     close;
  logic           [          BUILT_TYPES-1:0]                     sum_clear;
  logic           [          BUILT_TYPES-1:0]                     sum_enable;
  logic           [          BUILT_TYPES-1:0][WINDOW_COUNT_W-1:0] window_count_q;

  // Window sums, the skew ones read by the bound checker in GO
  vote_sum_t      [OFFSET_GAIN_DECISIONS-1:0]                     offset_gain_sum_q;
  /* verilator lint_off UNUSEDSIGNAL */
  skew_decision_t [              SUBADCS-1:1]                     skew_decision_s4;
  skew_sum_t      [              SUBADCS-1:1]                     skew_sum_q;
  /* verilator lint_on UNUSEDSIGNAL */

  // Step sequence and settling
  logic                                                           sequence_q;
  logic                                                           sequence_d;
  logic                                                           sequence_end;
  logic                                                           done_q;
  logic           [             SETTLE_W-1:0]                     settle_q;
  logic           [             SETTLE_W-1:0]                     settle_d;
  logic                                                           settle_en;

  // Outputs
  logic           [          BUILT_TYPES-1:0]                     close_q;
  logic           [           LOOP_TYPES-1:0]                     clear_q;

  // Gating sampled with the beat
  assign beat_over_range = |corr_lms_flags.over_range;
  assign beat_gated = beat_over_range || mon_lms_gate;

  always_comb begin
    gate_d.cleared = ~cfg_enable;
    gate_d.skipped = cfg_hold[BUILT_TYPES-1:0] | {BUILT_TYPES{beat_gated}};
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

  // These only wait for the skew decisions
  always_ff @(posedge clk) begin
    offset_gain_s1 <= offset_gain_decision;
    offset_gain_s2 <= offset_gain_s1;
    offset_gain_s3 <= offset_gain_s2;
    offset_gain_s4 <= offset_gain_s3;
  end

  // Skew decisions. Gap i is |y_i - y_(i-1)|, and the right gap of lane 15 is the boundary gap
  // to lane 0 of the next beat, which is at the input one cycle later. Stage 2 holds the four
  // left gaps and the in-beat right gaps of each sub-converter summed, stage 3 adds the boundary
  // gap and stage 4 the difference, so no adder here is wider than 19 bits.
  if (HAS_SKEW) begin : gen_skew
    gap_t           [LANE_LAST:1] gap;
    gap_t           [LANE_LAST:1] gap_s1;
    out_sample_t                  last_s1;
    logic                         boundary_drop;
    gap_t                         boundary_gap;
    gap_t                         edge_gap;
    gap_sum_t       [SUBADCS-1:1] left_sum;
    gap_sum_t       [SUBADCS-1:1] right_sum;
    gap_sum_t       [SUBADCS-1:1] left_s2;
    gap_sum_t       [SUBADCS-1:1] right_s2;
    gap_t                         boundary_s2;
    gap_sum_t       [SUBADCS-1:1] left_s3;
    gap_sum_t       [SUBADCS-1:1] right_s3;
    skew_decision_t [SUBADCS-1:1] skew_decision;
    logic           [        1:0] over_range_s1;
    logic                         span_blocked;

    // In-beat gaps
    always_comb begin
      for (int lane = 1; lane < LANES; lane++) begin
        gap[lane] = gap_magnitude(corr_lms_beat[lane], corr_lms_beat[lane-1]);
      end
    end

    always_ff @(posedge clk) begin
      gap_s1  <= gap;
      last_s1 <= corr_lms_beat[LANE_LAST];
    end

    // A gated next beat drops the whole boundary term, both of its gaps
    assign boundary_drop = beat_gated;
    assign boundary_gap = boundary_drop ? '0 : gap_magnitude(corr_lms_beat[0], last_s1);
    assign edge_gap = boundary_drop ? '0 : gap_s1[LANE_LAST];

    always_comb begin
      for (int sub = 1; sub < SUBADCS; sub++) begin
        left_sum[sub]  = '0;
        right_sum[sub] = '0;
        for (int group = 0; group < GROUPS; group++) begin
          if (group * SUBADCS + sub == LANE_LAST) begin
            left_sum[sub] = left_sum[sub] + gap_sum_t'(edge_gap);
          end else begin
            left_sum[sub] = left_sum[sub] + gap_sum_t'(gap_s1[group*SUBADCS+sub]);
          end
          if (group * SUBADCS + sub < LANE_LAST) begin
            right_sum[sub] = right_sum[sub] + gap_sum_t'(gap_s1[group*SUBADCS+sub+1]);
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      left_s2     <= left_sum;
      right_s2    <= right_sum;
      boundary_s2 <= boundary_gap;
    end

    always_ff @(posedge clk) begin
      left_s3 <= left_s2;
      for (int sub = 1; sub < SUBADCS - 1; sub++) begin
        right_s3[sub] <= right_s2[sub];
      end
      right_s3[SUBADCS-1] <= right_s2[SUBADCS-1] + gap_sum_t'(boundary_s2);
    end

    always_comb begin
      for (int sub = 1; sub < SUBADCS; sub++) begin
        skew_decision[sub] = skew_decision_t'(left_s3[sub]) - skew_decision_t'(right_s3[sub]);
      end
    end

    always_ff @(posedge clk) begin
      skew_decision_s4 <= skew_decision;
    end

    // The differentiator of a beat reads the previous and the next beat, so an over-range bit
    // in either one keeps the beat out of the skew window. The stage 1 beat sees the previous
    // beat's flag in the register behind it and the next beat's at the input.
    elb_tmr_reg #(
        .WIDTH      (2),
        .RESET_VALUE('0)
    ) u_over_range_reg (
        .clk   (clk),
        .rst_n (rst_n),
        .enable(1'b1),
        .d     ({over_range_s1[0], beat_over_range}),
        .q     (over_range_s1)
    );

    assign span_blocked = over_range_s1[1] || beat_over_range;

    always_comb begin
      gate_span = gate_s1;
      gate_span.skipped[LOOP_SKEW] = gate_s1.skipped[LOOP_SKEW] || span_blocked;
    end

    // Skew window sums
    for (genvar sub = 1; sub < SUBADCS; sub++) begin : gen_skew_sum
      skew_sum_t                         sum_next;
      skew_sum_t                         sum_d;
      logic      [$bits(sum_sign_e)-1:0] sign_q;

      assign sum_next = skew_sum_q[sub] + skew_sum_t'(skew_decision_s4[sub]);
      assign sum_d = sum_clear[LOOP_SKEW] ? '0 : sum_next;

      elb_tmr_reg #(
          .WIDTH      (SKEW_SUM_W),
          .RESET_VALUE('0)
      ) u_sum_reg (
          .clk   (clk),
          .rst_n (rst_n),
          .enable(sum_enable[LOOP_SKEW]),
          .d     (sum_d),
          .q     (skew_sum_q[sub])
      );

      elb_tmr_reg #(
          .WIDTH      ($bits(sum_sign_e)),
          .RESET_VALUE(SUM_ZERO)
      ) u_sign_reg (
          .clk   (clk),
          .rst_n (rst_n),
          .enable(close[LOOP_SKEW]),
          .d     (skew_sign(sum_next)),
          .q     (sign_q)
      );

      assign vote_step_sign[DECISION_SKEW1+sub-1] = sum_sign_e'(sign_q);
    end
  end else begin : gen_no_skew
    // GO has no skew loop to hold
    logic unused_skew_hold;
    assign unused_skew_hold = cfg_hold[LOOP_SKEW];

    assign gate_span = gate_s1;
    assign skew_decision_s4 = '0;
    assign skew_sum_q = '0;

    for (genvar sub = 1; sub < SUBADCS; sub++) begin : gen_skew_sign
      assign vote_step_sign[DECISION_SKEW1+sub-1] = SUM_ZERO;
    end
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
      .d     (gate_span),
      .q     (gate_s2)
  );

  elb_tmr_reg #(
      .WIDTH      ($bits(beat_gate_t)),
      .RESET_VALUE(BEAT_GATE_RESET)
  ) u_gate_s3_reg (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(1'b1),
      .d     (gate_s2),
      .q     (gate_s3)
  );

  elb_tmr_reg #(
      .WIDTH      ($bits(beat_gate_t)),
      .RESET_VALUE(BEAT_GATE_RESET)
  ) u_gate_s4_reg (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(1'b1),
      .d     (gate_s3),
      .q     (gate_s4)
  );

  // Entry classification
  assign settling = sequence_q || (settle_q != '0);

  // Windows per loop type
  for (genvar loop_type = 0; loop_type < BUILT_TYPES; loop_type++) begin : gen_window
    logic [WINDOW_COUNT_W-1:0] count_d;

    assign counted[loop_type] = !gate_s4.cleared[loop_type] && !gate_s4.skipped[loop_type]
                              && !settling;
    assign close[loop_type] = counted[loop_type] && (window_count_q[loop_type] == WINDOW_LAST);

    assign sum_clear[loop_type] = gate_s4.cleared[loop_type] || close[loop_type];
    assign sum_enable[loop_type] = gate_s4.cleared[loop_type] || counted[loop_type];
    assign count_d = sum_clear[loop_type] ? '0 : window_count_q[loop_type] + WINDOW_COUNT_W'(1);

    elb_tmr_reg #(
        .WIDTH      (WINDOW_COUNT_W),
        .RESET_VALUE('0)
    ) u_count_reg (
        .clk   (clk),
        .rst_n (rst_n),
        .enable(sum_enable[loop_type]),
        .d     (count_d),
        .q     (window_count_q[loop_type])
    );
  end

  // Offset and gain window sums and closed signs
  for (genvar decision = 0; decision < OFFSET_GAIN_DECISIONS; decision++) begin : gen_sum
    localparam int unsigned LOOP = (decision < DECISION_GAIN1) ? LOOP_OFFSET : LOOP_GAIN;

    vote_sum_t                         sum_next;
    vote_sum_t                         sum_d;
    logic      [$bits(sum_sign_e)-1:0] sign_q;

    assign sum_next = offset_gain_sum_q[decision] + vote_sum_t'(offset_gain_s4[decision]);
    assign sum_d = sum_clear[LOOP] ? '0 : sum_next;

    elb_tmr_reg #(
        .WIDTH      (VOTE_SUM_W),
        .RESET_VALUE('0)
    ) u_sum_reg (
        .clk   (clk),
        .rst_n (rst_n),
        .enable(sum_enable[LOOP]),
        .d     (sum_d),
        .q     (offset_gain_sum_q[decision])
    );

    elb_tmr_reg #(
        .WIDTH      ($bits(sum_sign_e)),
        .RESET_VALUE(SUM_ZERO)
    ) u_sign_reg (
        .clk   (clk),
        .rst_n (rst_n),
        .enable(close[LOOP]),
        .d     (vote_sign(sum_next)),
        .q     (sign_q)
    );

    assign vote_step_sign[decision] = sum_sign_e'(sign_q);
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
      .d     (gate_s4.cleared),
      .q     (clear_q)
  );

  assign vote_step_close[BUILT_TYPES-1:0] = close_q;
  if (!HAS_SKEW) begin : gen_no_skew_close
    assign vote_step_close[LOOP_SKEW] = 1'b0;
  end
  assign vote_step_clear = clear_q;

endmodule
