// Common centring direction and step of the gain and skew sets, registered with the close
//
// At a close we sum the deviation of each set from its centre, compare it with the dead band,
// and take the coarsest exponent in use among the type's decision-driven coefficients as the
// common step. A set in which any coefficient would end at or beyond a bound after the common
// step gets no centring in this window. All of it is registered on the close and held for the
// whole sequence, so every centring slot sees the set as it was before the first slot.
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
    input  logic      [      SUBADCS-1:1][EXPONENT_W-1:0] coef_centre_skew_exponent,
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

  typedef struct packed {
    sum_sign_e          gain_dir;
    sum_sign_e          skew_dir;
    logic [SHIFT_W-1:0] gain_shift;
    logic [SHIFT_W-1:0] skew_shift;
  } centre_t;

  localparam centre_t CENTRE_RESET = '{
      gain_dir: SUM_ZERO,
      skew_dir: SUM_ZERO,
      gain_shift: GAIN_SHIFT_RESET,
      skew_shift: SKEW_SHIFT_RESET
  };

  // A bound moved back by every possible step, so the check is one compare per coefficient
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

  // Coarsest step of three, the smallest exponent
  function automatic logic [SHIFT_W-1:0] coarsest(
      input logic [SUBADCS-1:1][EXPONENT_W-1:0] exponents);
    logic [EXPONENT_W-1:0] smallest;
    smallest = exponents[1];
    for (int unsigned sub = 2; sub < SUBADCS; sub++) begin
      if (exponents[sub] < smallest) smallest = exponents[sub];
    end
    return SHIFT_W'(EXPONENT_W'(STEP_UNIT_SHIFT) - smallest);
  endfunction

  // Direction from the band, withdrawn when a step that way would reach a bound
  function automatic sum_sign_e set_dir(input set_t values, input value_t centre,
                                        input logic [CENTRE_BAND_W-1:0] band,
                                        input value_t high_bound, input value_t low_bound);
    deviation_t deviation;
    deviation_t limit;
    logic       reach_high;
    logic       reach_low;
    deviation  = -(deviation_t'(centre) <<< SUB_W);
    reach_high = 1'b0;
    reach_low  = 1'b0;
    for (int unsigned sub = 0; sub < SUBADCS; sub++) begin
      deviation += deviation_t'(values[sub]);
      reach_high |= values[sub] >= high_bound;
      reach_low |= values[sub] <= low_bound;
    end
    limit = deviation_t'(band);
    if (deviation > limit) return reach_low ? SUM_ZERO : SUM_NEGATIVE;
    else if (deviation < -limit) return reach_high ? SUM_ZERO : SUM_POSITIVE;
    return SUM_ZERO;
  endfunction

  centre_t               centre_d;
  centre_t               centre_q;
  set_t                  gain_set;
  set_t                  skew_set;
  logic    [SHIFT_W-1:0] gain_shift;
  logic    [SHIFT_W-1:0] skew_shift;

  for (genvar sub = 0; sub < SUBADCS; sub++) begin : gen_set
    assign gain_set[sub] = VALUE_W'(store_centre_gain[sub]);
    assign skew_set[sub] = VALUE_W'(store_centre_skew[sub]);
  end

  assign gain_shift = coarsest(coef_centre_gain_exponent);
  assign skew_shift = coarsest(coef_centre_skew_exponent);

  always_comb begin
    centre_d = CENTRE_RESET;
    centre_d.gain_dir = set_dir(
      gain_set,
      VALUE_W'(GAIN_ONE),
      cfg_gain_band,
      GAIN_HIGH_BOUND[gain_shift],
      GAIN_LOW_BOUND[gain_shift]
    );
    centre_d.gain_shift = gain_shift;
    if (VARIANT == VARIANT_GOS) begin
      centre_d.skew_dir = set_dir(skew_set, '0, cfg_skew_band, SKEW_HIGH_BOUND[skew_shift],
                                  SKEW_LOW_BOUND[skew_shift]);
      centre_d.skew_shift = skew_shift;
    end
  end

  elb_tmr_reg #(
      .WIDTH      ($bits(centre_t)),
      .RESET_VALUE(CENTRE_RESET)
  ) u_centre_reg (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(vote_centre_close),
      .d     (centre_d),
      .q     (centre_q)
  );

  assign centre_step_gain_dir   = centre_q.gain_dir;
  assign centre_step_skew_dir   = centre_q.skew_dir;
  assign centre_step_gain_shift = centre_q.gain_shift;
  assign centre_step_skew_shift = centre_q.skew_shift;

endmodule
