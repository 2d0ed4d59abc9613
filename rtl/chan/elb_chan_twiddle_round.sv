// Rounded sum of two constant products, x0 k0 + x1 k1, in three register stages
//
// We split each x at bit LOW_W and each constant into 6-bit slices, so stage 1 only forms
// narrow partial products. Stage 2 cuts the weighted partial products at the rounding point
// and at the middle of the result and sums each segment on its own, and stage 3 joins the
// carry and the two segments. With alternate high, stage 1 takes the products of the
// alternate constants. With MIRROR the second output is floor((sum + 2^(SHIFT-1) - 1) /
// 2^SHIFT), which is -rnd(-sum), the rounding the mirror channel of the real split needs.
// When enable[2] is low, bypass loads bypass_value into the result register instead.
module elb_chan_twiddle_round #(
    parameter int unsigned           X_W          = 24,
    parameter int unsigned           K_W          = 18,
    parameter int unsigned           LOW_W        = 12,
    parameter int unsigned           SHIFT        = 16,
    parameter int unsigned           OUT_W        = 24,
    parameter bit                    MIRROR       = 1'b0,
    parameter logic signed [K_W-1:0] K0           = '0,
    parameter logic signed [K_W-1:0] K1           = '0,
    parameter logic signed [K_W-1:0] K0_ALTERNATE = K0,
    parameter logic signed [K_W-1:0] K1_ALTERNATE = K1
) (
    input  logic                    clk,
    input  logic        [      2:0] enable,
    input  logic signed [  X_W-1:0] x0,
    input  logic signed [  X_W-1:0] x1,
    input  logic                    alternate,
    input  logic                    bypass,
    input  logic signed [OUT_W-1:0] bypass_value,
    output logic signed [OUT_W-1:0] result,
    output logic signed [OUT_W-1:0] result_mirror
);

  localparam int unsigned FACTORS = 2;
  localparam int unsigned HALVES = 2;
  localparam int unsigned HIGH_W = X_W - LOW_W;
  localparam int unsigned SLICE_W = 6;
  localparam int unsigned SLICES = (K_W + SLICE_W - 1) / SLICE_W;
  localparam int unsigned PARTS = FACTORS * HALVES * SLICES;
  localparam int unsigned PART_W = (HIGH_W > LOW_W + 1 ? HIGH_W : LOW_W + 1) + SLICE_W + 1;

  // Segments of the sum: below the rounding point only the carry is kept, whose value stays
  // under PARTS + 1. The middle segment sum keeps its carry, the top one is modulo 2^TOP_W.
  localparam int unsigned CARRY_W = $clog2(PARTS + 1);
  localparam int unsigned MID_W = OUT_W / 2;
  localparam int unsigned TOP_W = OUT_W - MID_W;
  localparam int unsigned LOW_SUM_W = SHIFT + CARRY_W;
  localparam int unsigned MID_SUM_W = MID_W + CARRY_W;
  localparam int unsigned WEIGHTED_W = SHIFT + OUT_W;

  typedef logic signed [K_W-1:0] constant_t;
  typedef logic signed [SLICE_W:0] factor_t;
  typedef logic signed [PART_W-1:0] part_t;
  typedef logic signed [WEIGHTED_W-1:0] weighted_t;
  typedef logic [LOW_SUM_W-1:0] low_sum_t;
  typedef logic [MID_SUM_W-1:0] mid_sum_t;
  typedef logic [TOP_W-1:0] top_sum_t;

  localparam low_sum_t ROUND_HALF = low_sum_t'(1) << (SHIFT - 1);

  // Slice of a constant as a signed factor, the top slice signed and the others unsigned
  function automatic factor_t slice_factor(input constant_t constant, input int unsigned slice);
    if (slice == SLICES - 1) begin
      return factor_t'(constant >>> (SLICE_W * slice));
    end
    return factor_t'({1'b0, SLICE_W'(constant >>> (SLICE_W * slice))});
  endfunction

  part_t    [FACTORS-1:0][HALVES-1:0]             half;
  part_t    [FACTORS-1:0][HALVES-1:0][SLICES-1:0] part_s1;
  low_sum_t                                       low_sum;
  mid_sum_t                                       mid_sum;
  top_sum_t                                       top_sum;
  logic     [CARRY_W-1:0]                         carry_s2;
  mid_sum_t                                       mid_s2;
  top_sum_t                                       top_s2;

  // Halves of each x, the low one unsigned
  assign half[0][0] = part_t'($signed({1'b0, x0[LOW_W-1:0]}));
  assign half[0][1] = part_t'($signed(x0[X_W-1:LOW_W]));
  assign half[1][0] = part_t'($signed({1'b0, x1[LOW_W-1:0]}));
  assign half[1][1] = part_t'($signed(x1[X_W-1:LOW_W]));

  // Stage 1: partial products of the halves and the constant slices
  for (genvar factor = 0; factor < FACTORS; factor++) begin : g_factor
    localparam constant_t CONSTANT = (factor == 0) ? K0 : K1;
    localparam constant_t CONSTANT_ALTERNATE = (factor == 0) ? K0_ALTERNATE : K1_ALTERNATE;

    for (genvar side = 0; side < HALVES; side++) begin : g_half
      for (genvar slice = 0; slice < SLICES; slice++) begin : g_slice
        localparam factor_t FACTOR = slice_factor(CONSTANT, slice);
        localparam factor_t FACTOR_ALTERNATE = slice_factor(CONSTANT_ALTERNATE, slice);

        if (FACTOR == FACTOR_ALTERNATE) begin : g_fixed
          always_ff @(posedge clk) begin
            if (enable[0]) begin
              part_s1[factor][side][slice] <= half[factor][side] * part_t'(FACTOR);
            end
          end
        end else begin : g_select
          // Both constant products are formed and the select comes last, to keep the
          // select's fan-out off the product path
          always_ff @(posedge clk) begin
            if (enable[0]) begin
              part_s1[factor][side][slice] <= alternate
                  ? half[factor][side] * part_t'(FACTOR_ALTERNATE)
                  : half[factor][side] * part_t'(FACTOR);
            end
          end
        end
      end
    end
  end

  // Stage 2: segment sums of the weighted partial products
  always_comb begin
    low_sum = ROUND_HALF;
    mid_sum = '0;
    top_sum = '0;
    for (int unsigned factor = 0; factor < FACTORS; factor++) begin
      for (int unsigned side = 0; side < HALVES; side++) begin
        for (int unsigned slice = 0; slice < SLICES; slice++) begin
          weighted_t weighted;
          weighted = weighted_t'(part_s1[factor][side][slice]) <<< (LOW_W * side + SLICE_W * slice);
          low_sum += low_sum_t'(weighted[SHIFT-1:0]);
          mid_sum += mid_sum_t'(weighted[SHIFT+:MID_W]);
          top_sum += weighted[SHIFT+MID_W+:TOP_W];
        end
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
    end else if (bypass) begin
      result <= bypass_value;
    end
  end

  // Mirror rounding
  if (MIRROR) begin : g_mirror
    low_sum_t               low_mirror_sum;
    logic     [CARRY_W-1:0] carry_mirror_s2;

    always_comb begin
      low_mirror_sum = ROUND_HALF - low_sum_t'(1);
      for (int unsigned factor = 0; factor < FACTORS; factor++) begin
        for (int unsigned side = 0; side < HALVES; side++) begin
          for (int unsigned slice = 0; slice < SLICES; slice++) begin
            logic [SHIFT-1:0] low_bits;
            low_bits = SHIFT'(weighted_t'(part_s1[factor][side][slice])
                              <<< (LOW_W * side + SLICE_W * slice));
            low_mirror_sum += low_sum_t'(low_bits);
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      if (enable[1]) begin
        carry_mirror_s2 <= low_mirror_sum[SHIFT+:CARRY_W];
      end
    end

    always_ff @(posedge clk) begin
      if (enable[2]) begin
        result_mirror <= OUT_W'(carry_mirror_s2) + OUT_W'(mid_s2) + (OUT_W'(top_s2) << MID_W);
      end
    end
  end else begin : g_no_mirror
    assign result_mirror = '0;
  end

endmodule
