// Twiddle rotation of the differences of one FFT stage, in two register stages
//
// The four products of each nontrivial twiddle are registered first, and their sums are
// rounded to the data width in the second stage; one multiplier and one sum do not fit in a
// single cycle at the slow corner. Points with the twiddle 1 or -j are exact and only wait.
// With SPAN 16 every input point is a difference of the first stage, and point n takes W32^n.
module elb_chan_fft_rotate
  import elb_chan_pkg::*;
  import elb_chan_table_pkg::*;
#(
    parameter int unsigned SPAN = 8
) (
    input  logic                              clk,
    input  logic       [                 2:0] rst_n,
    input  logic                              in_valid,
    input  cdata_t     [POINTS_PER_CYCLE-1:0] in_points,
    input  frame_tag_t                        in_tag,
    output logic                              out_valid,
    output cdata_t     [POINTS_PER_CYCLE-1:0] out_points,
    output frame_tag_t                        out_tag,
    output logic                              disagree
);

  localparam int unsigned PRODUCT_W = DATA_W + TWIDDLE_W;
  localparam int unsigned SUM_W = PRODUCT_W + 1;
  localparam int NO_TWIDDLE = -1;
  localparam int QUARTER = FFT_POINTS / 4;

  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [SUM_W-1:0] sum_t;

  localparam sum_t ROUND_HALF = sum_t'(1) <<< (TWIDDLE_FRAC - 1);

  typedef struct packed {
    logic       valid;
    frame_tag_t tag;
  } flow_t;

  // Exponent e of W32^e for a point, or NO_TWIDDLE for the sums of the stage
  function automatic int exponent(int index);
    int position;
    if (SPAN == POINTS_PER_CYCLE) begin
      return index;
    end
    position = index % (2 * SPAN);
    if (position < SPAN) begin
      return NO_TWIDDLE;
    end
    return (position - SPAN) * (FFT_POINTS / 2 / SPAN);
  endfunction

  flow_t flow_d;
  flow_t flow_s1;
  flow_t flow_s2;
  logic  disagree_s1;
  logic  disagree_s2;

  for (genvar index = 0; index < POINTS_PER_CYCLE; index++) begin : g_point
    localparam int EXPONENT = exponent(index);

    if (EXPONENT == NO_TWIDDLE || EXPONENT == 0) begin : g_pass
      cdata_t point_s1;
      cdata_t point_s2;

      always_ff @(posedge clk) begin
        if (in_valid) begin
          point_s1 <= in_points[index];
        end
        if (flow_s1.valid) begin
          point_s2 <= point_s1;
        end
      end

      assign out_points[index] = point_s2;

    end else if (EXPONENT == QUARTER) begin : g_minus_j
      cdata_t point_s1;
      cdata_t point_s2;

      // Multiplying by -j swaps the parts and negates the new imaginary part
      always_ff @(posedge clk) begin
        if (in_valid) begin
          point_s1 <= in_points[index];
        end
        if (flow_s1.valid) begin
          point_s2.re <= point_s1.im;
          point_s2.im <= -point_s1.re;
        end
      end

      assign out_points[index] = point_s2;

    end else begin : g_multiply
      localparam product_t COS = product_t'(W32_COS[EXPONENT]);
      localparam product_t SIN = product_t'(W32_SIN[EXPONENT]);

      product_t re_cos_s1;
      product_t im_sin_s1;
      product_t re_sin_s1;
      product_t im_cos_s1;
      cdata_t   point_s2;

      always_ff @(posedge clk) begin
        if (in_valid) begin
          re_cos_s1 <= product_t'(in_points[index].re) * COS;
          im_sin_s1 <= product_t'(in_points[index].im) * SIN;
          re_sin_s1 <= product_t'(in_points[index].re) * SIN;
          im_cos_s1 <= product_t'(in_points[index].im) * COS;
        end
      end

      // Round half up
      always_ff @(posedge clk) begin
        if (flow_s1.valid) begin
          point_s2.re <= data_t'((sum_t'(re_cos_s1) - sum_t'(im_sin_s1) + ROUND_HALF) >>> TWIDDLE_FRAC);
          point_s2.im <= data_t'((sum_t'(re_sin_s1) + sum_t'(im_cos_s1) + ROUND_HALF) >>> TWIDDLE_FRAC);
        end
      end

      assign out_points[index] = point_s2;
    end
  end

  // Valid and tag
  assign flow_d = in_valid ? '{valid: 1'b1, tag: in_tag} : '0;

  elb_tmr_reg_mon #(
      .WIDTH($bits(flow_t))
  ) u_flow1 (
      .clk     (clk),
      .rst_n   (rst_n),
      .enable  (1'b1),
      .d       (flow_d),
      .q       (flow_s1),
      .disagree(disagree_s1)
  );

  elb_tmr_reg_mon #(
      .WIDTH($bits(flow_t))
  ) u_flow2 (
      .clk     (clk),
      .rst_n   (rst_n),
      .enable  (1'b1),
      .d       (flow_s1),
      .q       (flow_s2),
      .disagree(disagree_s2)
  );

  assign out_valid = flow_s2.valid;
  assign out_tag   = flow_s2.tag;
  assign disagree  = disagree_s1 || disagree_s2;

endmodule
