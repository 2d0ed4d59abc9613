// Radix-2 butterflies of one FFT stage within a 16-point half, registered
module elb_chan_fft_butterfly
  import elb_chan_pkg::*;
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

  typedef struct packed {
    logic       valid;
    frame_tag_t tag;
  } flow_t;

  flow_t                         flow_d;
  flow_t                         flow_q;
  cdata_t [POINTS_PER_CYCLE-1:0] point_d;
  cdata_t [POINTS_PER_CYCLE-1:0] point_q;

  // Sums to the lower index of each pair, differences to the upper
  for (genvar index = 0; index < POINTS_PER_CYCLE; index++) begin : g_point
    if ((index % (2 * SPAN)) < SPAN) begin : g_sum
      assign point_d[index].re = in_points[index].re + in_points[index+SPAN].re;
      assign point_d[index].im = in_points[index].im + in_points[index+SPAN].im;
    end else begin : g_difference
      assign point_d[index].re = in_points[index-SPAN].re - in_points[index].re;
      assign point_d[index].im = in_points[index-SPAN].im - in_points[index].im;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      point_q <= point_d;
    end
  end

  // Valid and tag
  assign flow_d = in_valid ? '{valid: 1'b1, tag: in_tag} : '0;

  elb_tmr_reg_mon #(
      .WIDTH($bits(flow_t))
  ) u_flow (
      .clk     (clk),
      .rst_n   (rst_n),
      .enable  (1'b1),
      .d       (flow_d),
      .q       (flow_q),
      .disagree(disagree)
  );

  assign out_valid  = flow_q.valid;
  assign out_tag    = flow_q.tag;
  assign out_points = point_q;

endmodule
