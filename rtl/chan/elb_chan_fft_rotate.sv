// Twiddle rotation of the differences of one FFT stage, in three register stages
//
// Each nontrivial twiddle goes through elb_chan_twiddle_round for its real and imaginary
// parts, whose result registers are the last stage. Points with the twiddle 1 or -j are
// exact and only wait. With SPAN 16 every input
// point is a difference of the first stage and point n takes W32^n; there the first
// stage's sums come in on the pass input and take the last register one cycle ahead of
// the rotated differences, so both halves leave in consecutive cycles.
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
    input  logic                              pass_valid,
    input  cdata_t     [POINTS_PER_CYCLE-1:0] pass_points,
    input  frame_tag_t                        pass_tag,
    output logic                              out_valid,
    output cdata_t     [POINTS_PER_CYCLE-1:0] out_points,
    output frame_tag_t                        out_tag,
    output logic                              disagree
);

  localparam int NO_TWIDDLE = -1;
  localparam int QUARTER = FFT_POINTS / 4;
  localparam int unsigned SPLIT_LOW_W = DATA_W / 2;

  typedef logic signed [TWIDDLE_W-1:0] twiddle_t;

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

  flow_t                         flow_d;
  flow_t                         flow_s1;
  flow_t                         flow_s2;
  flow_t                         flow_out_d;
  flow_t                         flow_s3;
  logic   [                 2:0] stage_disagree;
  logic   [                 2:0] stage_enable;
  cdata_t [POINTS_PER_CYCLE-1:0] rotated;
  cdata_t [POINTS_PER_CYCLE-1:0] point_s3;

  assign stage_enable = {flow_s2.valid, flow_s1.valid, in_valid};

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

      assign rotated[index] = point_s2;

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

      assign rotated[index] = point_s2;

    end else begin : g_multiply
      localparam twiddle_t COS = W32_COS[EXPONENT];
      localparam twiddle_t SIN = W32_SIN[EXPONENT];

      // Real part a c - b s, imaginary part a s + b c. The FFT has no use for the mirror
      // rounding.
      /* verilator lint_off PINCONNECTEMPTY */
      elb_chan_twiddle_round #(
          .X_W   (DATA_W),
          .K_W   (TWIDDLE_W),
          .LOW_W (SPLIT_LOW_W),
          .SHIFT (TWIDDLE_FRAC),
          .OUT_W (DATA_W),
          .MIRROR(1'b0),
          .K0    (COS),
          .K1    (-SIN)
      ) u_real (
          .clk          (clk),
          .enable       (stage_enable),
          .x0           (in_points[index].re),
          .x1           (in_points[index].im),
          .alternate    (1'b0),
          .bypass       (pass_valid),
          .bypass_value (pass_points[index].re),
          .result       (rotated[index].re),
          .result_mirror()
      );

      elb_chan_twiddle_round #(
          .X_W   (DATA_W),
          .K_W   (TWIDDLE_W),
          .LOW_W (SPLIT_LOW_W),
          .SHIFT (TWIDDLE_FRAC),
          .OUT_W (DATA_W),
          .MIRROR(1'b0),
          .K0    (SIN),
          .K1    (COS)
      ) u_imaginary (
          .clk          (clk),
          .enable       (stage_enable),
          .x0           (in_points[index].re),
          .x1           (in_points[index].im),
          .alternate    (1'b0),
          .bypass       (pass_valid),
          .bypass_value (pass_points[index].im),
          .result       (rotated[index].im),
          .result_mirror()
      );
      /* verilator lint_on PINCONNECTEMPTY */
    end
  end

  // Last register of the exact points, which also takes the pass points
  for (genvar index = 0; index < POINTS_PER_CYCLE; index++) begin : g_last
    if (exponent(
            index
        ) == NO_TWIDDLE || exponent(
            index
        ) == 0 || exponent(
            index
        ) == QUARTER) begin : g_register
      always_ff @(posedge clk) begin
        if (flow_s2.valid) begin
          point_s3[index] <= rotated[index];
        end else if (pass_valid) begin
          point_s3[index] <= pass_points[index];
        end
      end
    end else begin : g_rounded
      assign point_s3[index] = rotated[index];
    end
  end

  assign out_points = point_s3;

  // Valid and tag
  assign flow_d = in_valid ? '{valid: 1'b1, tag: in_tag} : '0;

  always_comb begin
    flow_out_d = flow_s2;
    if (!flow_s2.valid) begin
      flow_out_d = pass_valid ? '{valid: 1'b1, tag: pass_tag} : '0;
    end
  end

  elb_tmr_reg_mon #(
      .WIDTH($bits(flow_t))
  ) u_flow1 (
      .clk     (clk),
      .rst_n   (rst_n),
      .enable  (1'b1),
      .d       (flow_d),
      .q       (flow_s1),
      .disagree(stage_disagree[0])
  );

  elb_tmr_reg_mon #(
      .WIDTH($bits(flow_t))
  ) u_flow2 (
      .clk     (clk),
      .rst_n   (rst_n),
      .enable  (1'b1),
      .d       (flow_s1),
      .q       (flow_s2),
      .disagree(stage_disagree[1])
  );

  elb_tmr_reg_mon #(
      .WIDTH($bits(flow_t))
  ) u_flow3 (
      .clk     (clk),
      .rst_n   (rst_n),
      .enable  (1'b1),
      .d       (flow_out_d),
      .q       (flow_s3),
      .disagree(stage_disagree[2])
  );

  assign out_valid = flow_s3.valid;
  assign out_tag   = flow_s3.tag;
  assign disagree  = |stage_disagree;

endmodule
