// Common centring direction and step of the gain and skew sets
//
// At a close we compare the summed deviation of each set with its dead band, note the largest
// and smallest coefficient of the set, and take the coarsest exponent in use among the type's
// decision-driven coefficients (gains 1..3, skews 0..3) as the common step. All of it is registered with the close. One
// edge later we check whether the common step would take the largest or smallest coefficient
// to a bound and register the direction. The whole chain does not fit one cycle, and the
// direction is in place long before the first centring slot, which follows at least three
// decision slots.
module elb_lms_centre
  import elb_pkg::*;
#(
    parameter variant_e    VARIANT = VARIANT_GOS,
    parameter int unsigned SHIFT_W = 4
) (
    input  logic                                          clk,
    input  logic      [              2:0]                 rst_n,
    input  logic                                          vote_centre_close,
    input  gain_t     [      SUBADCS-1:0]                 store_centre_gain,
    input  skew_t     [      SUBADCS-1:0]                 store_centre_skew,
    input  logic      [CENTRE_BAND_W-1:0]                 cfg_gain_band,
    input  logic      [CENTRE_BAND_W-1:0]                 cfg_skew_band,
    input  logic      [      SUBADCS-1:1][EXPONENT_W-1:0] coef_centre_gain_exponent,
    input  logic      [      SUBADCS-1:0][EXPONENT_W-1:0] coef_centre_skew_exponent,
    output sum_sign_e                                     centre_step_gain_dir,
    output sum_sign_e                                     centre_step_skew_dir,
    output logic      [      SHIFT_W-1:0]                 centre_step_gain_shift,
    output logic      [      SHIFT_W-1:0]                 centre_step_skew_shift
);

  localparam int unsigned SUB_W = $clog2(SUBADCS);
  localparam int unsigned VALUE_W = GAIN_W + 2;
  localparam int unsigned DEVIATION_W = VALUE_W + SUB_W;
  localparam int unsigned SHIFTS = 1 << SHIFT_W;
  localparam logic [SHIFT_W-1:0] GAIN_SHIFT_RESET =
      SHIFT_W'(STEP_UNIT_SHIFT - LOOP_ACQ_RESET[LOOP_GAIN*LOOP_EXP_FIELD_W+:EXPONENT_W]);
  localparam logic [SHIFT_W-1:0] SKEW_SHIFT_RESET =
      SHIFT_W'(STEP_UNIT_SHIFT - LOOP_ACQ_RESET[LOOP_SKEW*LOOP_EXP_FIELD_W+:EXPONENT_W]);

  typedef logic signed [VALUE_W-1:0] value_t;
  typedef logic signed [DEVIATION_W-1:0] deviation_t;
  typedef value_t [SUBADCS-1:0] set_t;
  typedef value_t [SHIFTS-1:0] bound_table_t;

  // What a close sees of one set
  typedef struct packed {
    logic               above;
    logic               below;
    value_t             largest;
    value_t             smallest;
    logic [SHIFT_W-1:0] shift;
  } set_view_t;

  typedef struct packed {
    set_view_t gain;
    set_view_t skew;
  } close_view_t;

  localparam set_view_t GAIN_VIEW_RESET = '{
      above: 1'b0,
      below: 1'b0,
      largest: VALUE_W'(GAIN_ONE),
      smallest: VALUE_W'(GAIN_ONE),
      shift: GAIN_SHIFT_RESET
  };

  localparam set_view_t SKEW_VIEW_RESET = '{
      above: 1'b0,
      below: 1'b0,
      largest: '0,
      smallest: '0,
      shift: SKEW_SHIFT_RESET
  };

  localparam close_view_t VIEW_RESET = '{gain: GAIN_VIEW_RESET, skew: SKEW_VIEW_RESET};

  typedef struct packed {
    sum_sign_e gain;
    sum_sign_e skew;
  } centre_dir_t;

  localparam centre_dir_t DIR_RESET = '{gain: SUM_ZERO, skew: SUM_ZERO};

  // A bound moved back by every possible step
  function automatic bound_table_t bound_table(input value_t bound, input logic high);
    bound_table_t table_value;
    for (int unsigned shift = 0; shift < SHIFTS; shift++) begin
      table_value[shift] = high ? bound - (value_t'(1) <<< shift) : bound + (value_t'(1) <<< shift);
    end
    return table_value;
  endfunction

  localparam bound_table_t GAIN_HIGH_BOUND = bound_table(VALUE_W'(GAIN_MAX), 1'b1);
  localparam bound_table_t GAIN_LOW_BOUND = bound_table(VALUE_W'(GAIN_MIN), 1'b0);
  localparam bound_table_t SKEW_HIGH_BOUND = bound_table(VALUE_W'(SKEW_MAX), 1'b1);
  localparam bound_table_t SKEW_LOW_BOUND = bound_table(VALUE_W'(SKEW_MIN), 1'b0);

  function automatic value_t larger(input value_t a, input value_t b);
    return at_least(TREE_COMPARE_W'(a), TREE_COMPARE_W'(b)) ? a : b;
  endfunction

  function automatic value_t smaller(input value_t a, input value_t b);
    return at_least(TREE_COMPARE_W'(a), TREE_COMPARE_W'(b)) ? b : a;
  endfunction

  // Coarsest step of the decision-driven coefficients, the smallest exponent. Gains start at
  // sub-converter 1 and skews at 0.
  function automatic logic [SHIFT_W-1:0] coarsest(
      input logic [SUBADCS-1:0][EXPONENT_W-1:0] exponents, input int unsigned first);
    logic [EXPONENT_W-1:0] lowest;
    lowest = exponents[SUBADCS-1];
    for (int unsigned sub = first; sub < SUBADCS - 1; sub++) begin
      if (exponents[sub] < lowest) lowest = exponents[sub];
    end
    return SHIFT_W'(EXPONENT_W'(STEP_UNIT_SHIFT) - lowest);
  endfunction

  // Sign of x + y modulo 2^DEVIATION_W, with the carry into the top bit from a log-depth
  // generate and propagate tree
  localparam int unsigned CARRY_LEVELS = $clog2(DEVIATION_W - 1);
  localparam int unsigned CARRY_W = 1 << CARRY_LEVELS;

  function automatic logic sum_negative(input deviation_t x, input deviation_t y);
    logic [CARRY_W-1:0] generate_bits;
    logic [CARRY_W-1:0] propagate_bits;
    generate_bits                   = '0;
    propagate_bits                  = '1;
    generate_bits[DEVIATION_W-2:0]  = x[DEVIATION_W-2:0] & y[DEVIATION_W-2:0];
    propagate_bits[DEVIATION_W-2:0] = x[DEVIATION_W-2:0] ^ y[DEVIATION_W-2:0];
    for (int unsigned level = 0; level < CARRY_LEVELS; level++) begin
      for (int unsigned pair = 0; pair < (CARRY_W >> (level + 1)); pair++) begin
        generate_bits[pair] = generate_bits[2*pair+1]
                           || (propagate_bits[2*pair+1] && generate_bits[2*pair]);
        propagate_bits[pair] = propagate_bits[2*pair+1] && propagate_bits[2*pair];
      end
    end
    return x[DEVIATION_W-1] ^ y[DEVIATION_W-1] ^ generate_bits[0];
  endfunction

  // One carry-save stage: three terms to a sum and a carry word
  function automatic deviation_t [1:0] compress(input deviation_t a, input deviation_t b,
                                                input deviation_t c);
    deviation_t [1:0] result;
    result[0] = a ^ b ^ c;
    result[1] = ((a & b) | (a & c) | (b & c)) << 1;
    return result;
  endfunction

  // Sign of the sum of the set and one more term, in carry-save form. A chain of ripple adders
  // in front of the band compare does not fit the cycle.
  function automatic logic set_sum_negative(input set_t values, input deviation_t extra);
    deviation_t [1:0] first;
    deviation_t [1:0] second;
    deviation_t [1:0] third;
    first  = compress(deviation_t'(values[0]), deviation_t'(values[1]), deviation_t'(values[2]));
    second = compress(first[0], first[1], deviation_t'(values[3]));
    third  = compress(second[0], second[1], extra);
    return sum_negative(third[0], third[1]);
  endfunction

  // The deviation lies above the band when sum - 4 centre - band - 1 >= 0, and below minus the
  // band when sum - 4 centre + band < 0
  function automatic set_view_t set_view(input set_t values, input value_t centre,
                                         input logic [CENTRE_BAND_W-1:0] band,
                                         input logic [SHIFT_W-1:0] shift);
    set_view_t  view;
    deviation_t set_centre;
    set_centre    = deviation_t'(centre) <<< SUB_W;
    view.above    = !set_sum_negative(values, ~deviation_t'(band) - set_centre);
    view.below    = set_sum_negative(values, deviation_t'(band) - set_centre);
    view.largest  = larger(larger(values[0], values[1]), larger(values[2], values[3]));
    view.smallest = smaller(smaller(values[0], values[1]), smaller(values[2], values[3]));
    view.shift    = shift;
    return view;
  endfunction

  // Above the band steps down and below minus the band steps up, unless the step takes the
  // smallest or largest coefficient to or beyond its bound
  function automatic sum_sign_e set_dir(input set_view_t view, input bound_table_t high_bound,
                                        input bound_table_t low_bound);
    logic reach_high;
    logic reach_low;
    reach_high = at_least(TREE_COMPARE_W'(view.largest), TREE_COMPARE_W'(high_bound[view.shift]));
    reach_low  = at_least(TREE_COMPARE_W'(low_bound[view.shift]), TREE_COMPARE_W'(view.smallest));
    if (view.above) return reach_low ? SUM_ZERO : SUM_NEGATIVE;
    else if (view.below) return reach_high ? SUM_ZERO : SUM_POSITIVE;
    return SUM_ZERO;
  endfunction

  close_view_t view_d;
  close_view_t view_q;
  logic        view_fresh_q;
  centre_dir_t dir_d;
  centre_dir_t dir_q;
  set_t        gain_set;
  set_t        skew_set;

  for (genvar sub = 0; sub < SUBADCS; sub++) begin : gen_set
    assign gain_set[sub] = VALUE_W'(store_centre_gain[sub]);
    assign skew_set[sub] = VALUE_W'(store_centre_skew[sub]);
  end

  // The sets, the bands and the exponents as they stand at the close
  always_comb begin
    view_d = VIEW_RESET;
    view_d.gain = set_view(gain_set, VALUE_W'(GAIN_ONE), cfg_gain_band,
                           coarsest({coef_centre_gain_exponent, EXPONENT_W'(0)}, 1));
    if (VARIANT == VARIANT_GOS) begin
      view_d.skew = set_view(skew_set, '0, cfg_skew_band, coarsest(coef_centre_skew_exponent, 0));
    end
  end

  elb_tmr_reg #(
      .WIDTH      ($bits(close_view_t)),
      .RESET_VALUE(VIEW_RESET)
  ) u_view_reg (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(vote_centre_close),
      .d     (view_d),
      .q     (view_q)
  );

  elb_tmr_reg #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_fresh_reg (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(1'b1),
      .d     (vote_centre_close),
      .q     (view_fresh_q)
  );

  // Directions, one edge after the view
  assign dir_d.gain = set_dir(view_q.gain, GAIN_HIGH_BOUND, GAIN_LOW_BOUND);
  assign dir_d.skew = set_dir(view_q.skew, SKEW_HIGH_BOUND, SKEW_LOW_BOUND);

  elb_tmr_reg #(
      .WIDTH      ($bits(centre_dir_t)),
      .RESET_VALUE(DIR_RESET)
  ) u_dir_reg (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(view_fresh_q),
      .d     (dir_d),
      .q     (dir_q)
  );

  assign centre_step_gain_dir   = dir_q.gain;
  assign centre_step_skew_dir   = dir_q.skew;
  assign centre_step_gain_shift = view_q.gain.shift;
  assign centre_step_skew_shift = view_q.skew.shift;

endmodule
