// Real split, orientation, channel gains and set order of the channelizer
//
// Bins c and 32 - c have the same parity, so part 0 of a frame (even bins) gives the even
// channels and part 1 the odd ones. Pair unit k serves channel 2k + part and its mirror
// 32 - (2k + part), which share one set of twiddle products; the mirror takes its own
// rounding of the imaginary sum so that both stay exact. After the gains, the even channels
// wait one cycle for the odd ones, and each port gets its two sets of eight channels.
module elb_chan_post
  import elb_chan_pkg::*;
  import elb_chan_table_pkg::*;
(
    input  logic                                                           clk,
    input  logic        [                           2:0]                   rst_n,
    input  logic                                                           fft_post_valid,
    input  cdata_t      [          POINTS_PER_CYCLE-1:0]                   fft_post_bins,
    input  frame_tag_t                                                     fft_post_tag,
    input  logic        [                  CHANNELS-1:0][      GAIN_W-1:0] regs_post_gain,
    input  logic        [                  CHANNELS-1:0]                   regs_post_mask,
    output logic                                                           post_corner_valid,
    output out_sample_t [                     PORTS-1:0][SET_CHANNELS-1:0] post_corner_samples,
    output set_tag_t    [                     PORTS-1:0]                   post_corner_tag,
    output logic        [$clog2(POINTS_PER_CYCLE+1)-1:0]                   post_regs_saturations,
    output logic                                                           post_disagree
);

  localparam int unsigned PAIRS = POINTS_PER_CYCLE / 2;
  localparam int unsigned CENTRE_LANE = PAIRS;
  localparam int unsigned CENTRE_BIN = POINTS_PER_CYCLE / 2;
  localparam int unsigned HELD_ODD_FIRST = SET_CHANNELS / 2;
  localparam int unsigned SATURATION_COUNT_W = $clog2(POINTS_PER_CYCLE + 1);

  // Pipeline stages, each with its valid and tag: 1 bin pairs, 2 sums and differences,
  // 3 to 5 twiddle products, 6 split output, 7 to 9 gain products, 10 saturation
  localparam int unsigned STAGE_PAIRS = 1;
  localparam int unsigned STAGE_SPLIT_IN = 2;
  localparam int unsigned STAGE_TWIDDLE = 5;
  localparam int unsigned STAGE_SPLIT = 6;
  localparam int unsigned STAGE_GAIN = 9;
  localparam int unsigned STAGE_SATURATION = 10;
  localparam int unsigned STAGES = STAGE_SATURATION;

  // Rounding of the twiddle and gain products, each split at the middle of the sample
  localparam int unsigned SPLIT_LOW_W = SPLIT_W / 2;
  localparam int unsigned ROUNDED_W = SPLIT_W + GAIN_W + 1 - OUT_SHIFT;

  typedef logic signed [TWIDDLE_W-1:0] twiddle_t;
  typedef logic signed [ROUNDED_W-1:0] rounded_t;
  typedef logic signed [OUT_W-1:0] out_t;

  localparam rounded_t OUT_MAX = rounded_t'(2 ** (OUT_W - 1) - 1);
  localparam rounded_t OUT_MIN = -OUT_MAX - rounded_t'(1);

  typedef struct packed {
    logic       valid;
    frame_tag_t tag;
  } flow_t;

  typedef struct packed {
    logic               valid;
    logic               set;
    logic [FRAME_W-1:0] frame;
    logic               history_ok;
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
      return CENTRE_LANE;
    end
    return PAIRS + (CHANNELS - channel) / 2;
  endfunction

  flow_t       [              STAGES:0]                   flow;
  logic        [              STAGES:1]                   flow_disagree;
  set_flow_t                                              set_flow_d;
  set_flow_t                                              set_flow_s11;
  logic                                                   set_disagree;
  shadow_t                                                shadow_d;
  shadow_t                                                shadow_q;
  logic                                                   shadow_load;
  logic                                                   shadow_disagree;
  logic                                                   second_set;
  logic        [             PAIRS-1:0]                   flip_disagree;
  logic                                                   centre_select_s5;
  logic                                                   centre_disagree;
  logic        [                   2:0]                   twiddle_enable;
  logic        [                   2:0]                   gain_enable;

  cdata_t      [             PAIRS-1:0]                   own_s1;
  cdata_t      [             PAIRS-1:0]                   mirror_s1;
  cdata_t                                                 centre_s1;
  csplit_t     [             PAIRS-1:0]                   sum_s2;
  csplit_t     [             PAIRS-1:0]                   difference_s2;
  csplit_t                                                centre_s2;
  csplit_t     [             PAIRS-1:0]                   sum_s3;
  csplit_t     [             PAIRS-1:0]                   sum_s4;
  csplit_t     [             PAIRS-1:0]                   sum_s5;
  csplit_t                                                centre_s3;
  csplit_t                                                centre_s4;
  csplit_t                                                centre_s5;
  split_t      [             PAIRS-1:0]                   turned_re_s5;
  split_t      [             PAIRS-1:0]                   turned_im_s5;
  split_t      [             PAIRS-1:0]                   turned_im_mirror_s5;
  split_t      [  POINTS_PER_CYCLE-1:0]                   i_d;
  split_t      [  POINTS_PER_CYCLE-1:0]                   q_d;
  split_t      [  POINTS_PER_CYCLE-1:0]                   i_s6;
  split_t      [  POINTS_PER_CYCLE-1:0]                   q_s6;
  logic        [  POINTS_PER_CYCLE-1:0][      GAIN_W-1:0] lane_gain;
  logic        [  POINTS_PER_CYCLE-1:0]                   counted_d;
  logic        [  POINTS_PER_CYCLE-1:0]                   counted_s7;
  logic        [  POINTS_PER_CYCLE-1:0]                   counted_s8;
  logic        [  POINTS_PER_CYCLE-1:0]                   counted_s9;
  rounded_t    [  POINTS_PER_CYCLE-1:0]                   rounded_i_s9;
  rounded_t    [  POINTS_PER_CYCLE-1:0]                   rounded_q_s9;
  out_sample_t [  POINTS_PER_CYCLE-1:0]                   sample_d;
  logic        [SATURATION_COUNT_W-1:0]                   count_d;
  out_sample_t [  POINTS_PER_CYCLE-1:0]                   sample_s10;
  logic        [SATURATION_COUNT_W-1:0]                   count_s10;
  out_sample_t [  POINTS_PER_CYCLE-1:0]                   even_s11;
  out_sample_t [      SET_CHANNELS-1:0]                   odd_s11;
  out_sample_t [             PORTS-1:0][SET_CHANNELS-1:0] set_d;
  out_sample_t [             PORTS-1:0][SET_CHANNELS-1:0] set_s11;

  // Stage 1: each pair unit takes its own bin and its mirror bin
  for (genvar pair = 0; pair < PAIRS; pair++) begin : g_pair_in
    always_ff @(posedge clk) begin
      if (flow[0].valid) begin
        own_s1[pair] <= fft_post_bins[pair];
        mirror_s1[pair] <= fft_post_tag.half ? fft_post_bins[POINTS_PER_CYCLE-1-pair]
                                             : fft_post_bins[(POINTS_PER_CYCLE-pair)%POINTS_PER_CYCLE];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (flow[0].valid) begin
      centre_s1 <= fft_post_bins[CENTRE_BIN];
    end
  end

  // Stage 2: E = A + conj(B) and D = A - conj(B). Channel 16 is its own mirror with the
  // twiddle -j, which leaves 2 conj(Z[16]).
  always_ff @(posedge clk) begin
    if (flow[STAGE_PAIRS].valid) begin
      for (int unsigned pair = 0; pair < PAIRS; pair++) begin
        sum_s2[pair].re        <= split_t'(own_s1[pair].re) + split_t'(mirror_s1[pair].re);
        sum_s2[pair].im        <= split_t'(own_s1[pair].im) - split_t'(mirror_s1[pair].im);
        difference_s2[pair].re <= split_t'(own_s1[pair].re) - split_t'(mirror_s1[pair].re);
        difference_s2[pair].im <= split_t'(own_s1[pair].im) + split_t'(mirror_s1[pair].im);
      end
      centre_s2.re <= split_t'(centre_s1.re) <<< 1;
      centre_s2.im <= -(split_t'(centre_s1.im) <<< 1);
    end
  end

  // Stages 3 to 5: T = D W64^c with the channel of the pair in this part. The sums and
  // channel 16 wait alongside.
  assign twiddle_enable = {
    flow[STAGE_TWIDDLE-1].valid, flow[STAGE_TWIDDLE-2].valid, flow[STAGE_SPLIT_IN].valid
  };

  for (genvar pair = 0; pair < PAIRS; pair++) begin : g_pair_twiddle
    localparam twiddle_t EVEN_COS = W64_COS[2*pair];
    localparam twiddle_t EVEN_SIN = W64_SIN[2*pair];
    localparam twiddle_t ODD_COS = W64_COS[2*pair+1];
    localparam twiddle_t ODD_SIN = W64_SIN[2*pair+1];

    // T.re = D.re c - D.im s
    /* verilator lint_off PINCONNECTEMPTY */
    elb_chan_twiddle_round #(
        .X_W         (SPLIT_W),
        .K_W         (TWIDDLE_W),
        .LOW_W       (SPLIT_LOW_W),
        .SHIFT       (TWIDDLE_FRAC),
        .OUT_W       (SPLIT_W),
        .MIRROR      (1'b0),
        .K0          (EVEN_COS),
        .K1          (-EVEN_SIN),
        .K0_ALTERNATE(ODD_COS),
        .K1_ALTERNATE(-ODD_SIN)
    ) u_real (
        .clk          (clk),
        .enable       (twiddle_enable),
        .x0           (difference_s2[pair].re),
        .x1           (difference_s2[pair].im),
        .alternate    (flow[STAGE_SPLIT_IN].tag.half),
        .bypass       (1'b0),
        .bypass_value ('0),
        .result       (turned_re_s5[pair]),
        .result_mirror()
    );
    /* verilator lint_on PINCONNECTEMPTY */

    // T.im = D.re s + D.im c, rounded for the pair's channel and for its mirror
    elb_chan_twiddle_round #(
        .X_W         (SPLIT_W),
        .K_W         (TWIDDLE_W),
        .LOW_W       (SPLIT_LOW_W),
        .SHIFT       (TWIDDLE_FRAC),
        .OUT_W       (SPLIT_W),
        .MIRROR      (1'b1),
        .K0          (EVEN_SIN),
        .K1          (EVEN_COS),
        .K0_ALTERNATE(ODD_SIN),
        .K1_ALTERNATE(ODD_COS)
    ) u_imaginary (
        .clk          (clk),
        .enable       (twiddle_enable),
        .x0           (difference_s2[pair].re),
        .x1           (difference_s2[pair].im),
        .alternate    (flow[STAGE_SPLIT_IN].tag.half),
        .bypass       (1'b0),
        .bypass_value ('0),
        .result       (turned_im_s5[pair]),
        .result_mirror(turned_im_mirror_s5[pair])
    );
  end

  always_ff @(posedge clk) begin
    if (flow[STAGE_SPLIT_IN].valid) begin
      sum_s3    <= sum_s2;
      centre_s3 <= centre_s2;
    end
    if (flow[STAGE_SPLIT_IN+1].valid) begin
      sum_s4    <= sum_s3;
      centre_s4 <= centre_s3;
    end
    if (flow[STAGE_SPLIT_IN+2].valid) begin
      sum_s5    <= sum_s4;
      centre_s5 <= centre_s4;
    end
  end

  // Stage 6: 2 X = (E.re + T.im, E.im - T.re), then I = Re and Q = -Im, with the commutator
  // sign on the odd channels of odd frames. The mirror channel has E* and T*, and its T.im
  // is the mirror rounding, which is -rnd(-T.im). The sign and the centre lane's source come
  // from small triplicated registers of their own, one per pair unit, loaded a stage ahead:
  // from the stage's one voted tag they would drive 800 multiplexer selects, too late.
  for (genvar pair = 0; pair < PAIRS; pair++) begin : g_pair_split
    logic flip_s5;

    elb_tmr_reg_mon #(
        .WIDTH(1)
    ) u_flip (
        .clk     (clk),
        .rst_n   (rst_n),
        .enable  (flow[STAGE_TWIDDLE-1].valid),
        .d       (flow[STAGE_TWIDDLE-1].tag.half && flow[STAGE_TWIDDLE-1].tag.frame[0]),
        .q       (flip_s5),
        .disagree(flip_disagree[pair])
    );

    logic   flip_d;
    split_t re_lowered_s5;
    split_t im_raised_s5;
    split_t im_lowered_s5;
    split_t own_i;
    split_t own_q;
    split_t mirror_i;
    split_t mirror_q;

    // Flipped outputs are negated as ~(u - 1). The sums carry the -1 from stage 5, so the
    // flip only inverts the adder outputs and its fan-out stays off the carry chains.
    assign flip_d = flow[STAGE_TWIDDLE-1].tag.half && flow[STAGE_TWIDDLE-1].tag.frame[0];

    always_ff @(posedge clk) begin
      if (flow[STAGE_TWIDDLE-1].valid) begin
        re_lowered_s5 <= sum_s4[pair].re - split_t'(flip_d);
        im_raised_s5  <= sum_s4[pair].im + split_t'(flip_d);
        im_lowered_s5 <= sum_s4[pair].im - split_t'(flip_d);
      end
    end

    assign own_i    = re_lowered_s5 + turned_im_s5[pair];
    assign own_q    = turned_re_s5[pair] - im_raised_s5;
    assign mirror_i = re_lowered_s5 - turned_im_mirror_s5[pair];
    assign mirror_q = im_lowered_s5 + turned_re_s5[pair];

    always_comb begin
      i_d[pair]       = own_i ^ {SPLIT_W{flip_s5}};
      q_d[pair]       = own_q ^ {SPLIT_W{flip_s5}};
      i_d[PAIRS+pair] = mirror_i ^ {SPLIT_W{flip_s5}};
      q_d[PAIRS+pair] = mirror_q ^ {SPLIT_W{flip_s5}};
      if (pair == 0 && centre_select_s5) begin
        i_d[CENTRE_LANE] = centre_s5.re;
        q_d[CENTRE_LANE] = -centre_s5.im;
      end
    end
  end

  elb_tmr_reg_mon #(
      .WIDTH(1)
  ) u_centre_select (
      .clk     (clk),
      .rst_n   (rst_n),
      .enable  (flow[STAGE_TWIDDLE-1].valid),
      .d       (!flow[STAGE_TWIDDLE-1].tag.half),
      .q       (centre_select_s5),
      .disagree(centre_disagree)
  );

  always_ff @(posedge clk) begin
    if (flow[STAGE_TWIDDLE].valid) begin
      i_s6 <= i_d;
      q_s6 <= q_d;
    end
  end

  // Gain and mask shadow, loaded as part 0 of frame 0 enters stage 6, so that the gain
  // products of that part read the new group's values while the last part of the group
  // before, one stage ahead, still read the old ones
  assign shadow_d = '{mask: regs_post_mask, gain: regs_post_gain};
  assign shadow_load = flow[STAGE_TWIDDLE].valid && !flow[STAGE_TWIDDLE].tag.half
      && flow[STAGE_TWIDDLE].tag.frame == '0;

  elb_tmr_reg_mon #(
      .WIDTH      ($bits(shadow_t)),
      .RESET_VALUE(SHADOW_RESET)
  ) u_shadow (
      .clk     (clk),
      .rst_n   (rst_n),
      .enable  (shadow_load),
      .d       (shadow_d),
      .q       (shadow_q),
      .disagree(shadow_disagree)
  );

  // Stages 7 to 9: gain products
  assign gain_enable = {
    flow[STAGE_GAIN-1].valid, flow[STAGE_GAIN-2].valid, flow[STAGE_SPLIT].valid
  };

  for (genvar lane = 0; lane < POINTS_PER_CYCLE; lane++) begin : g_lane_gain
    localparam int unsigned EVEN_CHANNEL = lane_channel(0, lane);
    localparam int unsigned ODD_CHANNEL = lane_channel(1, lane);

    assign lane_gain[lane] = flow[STAGE_SPLIT].tag.half ? shadow_q.gain[ODD_CHANNEL]
                                                        : shadow_q.gain[EVEN_CHANNEL];
    assign counted_d[lane] = flow[STAGE_SPLIT].tag.history_ok
        && (flow[STAGE_SPLIT].tag.half ? shadow_q.mask[ODD_CHANNEL] : shadow_q.mask[EVEN_CHANNEL]);

    elb_chan_gain_round #(
        .X_W  (SPLIT_W),
        .G_W  (GAIN_W),
        .LOW_W(SPLIT_LOW_W),
        .SHIFT(OUT_SHIFT),
        .OUT_W(ROUNDED_W)
    ) u_gain_i (
        .clk   (clk),
        .enable(gain_enable),
        .sample(i_s6[lane]),
        .gain  (lane_gain[lane]),
        .result(rounded_i_s9[lane])
    );

    elb_chan_gain_round #(
        .X_W  (SPLIT_W),
        .G_W  (GAIN_W),
        .LOW_W(SPLIT_LOW_W),
        .SHIFT(OUT_SHIFT),
        .OUT_W(ROUNDED_W)
    ) u_gain_q (
        .clk   (clk),
        .enable(gain_enable),
        .sample(q_s6[lane]),
        .gain  (lane_gain[lane]),
        .result(rounded_q_s9[lane])
    );
  end

  always_ff @(posedge clk) begin
    if (flow[STAGE_SPLIT].valid) begin
      counted_s7 <= counted_d;
    end
    if (flow[STAGE_SPLIT+1].valid) begin
      counted_s8 <= counted_s7;
    end
    if (flow[STAGE_SPLIT+2].valid) begin
      counted_s9 <= counted_s8;
    end
  end

  // Stage 10: saturate and count
  always_comb begin
    count_d = '0;
    for (int unsigned lane = 0; lane < POINTS_PER_CYCLE; lane++) begin
      logic saturated_i;
      logic saturated_q;
      saturated_i = rounded_i_s9[lane] > OUT_MAX || rounded_i_s9[lane] < OUT_MIN;
      saturated_q = rounded_q_s9[lane] > OUT_MAX || rounded_q_s9[lane] < OUT_MIN;
      sample_d[lane].i = saturated_i ? (rounded_i_s9[lane][ROUNDED_W-1] ? out_t'(OUT_MIN) : out_t'(OUT_MAX))
                                     : out_t'(rounded_i_s9[lane]);
      sample_d[lane].q = saturated_q ? (rounded_q_s9[lane][ROUNDED_W-1] ? out_t'(OUT_MIN) : out_t'(OUT_MAX))
                                     : out_t'(rounded_q_s9[lane]);
      count_d = count_d + SATURATION_COUNT_W'((saturated_i || saturated_q) && counted_s9[lane]);
    end
  end

  always_ff @(posedge clk) begin
    if (flow[STAGE_GAIN].valid) begin
      sample_s10 <= sample_d;
      count_s10  <= count_d;
    end
  end

  assign post_regs_saturations = flow[STAGE_SATURATION].valid ? count_s10 : '0;

  // Stage 11: even channels wait for the odd ones. Set 0 goes out with part 1, set 1 in the
  // next cycle from the held lanes.
  assign second_set = set_flow_s11.valid && !set_flow_s11.set;

  always_comb begin
    for (int unsigned port = 0; port < PORTS; port++) begin
      for (int unsigned index = 0; index < SET_CHANNELS; index++) begin
        int unsigned channel;
        int unsigned lane;
        channel = port * PORT_CHANNELS + (second_set ? SET_CHANNELS : 0) + index;
        lane = channel_lane(channel);
        if (channel % 2 == 0) begin
          set_d[port][index] = even_s11[lane];
        end else if (second_set) begin
          set_d[port][index] = odd_s11[lane-HELD_ODD_FIRST];
        end else begin
          set_d[port][index] = sample_s10[lane];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (flow[STAGE_SATURATION].valid && !flow[STAGE_SATURATION].tag.half) begin
      even_s11 <= sample_s10;
    end
    if (flow[STAGE_SATURATION].valid && flow[STAGE_SATURATION].tag.half) begin
      odd_s11 <= sample_s10[HELD_ODD_FIRST+:SET_CHANNELS];
    end
    if (set_flow_d.valid) begin
      set_s11 <= set_d;
    end
  end

  always_comb begin
    set_flow_d = '0;
    if (flow[STAGE_SATURATION].valid && flow[STAGE_SATURATION].tag.half) begin
      set_flow_d = '{
          valid: 1'b1,
          set: 1'b0,
          frame: flow[STAGE_SATURATION].tag.frame,
          history_ok: flow[STAGE_SATURATION].tag.history_ok
      };
    end else if (second_set) begin
      set_flow_d = set_flow_s11;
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
      .q       (set_flow_s11),
      .disagree(set_disagree)
  );

  // Valid and tag of stages 1 to 10
  assign flow[0] = fft_post_valid ? '{valid: 1'b1, tag: fft_post_tag} : '0;

  for (genvar stage = 1; stage <= STAGES; stage++) begin : g_flow
    elb_tmr_reg_mon #(
        .WIDTH($bits(flow_t))
    ) u_flow (
        .clk     (clk),
        .rst_n   (rst_n),
        .enable  (1'b1),
        .d       (flow[stage-1]),
        .q       (flow[stage]),
        .disagree(flow_disagree[stage])
    );
  end

  // Outputs
  assign post_corner_valid   = set_flow_s11.valid;
  assign post_corner_samples = set_s11;

  for (genvar port = 0; port < PORTS; port++) begin : g_port_tag
    assign post_corner_tag[port] = '{
            set: set_flow_s11.set,
            frame: set_flow_s11.frame,
            history_ok: set_flow_s11.history_ok,
            mask: shadow_q.mask[port*PORT_CHANNELS+:PORT_CHANNELS]
        };
  end

  assign post_disagree = |flow_disagree || |flip_disagree || centre_disagree || shadow_disagree
      || set_disagree;

endmodule
