// Skew correction with an antisymmetric differentiator across beat boundaries
//
// Every sample j gets y = v + s_k d, where d is the derivative from the constant
// three-digit table in elb_diff_pkg. The lanes at either end of a beat need samples of
// the previous and the next beat, so we hold one beat back and read the window from the
// incoming beat, the held beat and the one before it. The pair differences fill stage 6,
// the carry-save tree stage 7 and its carry-propagate add stage 8. The skew product
// takes stage 9, and stage 10 adds the product, its rounding constant and the sample in
// one sum before saturating, which is exact because v sits above the dropped bits.
module elb_skew_corr
  import elb_pkg::*;
  import elb_diff_pkg::*;
(
    input  logic                    clk,
    input  v_sample_t   [LANES-1:0] og_skew_beat_s4,
    input  beat_flags_t             og_skew_flags_s4,
    input  coef_set_t               og_skew_coef_s4,
    output out_beat_t               skew_fifo_beat_s10,
    output beat_flags_t             skew_fifo_flags_s10,
    output coef_set_t               skew_fifo_coef_s10
);

  localparam int unsigned TAPS = DIFF_TAPS_HALF;
  localparam int unsigned WINDOW = LANES + 2 * TAPS;

  // Skew product in two halves of the derivative
  localparam int unsigned DERIV_LO_W = DIFF_OUT_W / 2;
  localparam int unsigned DERIV_HI_W = DIFF_OUT_W - DERIV_LO_W;
  localparam int unsigned PART_LO_W = SKEW_DP_W + DERIV_LO_W + 1;
  localparam int unsigned PART_HI_W = SKEW_DP_W + DERIV_HI_W;
  localparam int unsigned CORR_SHIFT = SKEW_DP_FRAC;
  localparam int unsigned Y_FULL_W = SKEW_SUM_W + CORR_SHIFT;

  typedef logic signed [DIFF_PAIR_W-1:0] pair_t;
  typedef logic signed [DIFF_SUM_W-1:0] deriv_sum_t;
  typedef logic signed [DIFF_OUT_W-1:0] deriv_t;
  typedef logic signed [PART_LO_W-1:0] part_lo_t;
  typedef logic signed [PART_HI_W-1:0] part_hi_t;
  typedef logic signed [SKEW_SUM_W-1:0] y_sum_t;
  typedef logic signed [Y_FULL_W-1:0] y_full_t;

  localparam y_full_t CORR_ROUND = y_full_t'(1) <<< (CORR_SHIFT - 1);

  // Nonzero digits of the table
  function automatic int unsigned count_digits();
    int unsigned count = 0;
    for (int tap = 0; tap < TAPS; tap++) begin
      for (int digit = 0; digit < DIFF_DIGITS; digit++) begin
        if (DIFF_DIGIT_SIGN[tap][digit] != 0) begin
          count++;
        end
      end
    end
    return count;
  endfunction

  // Tap and digit of the n-th nonzero digit
  function automatic int unsigned term_position(input int unsigned term, input bit want_digit);
    int unsigned seen = 0;
    int unsigned position = 0;
    for (int tap = 0; tap < TAPS; tap++) begin
      for (int digit = 0; digit < DIFF_DIGITS; digit++) begin
        if (DIFF_DIGIT_SIGN[tap][digit] != 0) begin
          if (seen == term) begin
            position = want_digit ? digit : tap;
          end
          seen++;
        end
      end
    end
    return position;
  endfunction

  // Table entries, read through functions so generate can use them
  function automatic int digit_sign(input int unsigned tap, input int unsigned digit);
    int sign = 0;
    for (int unsigned row = 0; row < TAPS; row++) begin
      for (int unsigned column = 0; column < DIFF_DIGITS; column++) begin
        if (row == tap && column == digit) begin
          sign = DIFF_DIGIT_SIGN[row][column];
        end
      end
    end
    return sign;
  endfunction

  function automatic int unsigned digit_shift(input int unsigned tap, input int unsigned digit);
    int unsigned shift = 0;
    for (int unsigned row = 0; row < TAPS; row++) begin
      for (int unsigned column = 0; column < DIFF_DIGITS; column++) begin
        if (row == tap && column == digit) begin
          shift = DIFF_DIGIT_SHIFT[row][column];
        end
      end
    end
    return shift;
  endfunction

  // A negative digit adds (~pair << shift) + (1 << shift), and every such constant
  // joins the rounding constant in one tree term.
  function automatic deriv_sum_t tree_constant();
    deriv_sum_t constant = deriv_sum_t'(1) <<< (DIFF_FRAC - 1);
    for (int tap = 0; tap < TAPS; tap++) begin
      for (int digit = 0; digit < DIFF_DIGITS; digit++) begin
        if (DIFF_DIGIT_SIGN[tap][digit] < 0) begin
          constant += deriv_sum_t'(1) <<< DIFF_DIGIT_SHIFT[tap][digit];
        end
      end
    end
    return constant;
  endfunction

  localparam int unsigned DIGITS = count_digits();
  localparam int unsigned TERMS = DIGITS + 1;
  localparam deriv_sum_t TREE_CONSTANT = tree_constant();

  // Carry-save levels, three terms in and two out per compressor
  function automatic int unsigned level_terms(input int unsigned level);
    int unsigned count = TERMS;
    for (int unsigned step = 0; step < level; step++) begin
      count = 2 * (count / 3) + count % 3;
    end
    return count;
  endfunction

  function automatic int unsigned level_base(input int unsigned level);
    int unsigned base = 0;
    for (int unsigned step = 0; step < level; step++) begin
      base += level_terms(step);
    end
    return base;
  endfunction

  function automatic int unsigned tree_levels();
    int unsigned level = 0;
    int unsigned count = TERMS;
    while (count > 2) begin
      count = 2 * (count / 3) + count % 3;
      level++;
    end
    return level;
  endfunction

  localparam int unsigned LEVELS = tree_levels();
  localparam int unsigned NODES = level_base(LEVELS) + 2;

  v_sample_t   [LANES-1:0] v_s5;
  v_sample_t   [LANES-1:0] v_s6;
  v_sample_t   [LANES-1:0] v_s7;
  v_sample_t   [LANES-1:0] v_s8;
  v_sample_t   [LANES-1:0] v_s9;
  beat_flags_t             flags_s5;
  beat_flags_t             flags_s6;
  beat_flags_t             flags_s7;
  beat_flags_t             flags_s8;
  beat_flags_t             flags_s9;
  beat_flags_t             flags_s10;
  coef_set_t               coef_s5;
  coef_set_t               coef_s6;
  coef_set_t               coef_s7;
  coef_set_t               coef_s8;
  coef_set_t               coef_s9;
  coef_set_t               coef_s10;
  v_sample_t               window    [WINDOW];
  pair_t                   pair_d    [ LANES] [TAPS];
  pair_t                   pair_s6   [ LANES] [TAPS];
  deriv_sum_t              tree_d    [ LANES] [   2];
  deriv_sum_t              tree_s7   [ LANES] [   2];
  deriv_t                  deriv_d   [ LANES];
  deriv_t                  deriv_s8  [ LANES];
  part_lo_t                part_lo_s9[ LANES];
  part_hi_t                part_hi_s9[ LANES];
  out_beat_t               y_s10;

  // Beat, flags and coefficients down the pipeline, v_s5 and v_s6 hold the window
  always_ff @(posedge clk) begin
    v_s5      <= og_skew_beat_s4;
    v_s6      <= v_s5;
    v_s7      <= v_s6;
    v_s8      <= v_s7;
    v_s9      <= v_s8;
    flags_s5  <= og_skew_flags_s4;
    flags_s6  <= flags_s5;
    flags_s7  <= flags_s6;
    flags_s8  <= flags_s7;
    flags_s9  <= flags_s8;
    flags_s10 <= flags_s9;
    coef_s5   <= og_skew_coef_s4;
    coef_s6   <= coef_s5;
    coef_s7   <= coef_s6;
    coef_s8   <= coef_s7;
    coef_s9   <= coef_s8;
    coef_s10  <= coef_s9;
  end

  // Sample window, sample j of the held beat at index j + TAPS
  always_comb begin
    for (int index = 0; index < TAPS; index++) begin
      window[index] = v_s6[LANES-TAPS+index];
    end
    for (int lane = 0; lane < LANES; lane++) begin
      window[TAPS+lane] = v_s5[lane];
    end
    for (int index = 0; index < TAPS; index++) begin
      window[TAPS+LANES+index] = og_skew_beat_s4[index];
    end
  end

  // Pair differences
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int tap = 0; tap < TAPS; tap++) begin
        pair_d[lane][tap] = pair_t'(window[TAPS+lane+tap+1]) - pair_t'(window[TAPS+lane-tap-1]);
      end
    end
  end

  always_ff @(posedge clk) begin
    pair_s6 <= pair_d;
  end

  // Carry-save tree per lane
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    // Split for Verilator, which otherwise sees one array feeding itself
    deriv_sum_t node[NODES]  /* verilator split_var */;

    for (genvar term = 0; term < DIGITS; term++) begin : g_term
      localparam int unsigned TAP = term_position(term, 1'b0);
      localparam int unsigned DIGIT = term_position(term, 1'b1);
      localparam int unsigned SHIFT = digit_shift(TAP, DIGIT);

      if (digit_sign(TAP, DIGIT) > 0) begin : g_plus
        assign node[term] = deriv_sum_t'(pair_s6[lane][TAP]) <<< SHIFT;
      end else begin : g_minus
        assign node[term] = (~deriv_sum_t'(pair_s6[lane][TAP])) <<< SHIFT;
      end
    end
    assign node[DIGITS] = TREE_CONSTANT;

    for (genvar level = 0; level < LEVELS; level++) begin : g_level
      localparam int unsigned IN_BASE = level_base(level);
      localparam int unsigned OUT_BASE = level_base(level + 1);
      localparam int unsigned OUT_TERMS = level_terms(level + 1);
      localparam int unsigned CSA_GROUPS = level_terms(level) / 3;
      localparam int unsigned REST = level_terms(level) % 3;

      deriv_sum_t result[OUT_TERMS];

      for (genvar group = 0; group < CSA_GROUPS; group++) begin : g_csa
        deriv_sum_t in_a;
        deriv_sum_t in_b;
        deriv_sum_t in_c;
        assign in_a = node[IN_BASE+3*group];
        assign in_b = node[IN_BASE+3*group+1];
        assign in_c = node[IN_BASE+3*group+2];
        assign result[2*group] = in_a ^ in_b ^ in_c;
        assign result[2*group+1] = ((in_a & in_b) | (in_a & in_c) | (in_b & in_c)) <<< 1;
      end

      for (genvar rest = 0; rest < REST; rest++) begin : g_pass
        assign result[2*CSA_GROUPS+rest] = node[IN_BASE+3*CSA_GROUPS+rest];
      end

      // Outputs of the last level go to the stage-7 register
      for (genvar index = 0; index < OUT_TERMS; index++) begin : g_out
        if (level + 1 == LEVELS) begin : g_last
          assign tree_d[lane][index] = result[index];
        end else begin : g_next
          assign node[OUT_BASE+index] = result[index];
        end
      end
    end

    for (genvar index = 0; index < 2; index++) begin : g_tree_read
      assign node[NODES-2+index] = tree_s7[lane][index];
    end

    assign deriv_d[lane] = deriv_t'((node[NODES-2] + node[NODES-1]) >>> DIFF_FRAC);
  end

  // Carry-save pair of the derivative
  always_ff @(posedge clk) begin
    tree_s7 <= tree_d;
  end

  // Carry-propagate add and rounding
  always_ff @(posedge clk) begin
    deriv_s8 <= deriv_d;
  end

  // Skew product halves
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      part_lo_s9[lane] <= coef_s8.skew[lane%SUBADCS] * $signed(
          {1'b0, deriv_s8[lane][DERIV_LO_W-1:0]}
      );
      part_hi_s9[lane] <= coef_s8.skew[lane%SUBADCS] * $signed(
          deriv_s8[lane][DIFF_OUT_W-1:DERIV_LO_W]
      );
    end
  end

  // Product, rounding and sample in one sum, then saturate
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      y_sum_t y_sum;
      y_sum = y_sum_t'(((y_full_t'(part_hi_s9[lane]) <<< DERIV_LO_W)
                        + y_full_t'(part_lo_s9[lane])
                        + (y_full_t'(v_s9[lane]) <<< CORR_SHIFT)
                        + CORR_ROUND) >>> CORR_SHIFT);
      if (y_sum[SKEW_SUM_W-1:OUT_W-1] == '0 || y_sum[SKEW_SUM_W-1:OUT_W-1] == '1) begin
        y_s10[lane] <= y_sum[OUT_W-1:0];
      end else begin
        y_s10[lane] <= {y_sum[SKEW_SUM_W-1], {(OUT_W - 1) {~y_sum[SKEW_SUM_W-1]}}};
      end
    end
  end

  assign skew_fifo_beat_s10  = y_s10;
  assign skew_fifo_flags_s10 = flags_s10;
  assign skew_fifo_coef_s10  = coef_s10;

endmodule
