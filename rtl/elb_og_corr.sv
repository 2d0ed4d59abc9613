// Gain and offset correction of one beat per converter clock
//
// The coefficient set of a beat is registered from the voted store words at the same
// edge that registers the beat at the port, so a store write never lands inside a beat,
// and the set then travels down the pipeline with its beat. Each lane multiplies by the
// rounded gain in two halves, adds the halves, then subtracts the offset and rounds to
// 4 fraction bits. The unsaturated value goes to the skew stage in GOS and to the output
// saturation in GO.
module elb_og_corr
  import elb_pkg::*;
(
    input  logic                      clk,
    input  raw_beat_t                 ingress_og_beat_s1,
    input  beat_flags_t               ingress_og_flags_s1,
    input  gain_t       [SUBADCS-1:0] store_og_gain,
    input  offset_t     [SUBADCS-1:0] store_og_offset,
    input  skew_t       [SUBADCS-1:0] store_og_skew,
    output v_sample_t   [  LANES-1:0] og_skew_beat_s4,
    output beat_flags_t               og_skew_flags_s4,
    output coef_set_t                 og_skew_coef_s4
);

  // Coefficient rounding
  localparam int unsigned GAIN_SHIFT = GAIN_FRAC - GAIN_DP_FRAC;
  localparam int unsigned SKEW_SHIFT = SKEW_FRAC - SKEW_DP_FRAC;

  // Gain product in two halves of the gain
  localparam int unsigned GAIN_LO_W = GAIN_DP_W / 2;
  localparam int unsigned GAIN_HI_W = GAIN_DP_W - GAIN_LO_W;
  localparam int unsigned PART_LO_W = SAMPLE_W + GAIN_LO_W + 1;
  localparam int unsigned PART_HI_W = SAMPLE_W + GAIN_HI_W + 1;
  localparam int unsigned PROD_W = SAMPLE_W + GAIN_DP_W;

  // Offset subtract and rounding to the v format
  localparam int unsigned OFFSET_SHIFT = GAIN_DP_FRAC - OFFSET_FRAC;
  localparam int unsigned V_SHIFT = GAIN_DP_FRAC - V_FRAC;
  localparam int unsigned V_FULL_W = PROD_W + 1;

  typedef logic signed [PART_LO_W-1:0] part_lo_t;
  typedef logic signed [PART_HI_W-1:0] part_hi_t;
  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [V_FULL_W-1:0] v_full_t;

  localparam gain_t GAIN_ROUND = gain_t'(1) << (GAIN_SHIFT - 1);
  localparam skew_t SKEW_ROUND = skew_t'(1) <<< (SKEW_SHIFT - 1);
  localparam v_full_t V_ROUND = v_full_t'(1) <<< (V_SHIFT - 1);

  coef_set_t               coef_d;
  coef_set_t               coef_s1;
  coef_set_t               coef_s2;
  coef_set_t               coef_s3;
  coef_set_t               coef_s4;
  beat_flags_t             flags_s2;
  beat_flags_t             flags_s3;
  beat_flags_t             flags_s4;
  part_lo_t    [LANES-1:0] part_lo_s2;
  part_hi_t    [LANES-1:0] part_hi_s2;
  prod_t       [LANES-1:0] prod_s3;
  v_sample_t   [LANES-1:0] v_s4;

  // Rounded coefficient set from the voted words
  always_comb begin
    for (int sub = 0; sub < SUBADCS; sub++) begin
      coef_d.gain[sub]   = gain_dp_t'((store_og_gain[sub] + GAIN_ROUND) >> GAIN_SHIFT);
      coef_d.offset[sub] = store_og_offset[sub];
      coef_d.skew[sub]   = skew_dp_t'((store_og_skew[sub] + SKEW_ROUND) >>> SKEW_SHIFT);
    end
  end

  // Coefficient set of the beat at the port
  always_ff @(posedge clk) begin
    coef_s1 <= coef_d;
  end

  // Gain product halves
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      part_lo_s2[lane] <= ingress_og_beat_s1[lane] * $signed(
          {1'b0, coef_s1.gain[lane%SUBADCS][GAIN_LO_W-1:0]}
      );
      part_hi_s2[lane] <= ingress_og_beat_s1[lane] * $signed(
          {1'b0, coef_s1.gain[lane%SUBADCS][GAIN_DP_W-1:GAIN_LO_W]}
      );
    end
    flags_s2 <= ingress_og_flags_s1;
    coef_s2  <= coef_s1;
  end

  // Gain product
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      prod_s3[lane] <= (prod_t'(part_hi_s2[lane]) <<< GAIN_LO_W) + prod_t'(part_lo_s2[lane]);
    end
    flags_s3 <= flags_s2;
    coef_s3  <= coef_s2;
  end

  // Offset subtract and round
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      v_s4[lane] <= v_sample_t'((v_full_t'(prod_s3[lane])
                                 - (v_full_t'(coef_s3.offset[lane%SUBADCS]) <<< OFFSET_SHIFT)
                                 + V_ROUND) >>> V_SHIFT);
    end
    flags_s4 <= flags_s3;
    coef_s4  <= coef_s3;
  end

  assign og_skew_beat_s4  = v_s4;
  assign og_skew_flags_s4 = flags_s4;
  assign og_skew_coef_s4  = coef_s4;

endmodule
