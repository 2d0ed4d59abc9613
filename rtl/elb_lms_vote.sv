// Estimator vote unit
//
// Every corrected output beat becomes one decision per coefficient, and all decisions enter the
// window sums four edges after the beat leaves the datapath. Offset and gain decisions are signs
// taken as the beat arrives and then delayed. The skew decisions are built from parts, each a
// gap sum and an alpha term, reduced over the same four stages. The boundary parts of s_0 and
// s_3 read the neighbour beats and are kept or dropped whole at the entry, once we know whether
// the neighbour was clean. The 256th counted beat closes a window, and from a close until the
// last write of the step sequence has reached every beat in flight, every beat is skipped.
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
    input  alpha_cfg_t                   cfg_alpha,
    input  logic                         step_vote_done,
    output logic        [LOOP_TYPES-1:0] vote_step_close,
    output sum_sign_e   [ DECISIONS-1:0] vote_step_sign,
    output logic        [LOOP_TYPES-1:0] vote_step_clear
);

  // Built loop types, skew last
  localparam bit HAS_SKEW = VARIANT == VARIANT_GOS;
  localparam int unsigned BUILT_TYPES = HAS_SKEW ? LOOP_TYPES : LOOP_SKEW;
  localparam int unsigned OFFSET_GAIN_DECISIONS = DECISION_SKEW0;

  // Entry edges skipped after the edge that ends the last slot of a step sequence
  localparam int unsigned SETTLE_EDGES = HAS_SKEW ? DP_STAGES_GOS + 5 : DP_STAGES_GO + 4;
  localparam int unsigned SETTLE_W = $clog2(SETTLE_EDGES + 1);
  localparam logic [SETTLE_W-1:0] SETTLE_LOAD = SETTLE_W'(SETTLE_EDGES - 1);

  localparam logic [WINDOW_COUNT_W-1:0] WINDOW_LAST = WINDOW_COUNT_W'(VOTE_WINDOW - 1);

  // Skew widths: a gap, a level, sums of four, one part and a window sum. A part is a gap sum
  // within 4 * 65535 and three alpha terms within 65536 each, so 20 bits hold it.
  localparam int unsigned GAP_W = OUT_W;
  localparam int unsigned LEVEL_W = OUT_W;
  localparam int unsigned GAP_SUM_W = GAP_W + 2;
  localparam int unsigned LEVEL_SUM_W = LEVEL_W + 2;
  localparam int unsigned GAP_DIFF_W = GAP_SUM_W + 1;
  localparam int unsigned ALPHA_DIFF_W = LEVEL_SUM_W + 1;
  localparam int unsigned SKEW_DECISION_W = 20;
  localparam int unsigned SKEW_SUM_W = 28;

  localparam int unsigned WIDE_W = OUT_W + 1;
  localparam int unsigned LANE_LAST = LANES - 1;

  // Skew parts: s_0 and s_3 have an inner part and a boundary part
  localparam int unsigned PART_INNER0 = 0;
  localparam int unsigned PART_EDGE0 = 1;
  localparam int unsigned PART_SUB1 = 2;
  localparam int unsigned PART_SUB2 = 3;
  localparam int unsigned PART_INNER3 = 4;
  localparam int unsigned PART_EDGE3 = 5;
  localparam int unsigned PARTS = 6;

  typedef logic signed [WIDE_W-1:0] wide_t;
  typedef logic signed [1:0] unit_sign_t;
  typedef logic [GAP_W-1:0] gap_t;
  typedef logic [LEVEL_W-1:0] level_t;
  typedef logic [GAP_SUM_W-1:0] gap_sum_t;
  typedef logic [LEVEL_SUM_W-1:0] level_sum_t;
  typedef logic signed [GAP_DIFF_W-1:0] gap_diff_t;
  typedef logic signed [ALPHA_DIFF_W-1:0] alpha_diff_t;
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

  // |y|, exact for -32768
  function automatic level_t level_of(input out_sample_t sample);
    return sample[OUT_W-1] ? level_t'(-sample) : level_t'(sample);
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
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                                           settling_next;
  /* verilator lint_on UNUSEDSIGNAL */
  logic           [          BUILT_TYPES-1:0]                     counted;
  logic           [          BUILT_TYPES-1:0]                     close;
  logic           [          BUILT_TYPES-1:0]                     sum_clear;
  logic           [          BUILT_TYPES-1:0]                     sum_enable;
  logic           [          BUILT_TYPES-1:0][WINDOW_COUNT_W-1:0] window_count_q;

  // Window sums and the skew decisions as they enter, read by the bound checker in GO too
  vote_sum_t      [OFFSET_GAIN_DECISIONS-1:0]                     offset_gain_sum_q;
  /* verilator lint_off UNUSEDSIGNAL */
  skew_decision_t [              SUBADCS-1:0]                     skew_entry;
  skew_sum_t      [              SUBADCS-1:0]                     skew_sum_q;
  logic           [                      1:0]                     skew_edge_keep;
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

  // Skew decisions. Gap i is |y_i - y_(i-1)|, and gap 0 is the boundary gap to lane 15 of the
  // previous beat. Stage 1 holds the gaps and levels, stage 2 the four-term sums of each part,
  // stage 3 the gap difference and the shifted level differences, and stage 4 the part values.
  // The boundary part of s_3 takes gap 0 and level 0 of the next beat from stage 1 on its way
  // into stage 3.
  if (HAS_SKEW) begin : gen_skew
    gap_t           [  LANE_LAST:0]                   gap;
    level_t         [  LANE_LAST:0]                   level;
    out_sample_t                                      last_q;
    gap_t           [  LANE_LAST:0]                   gap_s1;
    level_t         [  LANE_LAST:0]                   level_s1;
    level_t                                           level_before_s1;
    gap_sum_t       [      PARTS-1:0]                 left_sum;
    gap_sum_t       [      PARTS-1:0]                 right_sum;
    level_sum_t     [      PARTS-1:0]                 plus_sum;
    level_sum_t     [      PARTS-1:0]                 minus_sum;
    gap_sum_t       [      PARTS-1:0]                 left_s2;
    gap_sum_t       [      PARTS-1:0]                 right_s2;
    level_sum_t     [      PARTS-1:0]                 plus_s2;
    level_sum_t     [      PARTS-1:0]                 minus_s2;
    gap_sum_t       [      PARTS-1:0]                 right_full;
    level_sum_t     [      PARTS-1:0]                 plus_full;
    gap_diff_t      [      PARTS-1:0]                 gap_diff;
    alpha_diff_t    [      PARTS-1:0][ALPHA_TERMS-1:0] alpha_diff;
    gap_diff_t      [      PARTS-1:0]                 gap_diff_s3;
    alpha_diff_t    [      PARTS-1:0][ALPHA_TERMS-1:0] alpha_diff_s3;
    skew_decision_t [      PARTS-1:0][ALPHA_TERMS-1:0] alpha_term;
    skew_decision_t                                   alpha_carry;
    skew_decision_t [      PARTS-1:0]                 part_value;
    skew_decision_t [      PARTS-1:0]                 part_s4;
    skew_decision_t [            1:0]                 full_value;
    skew_decision_t [            1:0]                 full_s4;
    alpha_cfg_t                                       alpha_s1;
    alpha_cfg_t                                       alpha_s2;
    alpha_cfg_t                                       alpha_s3;
    logic                                             clean_d;
    logic           [            4:1]                 clean_q;
    logic                                             before_clean_d;
    logic                                             before_clean_q;
    logic           [            1:0]                 over_range_s1;
    logic                                             span_blocked;

    // Gaps and levels of the beat at the input
    always_comb begin
      gap[0] = gap_magnitude(corr_lms_beat[0], last_q);
      for (int lane = 1; lane < LANES; lane++) begin
        gap[lane] = gap_magnitude(corr_lms_beat[lane], corr_lms_beat[lane-1]);
      end
      for (int lane = 0; lane < LANES; lane++) begin
        level[lane] = level_of(corr_lms_beat[lane]);
      end
    end

    always_ff @(posedge clk) begin
      last_q          <= corr_lms_beat[LANE_LAST];
      gap_s1          <= gap;
      level_s1        <= level;
      level_before_s1 <= level_s1[LANE_LAST];
    end

    // Four-term sums of each part. For sub-converter k of a group, the left gap is gap 4j+k
    // and the right gap 4j+k+1, the plus level is lane 4j+k+1 and the minus level lane 4j+k-1.
    always_comb begin
      left_sum  = '0;
      right_sum = '0;
      plus_sum  = '0;
      minus_sum = '0;
      for (int group = 0; group < GROUPS; group++) begin
        // sub-converters 1 and 2
        left_sum[PART_SUB1]  = left_sum[PART_SUB1] + gap_sum_t'(gap_s1[group*SUBADCS+1]);
        right_sum[PART_SUB1] = right_sum[PART_SUB1] + gap_sum_t'(gap_s1[group*SUBADCS+2]);
        plus_sum[PART_SUB1]  = plus_sum[PART_SUB1] + level_sum_t'(level_s1[group*SUBADCS+2]);
        minus_sum[PART_SUB1] = minus_sum[PART_SUB1] + level_sum_t'(level_s1[group*SUBADCS]);
        left_sum[PART_SUB2]  = left_sum[PART_SUB2] + gap_sum_t'(gap_s1[group*SUBADCS+2]);
        right_sum[PART_SUB2] = right_sum[PART_SUB2] + gap_sum_t'(gap_s1[group*SUBADCS+3]);
        plus_sum[PART_SUB2]  = plus_sum[PART_SUB2] + level_sum_t'(level_s1[group*SUBADCS+3]);
        minus_sum[PART_SUB2] = minus_sum[PART_SUB2] + level_sum_t'(level_s1[group*SUBADCS+1]);

        // sub-converter 0, groups 1..3
        if (group > 0) begin
          left_sum[PART_INNER0] = left_sum[PART_INNER0] + gap_sum_t'(gap_s1[group*SUBADCS]);
          right_sum[PART_INNER0] = right_sum[PART_INNER0] + gap_sum_t'(gap_s1[group*SUBADCS+1]);
          plus_sum[PART_INNER0] = plus_sum[PART_INNER0] + level_sum_t'(level_s1[group*SUBADCS+1]);
          minus_sum[PART_INNER0] =
              minus_sum[PART_INNER0] + level_sum_t'(level_s1[group*SUBADCS-1]);
        end

        // sub-converter 3, groups 0..2
        if (group < GROUPS - 1) begin
          left_sum[PART_INNER3] = left_sum[PART_INNER3] + gap_sum_t'(gap_s1[group*SUBADCS+3]);
          right_sum[PART_INNER3] = right_sum[PART_INNER3] + gap_sum_t'(gap_s1[group*SUBADCS+4]);
          plus_sum[PART_INNER3] = plus_sum[PART_INNER3] + level_sum_t'(level_s1[group*SUBADCS+4]);
          minus_sum[PART_INNER3] =
              minus_sum[PART_INNER3] + level_sum_t'(level_s1[group*SUBADCS+2]);
        end
      end

      // boundary part of s_0, against lane 15 of the previous beat
      left_sum[PART_EDGE0]  = gap_sum_t'(gap_s1[0]);
      right_sum[PART_EDGE0] = gap_sum_t'(gap_s1[1]);
      plus_sum[PART_EDGE0]  = level_sum_t'(level_s1[1]);
      minus_sum[PART_EDGE0] = level_sum_t'(level_before_s1);

      // boundary part of s_3, whose right gap and plus level come in the next stage
      left_sum[PART_EDGE3]  = gap_sum_t'(gap_s1[LANE_LAST]);
      minus_sum[PART_EDGE3] = level_sum_t'(level_s1[LANE_LAST-1]);
    end

    always_ff @(posedge clk) begin
      left_s2  <= left_sum;
      right_s2 <= right_sum;
      plus_s2  <= plus_sum;
      minus_s2 <= minus_sum;
    end

    // Gap differences and shifted level differences. Stage 1 now holds the next beat.
    always_comb begin
      level_sum_t plus_shifted;
      level_sum_t minus_shifted;
      right_full = right_s2;
      plus_full = plus_s2;
      right_full[PART_EDGE3] = gap_sum_t'(gap_s1[0]);
      plus_full[PART_EDGE3] = level_sum_t'(level_s1[0]);
      for (int part = 0; part < PARTS; part++) begin
        gap_diff[part] = gap_diff_t'(left_s2[part]) - gap_diff_t'(right_full[part]);
        for (int term = 0; term < ALPHA_TERMS; term++) begin
          plus_shifted = plus_full[part] >> alpha_s2[term].shift;
          minus_shifted = minus_s2[part] >> alpha_s2[term].shift;
          alpha_diff[part][term] = alpha_diff_t'({1'b0, plus_shifted})
                                 - alpha_diff_t'({1'b0, minus_shifted});
        end
      end
    end

    always_ff @(posedge clk) begin
      gap_diff_s3   <= gap_diff;
      alpha_diff_s3 <= alpha_diff;
    end

    // Part values, and s_0 and s_3 with their boundary parts (full values 0 and 1). A negative term is added
    // inverted, and its carry-in joins the sum as one more small operand, so each value is a
    // single multi-operand sum.
    always_comb begin
      alpha_carry = '0;
      for (int term = 0; term < ALPHA_TERMS; term++) begin
        alpha_carry = alpha_carry
                    + skew_decision_t'(alpha_s3[term].on && alpha_s3[term].negative);
      end
      for (int part = 0; part < PARTS; part++) begin
        for (int term = 0; term < ALPHA_TERMS; term++) begin
          if (!alpha_s3[term].on) begin
            alpha_term[part][term] = '0;
          end else if (alpha_s3[term].negative) begin
            alpha_term[part][term] = ~skew_decision_t'(alpha_diff_s3[part][term]);
          end else begin
            alpha_term[part][term] = skew_decision_t'(alpha_diff_s3[part][term]);
          end
        end
      end
      for (int part = 0; part < PARTS; part++) begin
        part_value[part] = skew_decision_t'(gap_diff_s3[part]) + alpha_term[part][0]
                         + alpha_term[part][1] + alpha_term[part][2] + alpha_carry;
      end
    end

    assign full_value[0] = skew_decision_t'(gap_diff_s3[PART_INNER0])
                         + skew_decision_t'(gap_diff_s3[PART_EDGE0])
                         + alpha_term[PART_INNER0][0] + alpha_term[PART_INNER0][1]
                         + alpha_term[PART_INNER0][2] + alpha_term[PART_EDGE0][0]
                         + alpha_term[PART_EDGE0][1] + alpha_term[PART_EDGE0][2]
                         + (alpha_carry <<< 1);
    assign full_value[1] = skew_decision_t'(gap_diff_s3[PART_INNER3])
                         + skew_decision_t'(gap_diff_s3[PART_EDGE3])
                         + alpha_term[PART_INNER3][0] + alpha_term[PART_INNER3][1]
                         + alpha_term[PART_INNER3][2] + alpha_term[PART_EDGE3][0]
                         + alpha_term[PART_EDGE3][1] + alpha_term[PART_EDGE3][2]
                         + (alpha_carry <<< 1);

    always_ff @(posedge clk) begin
      part_s4 <= part_value;
      full_s4 <= full_value;
    end

    // ALPHA_CFG travels with its beat
    elb_tmr_reg #(
        .WIDTH      ($bits(alpha_cfg_t)),
        .RESET_VALUE('0)
    ) u_alpha_s1_reg (
        .clk   (clk),
        .rst_n (rst_n),
        .enable(1'b1),
        .d     (cfg_alpha),
        .q     (alpha_s1)
    );

    elb_tmr_reg #(
        .WIDTH      ($bits(alpha_cfg_t)),
        .RESET_VALUE('0)
    ) u_alpha_s2_reg (
        .clk   (clk),
        .rst_n (rst_n),
        .enable(1'b1),
        .d     (alpha_s1),
        .q     (alpha_s2)
    );

    elb_tmr_reg #(
        .WIDTH      ($bits(alpha_cfg_t)),
        .RESET_VALUE('0)
    ) u_alpha_s3_reg (
        .clk   (clk),
        .rst_n (rst_n),
        .enable(1'b1),
        .d     (alpha_s2),
        .q     (alpha_s3)
    );

    // A clean beat is enabled, not held, not gated and, at its entry, not settling. The beat
    // behind the entry stage learns at the next edge whether it settles, so the entry of the
    // stage 4 beat looks one edge ahead for it.
    assign clean_d = cfg_enable[LOOP_SKEW] && !cfg_hold[LOOP_SKEW] && !beat_gated;

    elb_tmr_reg #(
        .WIDTH      (4),
        .RESET_VALUE('0)
    ) u_clean_reg (
        .clk   (clk),
        .rst_n (rst_n),
        .enable(1'b1),
        .d     ({clean_q[3:1], clean_d}),
        .q     (clean_q)
    );

    assign before_clean_d = clean_q[4] && !settling;

    elb_tmr_reg #(
        .WIDTH      (1),
        .RESET_VALUE(1'b0)
    ) u_before_clean_reg (
        .clk   (clk),
        .rst_n (rst_n),
        .enable(1'b1),
        .d     (before_clean_d),
        .q     (before_clean_q)
    );

    assign skew_edge_keep[0] = before_clean_q;
    assign skew_edge_keep[1] = clean_q[3] && !settling_next;

    assign skew_entry[0] = skew_edge_keep[0] ? full_s4[0] : part_s4[PART_INNER0];
    assign skew_entry[1] = part_s4[PART_SUB1];
    assign skew_entry[2] = part_s4[PART_SUB2];
    assign skew_entry[3] = skew_edge_keep[1] ? full_s4[1] : part_s4[PART_INNER3];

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
    for (genvar sub = 0; sub < SUBADCS; sub++) begin : gen_skew_sum
      skew_sum_t                         sum_next;
      skew_sum_t                         sum_d;
      logic      [$bits(sum_sign_e)-1:0] sign_q;

      assign sum_next = skew_sum_q[sub] + skew_sum_t'(skew_entry[sub]);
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

      assign vote_step_sign[DECISION_SKEW0+sub] = sum_sign_e'(sign_q);
    end
  end else begin : gen_no_skew
    // GO has no skew loop to hold or weight
    logic       unused_skew_hold;
    alpha_cfg_t unused_alpha;
    assign unused_skew_hold = cfg_hold[LOOP_SKEW];
    assign unused_alpha = cfg_alpha;

    assign gate_span = gate_s1;
    assign skew_entry = '0;
    assign skew_sum_q = '0;
    assign skew_edge_keep = '0;

    for (genvar sub = 0; sub < SUBADCS; sub++) begin : gen_skew_sign
      assign vote_step_sign[DECISION_SKEW0+sub] = SUM_ZERO;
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

  // Entry classification. The beat behind the entry stage settles when a window closes now, a
  // sequence runs, or more than one settling entry is left.
  assign settling = sequence_q || (settle_q != '0);
  assign settling_next = (|close) || sequence_q || (settle_q > SETTLE_W'(1));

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
