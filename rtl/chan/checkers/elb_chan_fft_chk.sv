// Frame order, drain time and value range of elb_chan_fft
module elb_chan_fft_chk
  import elb_chan_pkg::*;
#(
    parameter int unsigned LATENCY = 14
) (
    input logic                              clk,
    input logic       [                 2:0] rst_n,
    input logic                              pfb_fft_valid,
    input frame_tag_t                        pfb_fft_tag,
    input logic                              pending_valid,
    input frame_tag_t                        pending_tag,
    input logic                              pair,
    input logic                              formed_valid,
    input cdata_t     [POINTS_PER_CYCLE-1:0] low,
    input cdata_t     [POINTS_PER_CYCLE-1:0] high,
    input logic                              fft_post_valid,
    input frame_tag_t                        fft_post_tag
);

  typedef logic signed [DATA_W:0] wide_t;

  function automatic bit fits(wide_t value);
    return value[DATA_W] == value[DATA_W-1];
  endfunction

  function automatic bit first_stage_fits(cdata_t [POINTS_PER_CYCLE-1:0] low_points,
                                          cdata_t [POINTS_PER_CYCLE-1:0] high_points);
    for (int unsigned index = 0; index < POINTS_PER_CYCLE; index++) begin
      if (!fits(
              wide_t'(low_points[index].re) + wide_t'(high_points[index].re)
          ) || !fits(
              wide_t'(low_points[index].im) + wide_t'(high_points[index].im)
          ) || !fits(
              wide_t'(low_points[index].re) - wide_t'(high_points[index].re)
          ) || !fits(
              wide_t'(low_points[index].im) - wide_t'(high_points[index].im)
          )) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // A frame is formed at most every other cycle, so the shared pipeline never takes two
  // halves at once
  a_frames_apart :
  assert property (@(posedge clk) disable iff (!rst_n[0]) pair |=> !pair);

  // Every formed frame leaves as part 0 and then part 1 a fixed time later, with its tag
  a_drain :
  assert property (@(posedge clk) disable iff (!rst_n[0])
    pair |-> ##LATENCY (fft_post_valid && !fft_post_tag.half
        && fft_post_tag.frame == $past(
      pfb_fft_tag.frame, LATENCY
  ) && fft_post_tag.history_ok == $past(
      pfb_fft_tag.history_ok, LATENCY
  )) ##1 (fft_post_valid && fft_post_tag.half && $stable(
      fft_post_tag.frame
  ) && $stable(
      fft_post_tag.history_ok
  )));

  // Nothing leaves that was not formed
  a_no_extra_part0 :
  assert property (@(posedge clk) disable iff (!rst_n[0])
    fft_post_valid && !fft_post_tag.half |-> $past(
      pair, LATENCY
  ));

  a_no_extra_part1 :
  assert property (@(posedge clk) disable iff (!rst_n[0])
    fft_post_valid && fft_post_tag.half |-> $past(
      fft_post_valid && !fft_post_tag.half
  ));

  // The first stage stays within the data width. Frames formed from a history that was never
  // filled after reset carry unknown values in simulation, which are no wrap.
  a_first_stage_range :
  assert property (@(posedge clk) disable iff (!rst_n[0]) formed_valid && !$isunknown(
      {low, high}
  ) |-> first_stage_fits(
      low, high
  ));

  // The two halves of one frame carry the same history_ok, so no frame of the filter is
  // dropped for a mismatch
  a_halves_agree :
  assert property (@(posedge clk) disable iff (!rst_n[0])
      pfb_fft_valid && pending_valid && pfb_fft_tag.half != pending_tag.half
      && pfb_fft_tag.frame == pending_tag.frame |-> pfb_fft_tag.history_ok == pending_tag.history_ok);

  // A half that takes the place of a waiting half
  c_replaced_half :
  cover property (@(posedge clk) disable iff (!rst_n[0]) pfb_fft_valid && pending_valid && !pair);

endmodule
