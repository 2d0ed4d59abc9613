// Common centring direction and step of the gain and skew sets, registered with the close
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
  localparam int unsigned GAIN_DEV_W = GAIN_W + SUB_W + 1;
  localparam int unsigned SKEW_DEV_W = SKEW_W + SUB_W;
  localparam logic signed [GAIN_DEV_W-1:0] GAIN_SET_CENTRE = GAIN_DEV_W'(GAIN_ONE) <<< SUB_W;
  localparam logic [SHIFT_W-1:0] GAIN_SHIFT_RESET =
      SHIFT_W'(STEP_UNIT_SHIFT - LOOP_ACQ_RESET[LOOP_GAIN*LOOP_EXP_FIELD_W+:EXPONENT_W]);
  localparam logic [SHIFT_W-1:0] SKEW_SHIFT_RESET =
      SHIFT_W'(STEP_UNIT_SHIFT - LOOP_ACQ_RESET[LOOP_SKEW*LOOP_EXP_FIELD_W+:EXPONENT_W]);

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

  centre_t                      centre_d;
  centre_t                      centre_q;
  logic signed [GAIN_DEV_W-1:0] gain_deviation;
  logic signed [SKEW_DEV_W-1:0] skew_deviation;

  // Above the band steps down, below minus the band steps up
  function automatic sum_sign_e band_dir(input logic signed [GAIN_DEV_W-1:0] deviation,
                                         input logic [CENTRE_BAND_W-1:0] band);
    logic signed [GAIN_DEV_W-1:0] limit;
    limit = GAIN_DEV_W'(band);
    if (deviation > limit) return SUM_NEGATIVE;
    else if (deviation < -limit) return SUM_POSITIVE;
    return SUM_ZERO;
  endfunction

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

  // Summed deviations
  always_comb begin
    gain_deviation = -GAIN_SET_CENTRE;
    for (int unsigned sub = 0; sub < SUBADCS; sub++) begin
      gain_deviation += GAIN_DEV_W'(store_centre_gain[sub]);
    end
  end

  always_comb begin
    skew_deviation = '0;
    for (int unsigned sub = 0; sub < SUBADCS; sub++) begin
      skew_deviation += SKEW_DEV_W'(store_centre_skew[sub]);
    end
  end

  always_comb begin
    centre_d            = CENTRE_RESET;
    centre_d.gain_dir   = band_dir(gain_deviation, cfg_gain_band);
    centre_d.gain_shift = coarsest(coef_centre_gain_exponent);
    if (VARIANT == VARIANT_GOS) begin
      centre_d.skew_dir   = band_dir(GAIN_DEV_W'(skew_deviation), cfg_skew_band);
      centre_d.skew_shift = coarsest(coef_centre_skew_exponent);
    end
  end

  // Held for the whole sequence, so every centring slot sees the set as it was before it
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
