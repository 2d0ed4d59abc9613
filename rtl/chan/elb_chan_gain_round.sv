// Product of a split sample and an unsigned gain, rounded half up, in three register stages
//
// The sample is split at bit LOW_W and the gain in two bytes, so that each of the four
// partial products and each sum stays narrow enough for one cycle. As in
// elb_chan_twiddle_round, the low half keeps the rounding constant and only its part above
// LOW_W joins the high half.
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

  localparam int unsigned HIGH_W = X_W - LOW_W;
  localparam int unsigned G_LOW_W = G_W / 2;
  localparam int unsigned G_HIGH_W = G_W - G_LOW_W;
  localparam int unsigned PART_W = (HIGH_W > LOW_W + 1 ? HIGH_W : LOW_W + 1) + G_HIGH_W + 1;
  localparam int unsigned SUM_W = PART_W + G_LOW_W + 2;
  localparam int unsigned TOTAL_W = SUM_W + 1;

  typedef logic signed [PART_W-1:0] part_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [TOTAL_W-1:0] total_t;

  localparam sum_t ROUND_HALF = sum_t'(1) <<< (SHIFT - 1);

  part_t  high_high_s1;
  part_t  high_low_s1;
  part_t  low_high_s1;
  part_t  low_low_s1;
  sum_t   high_s2;
  sum_t   low_s2;
  total_t total;

  // Stage 1: partial products of the sample halves and the gain bytes
  always_ff @(posedge clk) begin
    if (enable[0]) begin
      high_high_s1 <= part_t'($signed(sample[X_W-1:LOW_W])) * part_t'({1'b0, gain[G_W-1:G_LOW_W]});
      high_low_s1  <= part_t'($signed(sample[X_W-1:LOW_W])) * part_t'({1'b0, gain[G_LOW_W-1:0]});
      low_high_s1  <= part_t'({1'b0, sample[LOW_W-1:0]}) * part_t'({1'b0, gain[G_W-1:G_LOW_W]});
      low_low_s1   <= part_t'({1'b0, sample[LOW_W-1:0]}) * part_t'({1'b0, gain[G_LOW_W-1:0]});
    end
  end

  // Stage 2: the high and low halves of the sample times the whole gain
  always_ff @(posedge clk) begin
    if (enable[1]) begin
      high_s2 <= (sum_t'(high_high_s1) <<< G_LOW_W) + sum_t'(high_low_s1);
      low_s2  <= (sum_t'(low_high_s1) <<< G_LOW_W) + sum_t'(low_low_s1) + ROUND_HALF;
    end
  end

  // Stage 3: the carry of the low half joins the high half
  assign total = total_t'(high_s2) + (total_t'(low_s2) >>> LOW_W);

  always_ff @(posedge clk) begin
    if (enable[2]) begin
      result <= OUT_W'(total >>> (SHIFT - LOW_W));
    end
  end

endmodule
