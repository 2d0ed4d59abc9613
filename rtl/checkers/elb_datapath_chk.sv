// Datapath invariants at the converter port, the store words and the corrected output
module elb_datapath_chk
  import elb_pkg::*;
#(
    parameter variant_e VARIANT = VARIANT_GOS
) (
    input logic                             clk,
    input logic        [               2:0] rst_n,
    input logic        [LANES*SAMPLE_W-1:0] adc_sample,
    input logic        [         LANES-1:0] adc_over_range,
    input logic                             adc_frame_sync,
    input gain_t       [       SUBADCS-1:0] store_gain,
    input offset_t     [       SUBADCS-1:0] store_offset,
    input skew_t       [       SUBADCS-1:0] store_skew,
    input logic                             clear_valid,
    input logic        [       SUBADCS-1:0] clear_mask,
    input logic        [       SUBADCS-1:0] over_range_sticky,
    input logic                             over_range_event,
    input out_beat_t                        out_beat,
    input beat_flags_t                      out_flags,
    input coef_set_t                        out_coef
);

  localparam int unsigned STAGES = (VARIANT == VARIANT_GOS) ? DP_STAGES_GOS : DP_STAGES_GO;

  // GOS reads one beat on either side of its own
  localparam int unsigned SPAN = (VARIANT == VARIANT_GOS) ? STAGES + 2 : STAGES;
  localparam int unsigned RUN_W = $clog2(SPAN + 2);
  localparam logic [RUN_W-1:0] RUN_FULL = RUN_W'(SPAN + 1);

  localparam logic [GAIN_DP_W-1:0] GAIN_DP_ONE = GAIN_DP_W'(1) << GAIN_DP_FRAC;

  logic                      active;
  coef_set_t                 port_coef;
  beat_flags_t               port_flags;
  logic        [SUBADCS-1:0] port_over_range_sub;
  logic                      inputs_known;
  logic        [  RUN_W-1:0] known_run_q;
  logic        [  RUN_W-1:0] settle_q;
  logic                      settled;
  logic                      port_beat_live;
  logic                      capture_live;
  logic                      out_identity;
  out_beat_t                 port_identity_beat;

  // Coefficient set a beat should carry, from the words at its sampling edge
  always_comb begin
    for (int sub = 0; sub < SUBADCS; sub++) begin
      port_coef.gain[sub]   = gain_dp_t'((33'(store_gain[sub]) + 33'd16) >> 5);
      port_coef.offset[sub] = store_offset[sub];
      port_coef.skew[sub]   = skew_dp_t'((33'(signed'(store_skew[sub])) + 33'sd8) >>> 4);
    end
  end

  assign port_flags.over_range = adc_over_range;
  assign port_flags.frame_sync = adc_frame_sync;

  always_comb begin
    port_over_range_sub = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      port_over_range_sub[lane%SUBADCS] |= adc_over_range[lane];
    end
  end

  // With identity coefficients every lane is x in 12.4
  always_comb begin
    out_identity = 1'b1;
    for (int sub = 0; sub < SUBADCS; sub++) begin
      out_identity &= (out_coef.gain[sub] == GAIN_DP_ONE) && (out_coef.offset[sub] == '0)
                    && (out_coef.skew[sub] == '0);
    end
    for (int lane = 0; lane < LANES; lane++) begin
      port_identity_beat[lane] = OUT_W'(signed'(adc_sample[lane*SAMPLE_W+:SAMPLE_W])) <<< OUT_FRAC;
    end
  end

  // Cycles with known inputs, and cycles since reset
  assign inputs_known = !$isunknown(
      {adc_sample, adc_over_range, adc_frame_sync, store_gain, store_offset, store_skew}
  );
  assign active = reset_vote(rst_n);
  assign settled = settle_q == RUN_FULL;

  // The port register holds a beat sampled in reset until the first edge out of reset, and
  // the capture shows the first beat taken one edge after that
  assign port_beat_live = settle_q != '0;
  assign capture_live = settle_q > RUN_W'(1);

  always_ff @(posedge clk) begin
    if (!active) begin
      known_run_q <= '0;
      settle_q    <= '0;
    end else begin
      if (!inputs_known) begin
        known_run_q <= '0;
      end else if (known_run_q != RUN_FULL) begin
        known_run_q <= known_run_q + RUN_W'(1);
      end
      if (!settled) begin
        settle_q <= settle_q + RUN_W'(1);
      end
    end
  end

  // Flags and coefficients leave with their beat
  a_flags_travel :
  assert property (@(posedge clk) disable iff (!active)
      known_run_q == RUN_FULL |-> out_flags == $past(
      port_flags, STAGES
  ))
  else $error("output flags are not those of the beat sampled %0d edges earlier", STAGES);

  a_coef_travel :
  assert property (@(posedge clk) disable iff (!active)
      known_run_q == RUN_FULL |-> out_coef == $past(
      port_coef, STAGES
  ))
  else $error("output coefficient set is not the one sampled with its beat");

  // Identity coefficients pass the input through
  a_identity :
  assert property (@(posedge clk) disable iff (!active)
      known_run_q == RUN_FULL && out_identity |-> out_beat == $past(
      port_identity_beat, STAGES
  ))
  else $error("identity coefficients changed a sample");

  // Known output once the pipeline holds known beats
  a_out_known :
  assert property (@(posedge clk) disable iff (!active) known_run_q == RUN_FULL |-> !$isunknown(
      {out_beat, out_flags, out_coef}
  ))
  else $error("datapath output has unknown bits");

  // Over-range event and capture, from the first beat sampled out of reset
  a_event_reset_beat :
  assert property (@(posedge clk) disable iff (!active) !port_beat_live |-> !over_range_event)
  else $error("over-range event from a beat sampled in reset");

  a_event :
  assert property (@(posedge clk) disable iff (!active)
      port_beat_live |-> over_range_event == |$past(
      adc_over_range
  ))
  else $error("over-range event does not match the registered beat");

  a_sticky_reset_beat :
  assert property (@(posedge clk) disable iff (!active) !capture_live |-> over_range_sticky == '0)
  else $error("over-range capture set by a beat sampled in reset");

  for (genvar sub = 0; sub < SUBADCS; sub++) begin : g_sub
    a_sticky_set :
    assert property (@(posedge clk) disable iff (!active) capture_live && $past(
        port_over_range_sub[sub], 2
    ) |-> over_range_sticky[sub])
    else $error("over-range capture %0d missed a set", sub);

    a_sticky_clear :
    assert property (@(posedge clk) disable iff (!active) capture_live && $past(
        clear_valid && clear_mask[sub]
    ) && !$past(
        port_over_range_sub[sub], 2
    ) |-> !over_range_sticky[sub])
    else $error("over-range capture %0d missed a clear", sub);

    a_sticky_hold :
    assert property (@(posedge clk) disable iff (!active) capture_live && !$past(
        clear_valid && clear_mask[sub]
    ) && !$past(
        port_over_range_sub[sub], 2
    ) |-> over_range_sticky[sub] == $past(
        over_range_sticky[sub]
    ))
    else $error("over-range capture %0d changed without a cause", sub);
  end

endmodule
