// Product of a split sample and an unsigned gain, rounded half up, in three register stages
//
// The sample is split at bit LOW_W and the gain in 4-bit nibbles, so that each partial product
// of stage 1 stays narrow. As in elb_chan_twiddle_round, stage 2 sums the weighted partial
// products in three segments, the carry below the rounding point, the middle and the top of
// the result, and stage 3 joins them.
module elb_chan_gain_round #(
    parameter int unsigned X_W   = 25,
    parameter int unsigned G_W   = 16,
    parameter int unsigned LOW_W = 12,
    parameter int unsigned SHIFT = 20,
    parameter int unsigned OUT_W = 22
) (
    input  logic                    clk,
    input  logic        [      2:0] enable,
    input  logic signed [  X_W-1:0] sample,
    input  logic        [  G_W-1:0] gain,
    output logic signed [OUT_W-1:0] result
);

  localparam int unsigned HALVES = 2;
  localparam int unsigned HIGH_W = X_W - LOW_W;
  localparam int unsigned NIBBLE_W = 4;
  localparam int unsigned NIBBLES = G_W / NIBBLE_W;
  localparam int unsigned PARTS = HALVES * NIBBLES;
  localparam int unsigned PART_W = (HIGH_W > LOW_W + 1 ? HIGH_W : LOW_W + 1) + NIBBLE_W + 1;

  // Segments of the sum, as in elb_chan_twiddle_round
  localparam int unsigned CARRY_W = $clog2(PARTS + 1);
  localparam int unsigned MID_W = OUT_W / 2;
  localparam int unsigned TOP_W = OUT_W - MID_W;
  localparam int unsigned LOW_SUM_W = SHIFT + CARRY_W;
  localparam int unsigned MID_SUM_W = MID_W + CARRY_W;
  localparam int unsigned WEIGHTED_W = SHIFT + OUT_W;

  typedef logic signed [PART_W-1:0] part_t;
  typedef logic signed [WEIGHTED_W-1:0] weighted_t;
  typedef logic [LOW_SUM_W-1:0] low_sum_t;
  typedef logic [MID_SUM_W-1:0] mid_sum_t;
  typedef logic [TOP_W-1:0] top_sum_t;

  localparam low_sum_t ROUND_HALF = low_sum_t'(1) << (SHIFT - 1);

  if (G_W % NIBBLE_W != 0) begin : g_gain_width_check
    $error("elb_chan_gain_round: G_W must be a multiple of 4");
  end

  part_t    [ HALVES-1:0]              half;
  part_t    [ HALVES-1:0][NIBBLES-1:0] part_s1;
  low_sum_t                            low_sum;
  mid_sum_t                            mid_sum;
  top_sum_t                            top_sum;
  logic     [CARRY_W-1:0]              carry_s2;
  mid_sum_t                            mid_s2;
  top_sum_t                            top_s2;

  assign half[0] = part_t'($signed({1'b0, sample[LOW_W-1:0]}));
  assign half[1] = part_t'($signed(sample[X_W-1:LOW_W]));

  // Stage 1: partial products of the sample halves and the gain nibbles
  always_ff @(posedge clk) begin
    if (enable[0]) begin
      for (int unsigned side = 0; side < HALVES; side++) begin
        for (int unsigned nibble = 0; nibble < NIBBLES; nibble++) begin
          part_s1[side][nibble] <= half[side] * part_t'({1'b0, gain[NIBBLE_W*nibble+:NIBBLE_W]});
        end
      end
    end
  end

  // Stage 2: segment sums of the weighted partial products
  always_comb begin
    low_sum = ROUND_HALF;
    mid_sum = '0;
    top_sum = '0;
    for (int unsigned side = 0; side < HALVES; side++) begin
      for (int unsigned nibble = 0; nibble < NIBBLES; nibble++) begin
        weighted_t weighted;
        weighted = weighted_t'(part_s1[side][nibble]) <<< (LOW_W * side + NIBBLE_W * nibble);
        low_sum += low_sum_t'(weighted[SHIFT-1:0]);
        mid_sum += mid_sum_t'(weighted[SHIFT+:MID_W]);
        top_sum += weighted[SHIFT+MID_W+:TOP_W];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (enable[1]) begin
      carry_s2 <= low_sum[SHIFT+:CARRY_W];
      mid_s2   <= mid_sum;
      top_s2   <= top_sum;
    end
  end

  // Stage 3: carry and segments joined
  always_ff @(posedge clk) begin
    if (enable[2]) begin
      result <= OUT_W'(carry_s2) + OUT_W'(mid_s2) + (OUT_W'(top_s2) << MID_W);
    end
  end

endmodule
