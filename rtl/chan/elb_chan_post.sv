// Real split, orientation, channel gains and set order of the channelizer
//
// Bins c and 32 - c have the same parity, so part 0 of a frame (even bins) gives the even
// channels and part 1 the odd ones. Pair unit k serves channel 2k + part and its mirror
// 32 - (2k + part), which share one set of twiddle products; each rounds its own sign of
// the imaginary sum so that both stay exact. After the gains, the even channels wait one
// cycle for the odd ones, and each port gets its two sets of eight channels in order.
module elb_chan_post
  import elb_chan_pkg::*;
  import elb_chan_table_pkg::*;
(
    input  logic                                                   clk,
    input  logic        [                     2:0]                 rst_n,
    input  logic                                                   fft_post_valid,
    input  cdata_t      [    POINTS_PER_CYCLE-1:0]                 fft_post_bins,
    input  frame_tag_t                                             fft_post_tag,
    input  logic        [            CHANNELS-1:0][    GAIN_W-1:0] regs_post_gain,
    input  logic        [            CHANNELS-1:0]                 regs_post_mask,
    output logic                                                   post_corner_valid,
    output out_sample_t [               PORTS-1:0][SET_CHANNELS-1:0] post_corner_samples,
    output set_tag_t    [               PORTS-1:0]                 post_corner_tag,
    output logic        [$clog2(POINTS_PER_CYCLE+1)-1:0]           post_regs_saturations,
    output logic                                                   post_disagree
);

  localparam int unsigned PAIRS = POINTS_PER_CYCLE / 2;
  localparam int unsigned MIRROR_LANE = PAIRS;
  localparam int unsigned CENTRE_BIN = POINTS_PER_CYCLE / 2;
  localparam int unsigned HELD_ODD_FIRST = SET_CHANNELS / 2;
  localparam int unsigned SATURATION_COUNT_W = $clog2(POINTS_PER_CYCLE + 1);

  // Twiddle products of the split and the gain products
  localparam int unsigned SPLIT_PRODUCT_W = SPLIT_W + TWIDDLE_W + 1;
  localparam int unsigned GAIN_PRODUCT_W = SPLIT_W + GAIN_W + 1;
  localparam int unsigned ROUNDED_W = GAIN_PRODUCT_W - OUT_SHIFT;

  typedef logic signed [SPLIT_PRODUCT_W-1:0] split_product_t;
  typedef logic signed [GAIN_PRODUCT_W-1:0] gain_product_t;
  typedef logic signed [ROUNDED_W-1:0] rounded_t;
  typedef logic signed [OUT_W-1:0] out_t;

  localparam split_product_t SPLIT_ROUND = split_product_t'(1) <<< (TWIDDLE_FRAC - 1);
  localparam gain_product_t GAIN_ROUND = gain_product_t'(1) <<< (OUT_SHIFT - 1);
  localparam rounded_t OUT_MAX = rounded_t'(2 ** (OUT_W - 1) - 1);
  localparam rounded_t OUT_MIN = -OUT_MAX - rounded_t'(1);

  typedef struct packed {
    logic       valid;
    frame_tag_t tag;
  } flow_t;

  typedef struct packed {
    logic                           valid;
    logic                           set;
    logic [FRAME_W-1:0]             frame;
    logic                           history_ok;
  } set_flow_t;

  typedef struct packed {
    logic [CHANNELS-1:0]             mask;
    logic [CHANNELS-1:0][GAIN_W-1:0] gain;
  } shadow_t;

  localparam shadow_t SHADOW_RESET = '{mask: '1, gain: {CHANNELS{GAIN_ONE}}};

  // Channel of a lane in each part: lanes 0..7 carry channel 2k + part, lanes 8..15 the
  // mirror 32 - (2k + part), except that lane 8 carries channel 16 in part 0
  function automatic int unsigned lane_channel(int unsigned part, int unsigned lane);
    int unsigned pair;
    if (lane < PAIRS) begin
      return 2 * lane + part;
    end
    pair = lane - PAIRS;
    if (part == 0 && pair == 0) begin
      return CHANNELS / 2;
    end
    return CHANNELS - 2 * pair - part;
  endfunction

  // Lane that carries a channel, in the part of the channel's parity
  function automatic int unsigned channel_lane(int unsigned channel);
    if (channel < CHANNELS / 2) begin
      return channel / 2;
    end
    if (channel == CHANNELS / 2) begin
      return MIRROR_LANE;
    end
    return PAIRS + (CHANNELS - channel) / 2;
  endfunction

  flow_t                                   flow_d;
  flow_t                                   flow_s1;
  flow_t                                   flow_s2;
  flow_t                                   flow_s3;
  flow_t                                   flow_s4;
  flow_t                                   flow_s5;
  set_flow_t                               set_flow_d;
  set_flow_t                               set_flow_s6;
  shadow_t                                 shadow_d;
  shadow_t                                 shadow_q;
  logic                                    shadow_load;
  logic                                    second_set;
  logic      [                  6:0]       stage_disagree;

  csplit_t   [             PAIRS-1:0]      sum_s1;
  csplit_t   [             PAIRS-1:0]      difference_s1;
  csplit_t                                 centre_s1;
  csplit_t   [             PAIRS-1:0]      sum_s2;
  split_product_t [          PAIRS-1:0]    product_re_s2;
  split_product_t [          PAIRS-1:0]    product_im_s2;
  csplit_t                                 centre_s2;
  split_t    [  POINTS_PER_CYCLE-1:0]      i_d;
  split_t    [  POINTS_PER_CYCLE-1:0]      q_d;
  split_t    [  POINTS_PER_CYCLE-1:0]      i_s3;
  split_t    [  POINTS_PER_CYCLE-1:0]      q_s3;
  logic      [  POINTS_PER_CYCLE-1:0][GAIN_W-1:0] lane_gain;
  logic      [  POINTS_PER_CYCLE-1:0]      lane_counted;
  gain_product_t [POINTS_PER_CYCLE-1:0]    product_i_s4;
  gain_product_t [POINTS_PER_CYCLE-1:0]    product_q_s4;
  logic      [  POINTS_PER_CYCLE-1:0]      counted_s4;
  out_sample_t [POINTS_PER_CYCLE-1:0]      sample_d;
  logic      [  POINTS_PER_CYCLE-1:0]      saturated;
  logic      [           SATURATION_COUNT_W-1:0]      count_d;
  out_sample_t [POINTS_PER_CYCLE-1:0]      sample_s5;
  logic      [           SATURATION_COUNT_W-1:0]      count_s5;
  out_sample_t [POINTS_PER_CYCLE-1:0]      even_s6;
  out_sample_t [SET_CHANNELS-1:0]          odd_s6;
  out_sample_t [PORTS-1:0][SET_CHANNELS-1:0] set_d;
  out_sample_t [PORTS-1:0][SET_CHANNELS-1:0] set_s6;

  // Stage 1: pair sums and differences, A + conj(B) and A - conj(B)
  for (genvar pair = 0; pair < PAIRS; pair++) begin : g_pair_in
    cdata_t own;
    cdata_t mirror;

    assign own = fft_post_bins[pair];
    assign mirror = fft_post_tag.half ? fft_post_bins[POINTS_PER_CYCLE-1-pair]
                                      : fft_post_bins[(POINTS_PER_CYCLE-pair)%POINTS_PER_CYCLE];

    always_ff @(posedge clk) begin
      if (fft_post_valid) begin
        sum_s1[pair].re        <= split_t'(own.re) + split_t'(mirror.re);
        sum_s1[pair].im        <= split_t'(own.im) - split_t'(mirror.im);
        difference_s1[pair].re <= split_t'(own.re) - split_t'(mirror.re);
        difference_s1[pair].im <= split_t'(own.im) + split_t'(mirror.im);
      end
    end
  end

  // Channel 16 is its own mirror with the twiddle -j, which leaves 2 conj(Z[16])
  always_ff @(posedge clk) begin
    if (fft_post_valid) begin
      centre_s1.re <= split_t'(fft_post_bins[CENTRE_BIN].re) <<< 1;
      centre_s1.im <= -(split_t'(fft_post_bins[CENTRE_BIN].im) <<< 1);
    end
  end

  // Stage 2: twiddle products with W64 of the pair's channel in this part
  for (genvar pair = 0; pair < PAIRS; pair++) begin : g_pair_product
    localparam split_product_t EVEN_COS = split_product_t'(W64_COS[2*pair]);
    localparam split_product_t EVEN_SIN = split_product_t'(W64_SIN[2*pair]);
    localparam split_product_t ODD_COS = split_product_t'(W64_COS[2*pair+1]);
    localparam split_product_t ODD_SIN = split_product_t'(W64_SIN[2*pair+1]);

    split_product_t twiddle_cos;
    split_product_t twiddle_sin;

    assign twiddle_cos = flow_s1.tag.half ? ODD_COS : EVEN_COS;
    assign twiddle_sin = flow_s1.tag.half ? ODD_SIN : EVEN_SIN;

    always_ff @(posedge clk) begin
      if (flow_s1.valid) begin
        product_re_s2[pair] <= split_product_t'(difference_s1[pair].re) * twiddle_cos
            - split_product_t'(difference_s1[pair].im) * twiddle_sin;
        product_im_s2[pair] <= split_product_t'(difference_s1[pair].re) * twiddle_sin
            + split_product_t'(difference_s1[pair].im) * twiddle_cos;
        sum_s2[pair] <= sum_s1[pair];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (flow_s1.valid) begin
      centre_s2 <= centre_s1;
    end
  end

  // Stage 3: 2 X = (E.re + T.im, E.im - T.re), then I = Re, Q = -Im, and the commutator
  // sign on odd channels of odd frames. The mirror channel rounds -T.im itself, since
  // round half up is not symmetric.
  always_comb begin
    logic flip;
    flip = flow_s2.tag.half && flow_s2.tag.frame[0];
    for (int unsigned pair = 0; pair < PAIRS; pair++) begin
      split_t turned_re;
      split_t turned_im;
      split_t turned_im_mirror;
      turned_re = split_t'((product_re_s2[pair] + SPLIT_ROUND) >>> TWIDDLE_FRAC);
      turned_im = split_t'((product_im_s2[pair] + SPLIT_ROUND) >>> TWIDDLE_FRAC);
      turned_im_mirror = split_t'((SPLIT_ROUND - product_im_s2[pair]) >>> TWIDDLE_FRAC);
      i_d[pair] = sum_s2[pair].re + turned_im;
      q_d[pair] = turned_re - sum_s2[pair].im;
      i_d[PAIRS+pair] = sum_s2[pair].re + turned_im_mirror;
      q_d[PAIRS+pair] = sum_s2[pair].im + turned_re;
    end
    if (!flow_s2.tag.half) begin
      i_d[MIRROR_LANE] = centre_s2.re;
      q_d[MIRROR_LANE] = -centre_s2.im;
    end
    if (flip) begin
      for (int unsigned lane = 0; lane < POINTS_PER_CYCLE; lane++) begin
        i_d[lane] = -i_d[lane];
        q_d[lane] = -q_d[lane];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (flow_s2.valid) begin
      i_s3 <= i_d;
      q_s3 <= q_d;
    end
  end

  // Gain and mask shadow, loaded as part 0 of frame 0 enters stage 3, so that the gain
  // stage sees the new group's values with its first lanes and the last frame of the
  // group before still used the old ones
  assign shadow_d = '{mask: regs_post_mask, gain: regs_post_gain};
  assign shadow_load = flow_s2.valid && !flow_s2.tag.half && flow_s2.tag.frame == '0;

  elb_tmr_reg_mon #(
      .WIDTH      ($bits(shadow_t)),
      .RESET_VALUE(SHADOW_RESET)
  ) u_shadow (
      .clk     (clk),
      .rst_n   (rst_n),
      .enable  (shadow_load),
      .d       (shadow_d),
      .q       (shadow_q),
      .disagree(stage_disagree[5])
  );

  // Stage 4: gain products
  for (genvar lane = 0; lane < POINTS_PER_CYCLE; lane++) begin : g_lane_gain
    localparam int unsigned EVEN_CHANNEL = lane_channel(0, lane);
    localparam int unsigned ODD_CHANNEL = lane_channel(1, lane);

    assign lane_gain[lane] = flow_s3.tag.half ? shadow_q.gain[ODD_CHANNEL]
                                              : shadow_q.gain[EVEN_CHANNEL];
    assign lane_counted[lane] = flow_s3.tag.history_ok
        && (flow_s3.tag.half ? shadow_q.mask[ODD_CHANNEL] : shadow_q.mask[EVEN_CHANNEL]);

    always_ff @(posedge clk) begin
      if (flow_s3.valid) begin
        product_i_s4[lane] <= gain_product_t'(i_s3[lane]) * gain_product_t'({1'b0, lane_gain[lane]});
        product_q_s4[lane] <= gain_product_t'(q_s3[lane]) * gain_product_t'({1'b0, lane_gain[lane]});
        counted_s4[lane]   <= lane_counted[lane];
      end
    end
  end

  // Stage 5: round half up, saturate and count
  always_comb begin
    count_d = '0;
    for (int unsigned lane = 0; lane < POINTS_PER_CYCLE; lane++) begin
      rounded_t rounded_i;
      rounded_t rounded_q;
      logic     saturated_i;
      logic     saturated_q;
      rounded_i = rounded_t'((product_i_s4[lane] + GAIN_ROUND) >>> OUT_SHIFT);
      rounded_q = rounded_t'((product_q_s4[lane] + GAIN_ROUND) >>> OUT_SHIFT);
      saturated_i = rounded_i > OUT_MAX || rounded_i < OUT_MIN;
      saturated_q = rounded_q > OUT_MAX || rounded_q < OUT_MIN;
      sample_d[lane].i = saturated_i ? (rounded_i[ROUNDED_W-1] ? out_t'(OUT_MIN) : out_t'(OUT_MAX))
                                     : out_t'(rounded_i);
      sample_d[lane].q = saturated_q ? (rounded_q[ROUNDED_W-1] ? out_t'(OUT_MIN) : out_t'(OUT_MAX))
                                     : out_t'(rounded_q);
      saturated[lane] = saturated_i || saturated_q;
      count_d = count_d + SATURATION_COUNT_W'(saturated[lane] && counted_s4[lane]);
    end
  end

  always_ff @(posedge clk) begin
    if (flow_s4.valid) begin
      sample_s5 <= sample_d;
      count_s5  <= count_d;
    end
  end

  assign post_regs_saturations = flow_s5.valid ? count_s5 : '0;

  // Stage 6: even channels wait for the odd ones; set 0 goes out with part 1, set 1 in
  // the next cycle from the held lanes
  assign second_set = set_flow_s6.valid && !set_flow_s6.set;

  always_comb begin
    for (int unsigned port = 0; port < PORTS; port++) begin
      for (int unsigned index = 0; index < SET_CHANNELS; index++) begin
        int unsigned channel;
        int unsigned lane;
        channel = port * PORT_CHANNELS + (second_set ? SET_CHANNELS : 0) + index;
        lane = channel_lane(channel);
        if (channel % 2 == 0) begin
          set_d[port][index] = even_s6[lane];
        end else if (second_set) begin
          set_d[port][index] = odd_s6[lane-HELD_ODD_FIRST];
        end else begin
          set_d[port][index] = sample_s5[lane];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (flow_s5.valid && !flow_s5.tag.half) begin
      even_s6 <= sample_s5;
    end
    if (flow_s5.valid && flow_s5.tag.half) begin
      odd_s6 <= sample_s5[HELD_ODD_FIRST+:SET_CHANNELS];
    end
    if (set_flow_d.valid) begin
      set_s6 <= set_d;
    end
  end

  always_comb begin
    set_flow_d = '0;
    if (flow_s5.valid && flow_s5.tag.half) begin
      set_flow_d = '{valid: 1'b1, set: 1'b0, frame: flow_s5.tag.frame,
                     history_ok: flow_s5.tag.history_ok};
    end else if (second_set) begin
      set_flow_d = set_flow_s6;
      set_flow_d.set = 1'b1;
    end
  end

  elb_tmr_reg_mon #(
      .WIDTH($bits(set_flow_t))
  ) u_set_flow (
      .clk     (clk),
      .rst_n   (rst_n),
      .enable  (1'b1),
      .d       (set_flow_d),
      .q       (set_flow_s6),
      .disagree(stage_disagree[6])
  );

  // Valid and tag of stages 1 to 5
  assign flow_d = fft_post_valid ? '{valid: 1'b1, tag: fft_post_tag} : '0;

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
      .d       (flow_s2),
      .q       (flow_s3),
      .disagree(stage_disagree[2])
  );

  elb_tmr_reg_mon #(
      .WIDTH($bits(flow_t))
  ) u_flow4 (
      .clk     (clk),
      .rst_n   (rst_n),
      .enable  (1'b1),
      .d       (flow_s3),
      .q       (flow_s4),
      .disagree(stage_disagree[3])
  );

  elb_tmr_reg_mon #(
      .WIDTH($bits(flow_t))
  ) u_flow5 (
      .clk     (clk),
      .rst_n   (rst_n),
      .enable  (1'b1),
      .d       (flow_s4),
      .q       (flow_s5),
      .disagree(stage_disagree[4])
  );

  // Outputs
  assign post_corner_valid = set_flow_s6.valid;
  assign post_corner_samples = set_s6;

  for (genvar port = 0; port < PORTS; port++) begin : g_port_tag
    assign post_corner_tag[port] = '{set: set_flow_s6.set, frame: set_flow_s6.frame,
                                     history_ok: set_flow_s6.history_ok,
                                     mask: shadow_q.mask[port*PORT_CHANNELS+:PORT_CHANNELS]};
  end

  assign post_disagree = |stage_disagree;

endmodule
