// Rounded sum of two products, x0 k0 + x1 k1, in three register stages
//
// Each x is split at bit LOW_W so that no multiplier or adder carries more than about 33
// bits in one cycle. The low half keeps the rounding constant, and only its part above
// LOW_W joins the high half, which gives the exact round half up of the whole sum. With
// MIRROR the second output is floor((sum + 2^(SHIFT-1) - 1) / 2^SHIFT), which is
// -rnd(-sum), the rounding the mirror channel of the real split needs. When enable[2] is
// low, bypass loads bypass_value into the result register instead.
module elb_chan_twiddle_round #(
    parameter int unsigned X_W    = 24,
    parameter int unsigned K_W    = 18,
    parameter int unsigned LOW_W  = 12,
    parameter int unsigned SHIFT  = 16,
    parameter int unsigned OUT_W  = 24,
    parameter bit          MIRROR = 1'b0
) (
    input  logic                    clk,
    input  logic        [      2:0] enable,
    input  logic signed [  X_W-1:0] x0,
    input  logic signed [  K_W-1:0] k0,
    input  logic signed [  X_W-1:0] x1,
    input  logic signed [  K_W-1:0] k1,
    input  logic                    bypass,
    input  logic signed [OUT_W-1:0] bypass_value,
    output logic signed [OUT_W-1:0] result,
    output logic signed [OUT_W-1:0] result_mirror
);

  localparam int unsigned HIGH_W = X_W - LOW_W;
  localparam int unsigned LOW_PRODUCT_W = LOW_W + 1 + K_W;
  localparam int unsigned HIGH_PRODUCT_W = HIGH_W + K_W;
  localparam int unsigned LOW_SUM_W = LOW_PRODUCT_W + 1;
  localparam int unsigned HIGH_SUM_W = HIGH_PRODUCT_W + 1;
  localparam int unsigned TOTAL_W = (HIGH_SUM_W > LOW_SUM_W ? HIGH_SUM_W : LOW_SUM_W) + 1;

  typedef logic signed [LOW_PRODUCT_W-1:0] low_product_t;
  typedef logic signed [HIGH_PRODUCT_W-1:0] high_product_t;
  typedef logic signed [LOW_SUM_W-1:0] low_sum_t;
  typedef logic signed [HIGH_SUM_W-1:0] high_sum_t;
  typedef logic signed [TOTAL_W-1:0] total_t;

  localparam low_sum_t ROUND_HALF = low_sum_t'(1) <<< (SHIFT - 1);

  low_product_t  low0_s1;
  low_product_t  low1_s1;
  high_product_t high0_s1;
  high_product_t high1_s1;
  low_sum_t      low_s2;
  high_sum_t     high_s2;
  total_t        total;

  // Stage 1: partial products
  always_ff @(posedge clk) begin
    if (enable[0]) begin
      low0_s1  <= low_product_t'($signed({1'b0, x0[LOW_W-1:0]})) * low_product_t'(k0);
      low1_s1  <= low_product_t'($signed({1'b0, x1[LOW_W-1:0]})) * low_product_t'(k1);
      high0_s1 <= high_product_t'($signed(x0[X_W-1:LOW_W])) * high_product_t'(k0);
      high1_s1 <= high_product_t'($signed(x1[X_W-1:LOW_W])) * high_product_t'(k1);
    end
  end

  // Stage 2: low sum with the rounding constant, high sum
  always_ff @(posedge clk) begin
    if (enable[1]) begin
      low_s2  <= low_sum_t'(low0_s1) + low_sum_t'(low1_s1) + ROUND_HALF;
      high_s2 <= high_sum_t'(high0_s1) + high_sum_t'(high1_s1);
    end
  end

  // Stage 3: the carry of the low half joins the high half
  assign total = total_t'(high_s2) + (total_t'(low_s2) >>> LOW_W);

  always_ff @(posedge clk) begin
    if (enable[2]) begin
      result <= OUT_W'(total >>> (SHIFT - LOW_W));
    end else if (bypass) begin
      result <= bypass_value;
    end
  end

  // Mirror rounding
  if (MIRROR) begin : g_mirror
    low_sum_t low_mirror_s2;
    total_t   total_mirror;

    always_ff @(posedge clk) begin
      if (enable[1]) begin
        low_mirror_s2 <= low_sum_t'(low0_s1) + low_sum_t'(low1_s1) + (ROUND_HALF - low_sum_t'(1));
      end
    end

    assign total_mirror = total_t'(high_s2) + (total_t'(low_mirror_s2) >>> LOW_W);

    always_ff @(posedge clk) begin
      if (enable[2]) begin
        result_mirror <= OUT_W'(total_mirror >>> (SHIFT - LOW_W));
      end
    end
  end else begin : g_no_mirror
    assign result_mirror = '0;
  end

endmodule
