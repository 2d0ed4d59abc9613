// Last two FFT stages of a 16-point half and the bin order, registered
//
// Spans 2 and 1 only need the twiddles 1 and -j, so neither has a multiplier, and each has
// its own register stage. The output is in bin order: index i holds the point at
// bit-reversed index i.
module elb_chan_fft_last
  import elb_chan_pkg::*;
(
    input  logic                              clk,
    input  logic       [                 2:0] rst_n,
    input  logic                              in_valid,
    input  cdata_t     [POINTS_PER_CYCLE-1:0] in_points,
    input  frame_tag_t                        in_tag,
    output logic                              out_valid,
    output cdata_t     [POINTS_PER_CYCLE-1:0] out_bins,
    output frame_tag_t                        out_tag,
    output logic                              disagree
);

  localparam int unsigned INDEX_W = $clog2(POINTS_PER_CYCLE);

  typedef struct packed {
    logic       valid;
    frame_tag_t tag;
  } flow_t;

  function automatic int unsigned bit_reverse(int unsigned index);
    int unsigned reversed = 0;
    for (int unsigned position = 0; position < INDEX_W; position++) begin
      reversed = (reversed << 1) | ((index >> position) & 1);
    end
    return reversed;
  endfunction

  flow_t                         flow_d;
  flow_t                         flow_s1;
  flow_t                         flow_s2;
  logic                          disagree_s1;
  logic                          disagree_s2;
  cdata_t [POINTS_PER_CYCLE-1:0] span2;
  cdata_t [POINTS_PER_CYCLE-1:0] span2_s1;
  cdata_t [POINTS_PER_CYCLE-1:0] span1;
  cdata_t [POINTS_PER_CYCLE-1:0] bin_s2;

  for (genvar block = 0; block < POINTS_PER_CYCLE; block += 4) begin : g_block
    // Span 2, twiddle 1 on the first pair and -j on the second
    assign span2[block].re   = in_points[block].re + in_points[block+2].re;
    assign span2[block].im   = in_points[block].im + in_points[block+2].im;
    assign span2[block+2].re = in_points[block].re - in_points[block+2].re;
    assign span2[block+2].im = in_points[block].im - in_points[block+2].im;
    assign span2[block+1].re = in_points[block+1].re + in_points[block+3].re;
    assign span2[block+1].im = in_points[block+1].im + in_points[block+3].im;
    assign span2[block+3].re = in_points[block+1].im - in_points[block+3].im;
    assign span2[block+3].im = in_points[block+3].re - in_points[block+1].re;

    // Span 1
    for (genvar pair = 0; pair < 4; pair += 2) begin : g_pair
      assign span1[block+pair].re   = span2_s1[block+pair].re + span2_s1[block+pair+1].re;
      assign span1[block+pair].im   = span2_s1[block+pair].im + span2_s1[block+pair+1].im;
      assign span1[block+pair+1].re = span2_s1[block+pair].re - span2_s1[block+pair+1].re;
      assign span1[block+pair+1].im = span2_s1[block+pair].im - span2_s1[block+pair+1].im;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      span2_s1 <= span2;
    end
    if (flow_s1.valid) begin
      for (int unsigned index = 0; index < POINTS_PER_CYCLE; index++) begin
        bin_s2[index] <= span1[bit_reverse(index)];
      end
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
  assign out_bins  = bin_s2;
  assign disagree  = disagree_s1 || disagree_s2;

endmodule
