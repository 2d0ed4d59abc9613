// 32-point FFT of one frame, 16 points per cycle
//
// The first half of a frame to arrive waits in its own bank until the other half comes, and
// then the first decimation-in-frequency stage runs on both. Its sums and its rotated
// differences are two independent 16-point transforms, so we send them down one shared
// 16-point pipeline in consecutive cycles. The sums come out as the even bins (part 0) and
// the differences as the odd bins (part 1), each in bin order.
module elb_chan_fft
  import elb_chan_pkg::*;
(
    input  logic                              clk,
    input  logic       [                 2:0] rst_n,
    input  logic                              pfb_fft_valid,
    input  cdata_t     [POINTS_PER_CYCLE-1:0] pfb_fft_points,
    input  frame_tag_t                        pfb_fft_tag,
    output logic                              fft_post_valid,
    output cdata_t     [POINTS_PER_CYCLE-1:0] fft_post_bins,
    output frame_tag_t                        fft_post_tag,
    output logic                              fft_disagree
);

  typedef struct packed {
    logic       valid;
    frame_tag_t tag;
  } flow_t;

  typedef enum logic {
    HALF_HIGH = 1'b0,
    HALF_LOW  = 1'b1
  } half_e;

  flow_t                             pending_d;
  flow_t                             pending_q;
  flow_t                             formed_d;
  flow_t                             formed_s1;
  flow_t                             first_s2;
  flow_t                             sums_s3;
  logic                              pair;
  logic                              pending_disagree;
  logic                              formed_disagree;
  logic                              first_disagree;
  logic                              sums_disagree;
  logic                              rotate_disagree;
  logic                              butterfly2_disagree;
  logic                              rotate2_disagree;
  logic                              butterfly3_disagree;
  logic                              rotate3_disagree;
  logic                              last_disagree;

  cdata_t     [POINTS_PER_CYCLE-1:0] low_s1;
  cdata_t     [POINTS_PER_CYCLE-1:0] high_s1;
  cdata_t     [POINTS_PER_CYCLE-1:0] sum_s2;
  cdata_t     [POINTS_PER_CYCLE-1:0] difference_s2;
  logic                              half_valid_s5;
  cdata_t     [POINTS_PER_CYCLE-1:0] half_s5;
  frame_tag_t                        half_tag_s5;
  frame_tag_t                        difference_tag;
  logic                              butterfly2_valid;
  cdata_t     [POINTS_PER_CYCLE-1:0] butterfly2_points;
  frame_tag_t                        butterfly2_tag;
  logic                              rotate2_valid;
  cdata_t     [POINTS_PER_CYCLE-1:0] rotate2_points;
  frame_tag_t                        rotate2_tag;
  logic                              butterfly3_valid;
  cdata_t     [POINTS_PER_CYCLE-1:0] butterfly3_points;
  frame_tag_t                        butterfly3_tag;
  logic                              rotate3_valid;
  cdata_t     [POINTS_PER_CYCLE-1:0] rotate3_points;
  frame_tag_t                        rotate3_tag;

  // Frame formation. A half pairs with a waiting half of the other kind from the same
  // frame. Any other arrival takes the place of the waiting half, which drops a frame that
  // a new anchor abandoned.
  assign pair = pfb_fft_valid && pending_q.valid && (pfb_fft_tag.half != pending_q.tag.half)
      && (pfb_fft_tag.frame == pending_q.tag.frame)
      && (pfb_fft_tag.history_ok == pending_q.tag.history_ok);

  always_comb begin
    pending_d = pending_q;
    if (pfb_fft_valid) begin
      pending_d = pair ? '0 : '{valid: 1'b1, tag: pfb_fft_tag};
    end
  end

  always_comb begin
    formed_d = '0;
    if (pair) begin
      formed_d = '{
          valid: 1'b1,
          tag: '{half: 1'b0, frame: pfb_fft_tag.frame, history_ok: pfb_fft_tag.history_ok}
      };
    end
  end

  elb_tmr_reg_mon #(
      .WIDTH($bits(flow_t))
  ) u_pending (
      .clk     (clk),
      .rst_n   (rst_n),
      .enable  (1'b1),
      .d       (pending_d),
      .q       (pending_q),
      .disagree(pending_disagree)
  );

  elb_tmr_reg_mon #(
      .WIDTH($bits(flow_t))
  ) u_formed (
      .clk     (clk),
      .rst_n   (rst_n),
      .enable  (1'b1),
      .d       (formed_d),
      .q       (formed_s1),
      .disagree(formed_disagree)
  );

  // Half banks: half 1 holds z[0..15], half 0 holds z[16..31]
  always_ff @(posedge clk) begin
    if (pfb_fft_valid && pfb_fft_tag.half == HALF_LOW) begin
      low_s1 <= pfb_fft_points;
    end
    if (pfb_fft_valid && pfb_fft_tag.half == HALF_HIGH) begin
      high_s1 <= pfb_fft_points;
    end
  end

  // First stage, span 16, across the two halves
  always_ff @(posedge clk) begin
    if (formed_s1.valid) begin
      for (int unsigned index = 0; index < POINTS_PER_CYCLE; index++) begin
        sum_s2[index].re        <= low_s1[index].re + high_s1[index].re;
        sum_s2[index].im        <= low_s1[index].im + high_s1[index].im;
        difference_s2[index].re <= low_s1[index].re - high_s1[index].re;
        difference_s2[index].im <= low_s1[index].im - high_s1[index].im;
      end
    end
  end

  elb_tmr_reg_mon #(
      .WIDTH($bits(flow_t))
  ) u_first (
      .clk     (clk),
      .rst_n   (rst_n),
      .enable  (1'b1),
      .d       (formed_s1),
      .q       (first_s2),
      .disagree(first_disagree)
  );

  elb_chan_fft_rotate #(
      .SPAN(POINTS_PER_CYCLE)
  ) u_rotate1 (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (first_s2.valid),
      .in_points  (difference_s2),
      .in_tag     (difference_tag),
      .pass_valid (sums_s3.valid),
      .pass_points(sum_s2),
      .pass_tag   (sums_s3.tag),
      .out_valid  (half_valid_s5),
      .out_points (half_s5),
      .out_tag    (half_tag_s5),
      .disagree   (rotate_disagree)
  );

  // The sums wait in the first stage's register and enter the rotation's last register one
  // cycle ahead of the rotated differences. The next frame is formed two cycles after this
  // one at the soonest, so they are still there.
  elb_tmr_reg_mon #(
      .WIDTH($bits(flow_t))
  ) u_sums (
      .clk     (clk),
      .rst_n   (rst_n),
      .enable  (1'b1),
      .d       (first_s2),
      .q       (sums_s3),
      .disagree(sums_disagree)
  );

  assign difference_tag = '{
          half: 1'b1,
          frame: first_s2.tag.frame,
          history_ok: first_s2.tag.history_ok
      };

  // Spans 8 and 4 with their twiddles, then spans 2 and 1
  elb_chan_fft_butterfly #(
      .SPAN(8)
  ) u_butterfly2 (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (half_valid_s5),
      .in_points (half_s5),
      .in_tag    (half_tag_s5),
      .out_valid (butterfly2_valid),
      .out_points(butterfly2_points),
      .out_tag   (butterfly2_tag),
      .disagree  (butterfly2_disagree)
  );

  elb_chan_fft_rotate #(
      .SPAN(8)
  ) u_rotate2 (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (butterfly2_valid),
      .in_points  (butterfly2_points),
      .in_tag     (butterfly2_tag),
      .pass_valid (1'b0),
      .pass_points('0),
      .pass_tag   ('0),
      .out_valid  (rotate2_valid),
      .out_points (rotate2_points),
      .out_tag    (rotate2_tag),
      .disagree   (rotate2_disagree)
  );

  elb_chan_fft_butterfly #(
      .SPAN(4)
  ) u_butterfly3 (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (rotate2_valid),
      .in_points (rotate2_points),
      .in_tag    (rotate2_tag),
      .out_valid (butterfly3_valid),
      .out_points(butterfly3_points),
      .out_tag   (butterfly3_tag),
      .disagree  (butterfly3_disagree)
  );

  elb_chan_fft_rotate #(
      .SPAN(4)
  ) u_rotate3 (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (butterfly3_valid),
      .in_points  (butterfly3_points),
      .in_tag     (butterfly3_tag),
      .pass_valid (1'b0),
      .pass_points('0),
      .pass_tag   ('0),
      .out_valid  (rotate3_valid),
      .out_points (rotate3_points),
      .out_tag    (rotate3_tag),
      .disagree   (rotate3_disagree)
  );

  elb_chan_fft_last u_last (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rotate3_valid),
      .in_points(rotate3_points),
      .in_tag   (rotate3_tag),
      .out_valid(fft_post_valid),
      .out_bins (fft_post_bins),
      .out_tag  (fft_post_tag),
      .disagree (last_disagree)
  );

  assign fft_disagree = pending_disagree || formed_disagree || first_disagree || sums_disagree
      || rotate_disagree
      || butterfly2_disagree || rotate2_disagree || butterfly3_disagree || rotate3_disagree
      || last_disagree;

endmodule
