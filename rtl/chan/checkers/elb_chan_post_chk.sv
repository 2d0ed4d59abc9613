// Part and set order, drain time, shadow and value range of elb_chan_post
module elb_chan_post_chk
  import elb_chan_pkg::*;
#(
    parameter int unsigned LATENCY = 12,
    parameter int unsigned PAIRS   = 8
) (
    input logic                                        clk,
    input logic       [                           2:0] rst_n,
    input logic                                        fft_post_valid,
    input frame_tag_t                                  fft_post_tag,
    input logic                                        post_corner_valid,
    input set_tag_t   [                     PORTS-1:0] post_corner_tag,
    input logic       [$clog2(POINTS_PER_CYCLE+1)-1:0] post_regs_saturations,
    input logic                                        split_valid,
    input logic                                        split_flip,
    input csplit_t    [                     PAIRS-1:0] sum,
    input split_t     [                     PAIRS-1:0] turned_re,
    input split_t     [                     PAIRS-1:0] turned_im,
    input split_t     [                     PAIRS-1:0] turned_im_mirror,
    input logic                                        shadow_load,
    input logic       [       CHANNELS*(GAIN_W+1)-1:0] shadow
);

  typedef logic signed [SPLIT_W+1:0] wide_t;

  function automatic bit fits(wide_t value);
    return value <= wide_t'(2 ** (SPLIT_W - 1) - 1) && value >= -wide_t'(2 ** (SPLIT_W - 1));
  endfunction

  // Both signs of 2 X of every pair and its mirror stay within the split width
  function automatic bit split_fits(csplit_t [PAIRS-1:0] sums, split_t [PAIRS-1:0] turned_real,
                                    split_t [PAIRS-1:0] turned_imag,
                                    split_t [PAIRS-1:0] turned_mirror);
    for (int unsigned pair = 0; pair < PAIRS; pair++) begin
      wide_t values[4];
      values[0] = wide_t'(sums[pair].re) + wide_t'(turned_imag[pair]);
      values[1] = wide_t'(turned_real[pair]) - wide_t'(sums[pair].im);
      values[2] = wide_t'(sums[pair].re) - wide_t'(turned_mirror[pair]);
      values[3] = wide_t'(sums[pair].im) + wide_t'(turned_real[pair]);
      foreach (values[index]) begin
        if (!fits(values[index]) || !fits(-values[index])) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  // Parts arrive in order
  a_parts_in_order :
  assert property (@(posedge clk) disable iff (!rst_n[0])
    fft_post_valid && fft_post_tag.half |-> $past(
      fft_post_valid && !fft_post_tag.half
  ) && fft_post_tag.frame == $past(
      fft_post_tag.frame
  ));

  // Every frame leaves as set 0 and set 1 a fixed time after its part 0 came in
  a_drain :
  assert property (@(posedge clk) disable iff (!rst_n[0])
    fft_post_valid && !fft_post_tag.half |-> ##LATENCY (post_corner_valid && !post_corner_tag[0].set
        && post_corner_tag[0].frame == $past(
      fft_post_tag.frame, LATENCY
  ) && post_corner_tag[0].history_ok == $past(
      fft_post_tag.history_ok, LATENCY
  )) ##1 (post_corner_valid && post_corner_tag[0].set && $stable(
      post_corner_tag[0].frame
  )));

  a_no_extra_set0 :
  assert property (@(posedge clk) disable iff (!rst_n[0])
    post_corner_valid && !post_corner_tag[0].set |-> $past(
      fft_post_valid && !fft_post_tag.half, LATENCY
  ));

  a_no_extra_set1 :
  assert property (@(posedge clk) disable iff (!rst_n[0])
    post_corner_valid && post_corner_tag[0].set |-> $past(
      post_corner_valid && !post_corner_tag[0].set
  ));

  // Both ports get the same set, frame and validity
  a_ports_together :
  assert property (@(posedge clk) disable iff (!rst_n[0])
    post_corner_valid |-> post_corner_tag[0].set == post_corner_tag[1].set
      && post_corner_tag[0].frame == post_corner_tag[1].frame
      && post_corner_tag[0].history_ok == post_corner_tag[1].history_ok);

  // The gains and mask change only at a group's first frame
  a_shadow_held :
  assert property (@(posedge clk) disable iff (!rst_n[0]) !shadow_load |=> $stable(shadow));

  a_saturation_count :
  assert property (@(posedge clk) disable iff (!rst_n[0]) post_regs_saturations <= POINTS_PER_CYCLE);

  // The split outputs stay within their width, with either commutator sign. Unknown values
  // come only from a history never filled after reset, and are no wrap.
  a_split_range :
  assert property (@(posedge clk) disable iff (!rst_n[0]) split_valid && !$isunknown(
      {sum, turned_re, turned_im, turned_im_mirror}
  ) |-> split_fits(
      sum, turned_re, turned_im, turned_im_mirror
  ));

  c_flip :
  cover property (@(posedge clk) disable iff (!rst_n[0]) split_valid && split_flip);

endmodule
