// Channelizer filter invariants, bound to every elb_chan_pfb
module elb_chan_pfb_chk
  import elb_chan_pkg::*;
#(
    parameter int unsigned PASS_BRANCHES = BRANCHES / BEATS_PER_FRAME,
    parameter int unsigned HISTORY_SLOTS = HISTORY_BEATS,
    parameter int unsigned MULTIPLIERS   = PASS_BRANCHES * TAPS_PER_BRANCH
) (
    input logic                                              clk,
    input logic       [                     2:0]             rst_n,
    input logic                                              ingress_pfb_beat_valid,
    input logic       [              BEAT_W-1:0]             ingress_pfb_beat_data,
    input logic                                              ingress_pfb_beat_half,
    input logic                                              ingress_pfb_compute_valid,
    input frame_tag_t                                        ingress_pfb_compute_tag,
    input logic                                              pfb_fft_valid,
    input cdata_t     [    POINTS_PER_CYCLE-1:0]             pfb_fft_points,
    input frame_tag_t                                        pfb_fft_tag,
    input logic                                              pfb_disagree,
    input logic       [MULTIPLIERS*SAMPLE_W-1:0]             select_second_q,
    input logic       [MULTIPLIERS*SAMPLE_W-1:0]             select_first_q,
    input logic       [       HISTORY_SLOTS-1:0][BEAT_W-1:0] history_q
);

  localparam int unsigned PASS_CYCLES = 3;

  logic active;

  assign active = (rst_n[0] && rst_n[1]) || (rst_n[0] && rst_n[2]) || (rst_n[1] && rst_n[2]);

  // The history moves on accepted beats only
  a_history_on_beats :
  assert property (@(posedge clk) disable iff (!active) !ingress_pfb_beat_valid |=> $stable(
      history_q
  ));

  a_history_takes_beat :
  assert property (@(posedge clk) disable iff (!active)
      ingress_pfb_beat_valid |=> history_q[0] == $past(
      ingress_pfb_beat_data
  ));

  // Only the sample of the used coefficient is loaded
  a_select_zeroes_unused :
  assert property (@(posedge clk) disable iff (!active) ingress_pfb_beat_valid |=> $past(
      ingress_pfb_beat_half
  ) ? (select_first_q == '0) : (select_second_q == '0));

  a_select_holds_pass_half :
  assert property (@(posedge clk) disable iff (!active)
      ingress_pfb_compute_valid |-> ingress_pfb_compute_tag.half ? (select_first_q == '0)
                                                                 : (select_second_q == '0));

  // Every pass leaves a fixed number of cycles after its request, with its tag
  a_pass_leaves :
  assert property (@(posedge clk) disable iff (!active)
      ingress_pfb_compute_valid |-> ##PASS_CYCLES pfb_fft_valid);

  a_pass_was_requested :
  assert property (@(posedge clk) disable iff (!active) pfb_fft_valid |-> $past(
      ingress_pfb_compute_valid, PASS_CYCLES
  ));

  a_tag_carried :
  assert property (@(posedge clk) disable iff (!active) pfb_fft_valid |-> pfb_fft_tag == $past(
      ingress_pfb_compute_tag, PASS_CYCLES
  ));

  a_known_control :
  assert property (@(posedge clk) disable iff (!active) !$isunknown({pfb_fft_valid, pfb_disagree}));

  a_known_tag :
  assert property (@(posedge clk) disable iff (!active) pfb_fft_valid |-> !$isunknown(pfb_fft_tag));

  // A frame whose whole history came after the anchor holds no unknown sample
  a_known_points :
  assert property (@(posedge clk) disable iff (!active)
      pfb_fft_valid && pfb_fft_tag.history_ok |-> !$isunknown(
      pfb_fft_points
  ));

  c_pass_with_history :
  cover property (@(posedge clk) disable iff (!active) pfb_fft_valid && pfb_fft_tag.history_ok);

endmodule
