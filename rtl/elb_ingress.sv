// Converter port ingress
//
// We register the sample port, its over-range bits and the frame-sync flag once per
// converter clock, which makes this register the first stage of the datapath. The
// over-range bits are also folded per sub-converter, captured in sticky bits that the
// register bridge clears by write-one-to-clear, and turned into one event per beat for
// the alarm.
module elb_ingress
  import elb_pkg::*;
(
    input  logic                             clk,
    input  logic        [               2:0] rst_n,
    input  logic        [LANES*SAMPLE_W-1:0] adc_sample,
    input  logic        [         LANES-1:0] adc_over_range,
    input  logic                             adc_frame_sync,
    input  logic                             bridge_ingress_clear_valid,
    input  logic        [       SUBADCS-1:0] bridge_ingress_clear_mask,
    output raw_beat_t                        ingress_og_beat_s1,
    output beat_flags_t                      ingress_og_flags_s1,
    output logic        [       SUBADCS-1:0] ingress_status_over_range,
    output logic                             ingress_alarm_over_range
);

  raw_beat_t                 beat_s1;
  beat_flags_t               flags_s1;
  logic                      settled_q;
  logic        [  LANES-1:0] over_range_s1;
  logic        [SUBADCS-1:0] over_range_sub_s1;
  logic        [SUBADCS-1:0] sticky_clear;
  logic        [SUBADCS-1:0] sticky_d;
  logic                      sticky_en;
  logic        [SUBADCS-1:0] sticky_q;

  // Port register
  always_ff @(posedge clk) begin
    beat_s1             <= raw_beat_t'(adc_sample);
    flags_s1.over_range <= adc_over_range;
    flags_s1.frame_sync <= adc_frame_sync;
  end

  // The port register has no reset, so up to the first edge out of reset it holds a beat
  // sampled while the domain was in reset. The settled flag rises on that edge, and the
  // capture and the alarm event take the over-range bits only once it is up. The stages
  // downstream keep their own settle counts for the flags that travel with the beat.
  elb_tmr_reg #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_settled (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(!settled_q),
      .d     (1'b1),
      .q     (settled_q)
  );

  assign over_range_s1 = settled_q ? flags_s1.over_range : '0;

  // Over-range per sub-converter
  always_comb begin
    over_range_sub_s1 = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      over_range_sub_s1[lane%SUBADCS] = over_range_sub_s1[lane%SUBADCS] | over_range_s1[lane];
    end
  end

  // Sticky capture, a set wins over a clear of the same bit
  assign sticky_clear = bridge_ingress_clear_valid ? bridge_ingress_clear_mask : '0;
  assign sticky_d     = (sticky_q & ~sticky_clear) | over_range_sub_s1;
  assign sticky_en    = bridge_ingress_clear_valid | (|over_range_sub_s1);

  elb_tmr_reg #(
      .WIDTH      (SUBADCS),
      .RESET_VALUE('0)
  ) u_sticky (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(sticky_en),
      .d     (sticky_d),
      .q     (sticky_q)
  );

  assign ingress_og_beat_s1        = beat_s1;
  assign ingress_og_flags_s1       = flags_s1;
  assign ingress_status_over_range = sticky_q;
  assign ingress_alarm_over_range  = |over_range_s1;

endmodule
