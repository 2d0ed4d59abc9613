// Channelizer polyphase filter
//
// We keep the input history as a shift register of beats, slot 0 the newest, and run one pass
// of 128 multipliers for each beat accepted while aligned. A multiplier has a fixed lane and
// two constant coefficients: after a frame's second beat it forms branch p < 32, and after the
// first beat branch p + 32, whose sample then sits one slot deeper. The four taps of a branch
// are summed and rounded in the next stage, and adjacent branches pair up as complex points.
// A full 16 x 18 product does not fit one cycle at the slow corner, so each multiplier registers
// two partial products, sample times the upper and the lower coefficient bits, and the sum stage
// adds all eight partial products of a branch.
module elb_chan_pfb
  import elb_chan_pkg::*;
  import elb_chan_table_pkg::*;
(
    input  logic                              clk,
    input  logic       [                 2:0] rst_n,
    input  logic                              ingress_pfb_beat_valid,
    input  logic       [          BEAT_W-1:0] ingress_pfb_beat_data,
    input  logic                              ingress_pfb_beat_half,
    input  logic                              ingress_pfb_compute_valid,
    input  frame_tag_t                        ingress_pfb_compute_tag,
    output logic                              pfb_fft_valid,
    output cdata_t     [POINTS_PER_CYCLE-1:0] pfb_fft_points,
    output frame_tag_t                        pfb_fft_tag,
    output logic                              pfb_disagree
);

  localparam int unsigned PASS_BRANCHES = BRANCHES / BEATS_PER_FRAME;
  localparam int unsigned DEEPEST_TAP = PASS_BRANCHES - 1 + BRANCHES * (TAPS_PER_BRANCH - 1);
  localparam int unsigned HISTORY_SLOTS = DEEPEST_TAP / LANES + 2;

  // A tap product and a branch sum both stay below 2^31 for every input code (checked below),
  // so neither needs more than 32 bits.
  localparam int unsigned ACC_W = 32;

  // Coefficient split: c = high * 2^LOW_BITS + low, low unsigned
  localparam int unsigned LOW_BITS = COEF_W / 2;
  localparam int unsigned HIGH_BITS = COEF_W - LOW_BITS;
  localparam int unsigned LOW_W = SAMPLE_W + LOW_BITS + 1;
  localparam int unsigned HIGH_W = SAMPLE_W + HIGH_BITS;

  typedef logic signed [ACC_W-1:0] acc_t;
  typedef logic signed [LOW_W-1:0] low_t;
  typedef logic signed [HIGH_W-1:0] high_t;

  localparam acc_t ROUND_HALF = 1 << (BRANCH_SHIFT - 1);

  // Largest magnitude of one coefficient and of one branch's coefficient sum
  function automatic longint coef_peak(input bit branch_sum);
    longint peak;
    longint total;
    peak = 0;
    for (int branch = 0; branch < BRANCHES; branch++) begin
      total = 0;
      for (int tap = 0; tap < TAPS_PER_BRANCH; tap++) begin
        longint coef;
        coef  = longint'(PROTO_COEF[branch+BRANCHES*tap]);
        coef  = (coef < 0) ? -coef : coef;
        total = branch_sum ? total + coef : ((coef > total) ? coef : total);
      end
      peak = (total > peak) ? total : peak;
    end
    return peak;
  endfunction

  localparam longint SAMPLE_PEAK = longint'(1) << (SAMPLE_W - 1);
  localparam longint ACC_LIMIT = longint'(1) << (ACC_W - 1);

  if (coef_peak(
          1'b1
      ) * SAMPLE_PEAK + (longint'(1) << (BRANCH_SHIFT - 1)) >= ACC_LIMIT) begin : gen_width_check
    $error("elb_chan_pfb: a branch sum can reach 2^31");
  end

  // History, slot 0 the newest beat
  logic       [HISTORY_SLOTS-1:0][         BEAT_W-1:0] history_q;

  // One copy of the pass half per branch, loaded with the beat. The voted tag arrives a cycle
  // later and would drive some 3,000 multiplexer inputs through a long buffer tree.
  (* keep = "true" *)logic       [PASS_BRANCHES-1:0]                      select_half_q;

  // Multiplier stage
  logic                                                mult_valid_q;
  frame_tag_t                                          mult_tag_q;
  low_t       [PASS_BRANCHES-1:0][TAPS_PER_BRANCH-1:0] mult_low_q;
  high_t      [PASS_BRANCHES-1:0][TAPS_PER_BRANCH-1:0] mult_high_q;

  // Sum stage
  logic                                                sum_valid_q;
  frame_tag_t                                          sum_tag_q;
  data_t      [PASS_BRANCHES-1:0]                      sum_branch_q;

  logic       [              3:0]                      disagree;

  always_ff @(posedge clk) begin
    if (ingress_pfb_beat_valid) begin
      history_q <= {history_q[HISTORY_SLOTS-2:0], ingress_pfb_beat_data};
      select_half_q <= {PASS_BRANCHES{ingress_pfb_beat_half}};
    end
  end

  // Tap products
  for (genvar branch = 0; branch < PASS_BRANCHES; branch++) begin : gen_branch
    for (genvar tap = 0; tap < TAPS_PER_BRANCH; tap++) begin : gen_tap
      localparam int unsigned LANE = LANES - 1 - (branch % LANES);
      localparam int unsigned SLOT = (branch + BRANCHES * tap) / LANES;
      localparam logic signed [COEF_W-1:0] COEF_SECOND = PROTO_COEF[branch+BRANCHES*tap];
      localparam logic signed [COEF_W-1:0] COEF_FIRST =
          PROTO_COEF[branch+PASS_BRANCHES+BRANCHES*tap];

      sample_t                     sample;
      logic signed [HIGH_BITS-1:0] coef_high;
      logic        [ LOW_BITS-1:0] coef_low;

      assign sample = select_half_q[branch] ? history_q[SLOT][LANE*SAMPLE_W+:SAMPLE_W]
                                            : history_q[SLOT+1][LANE*SAMPLE_W+:SAMPLE_W];
      assign {coef_high, coef_low} = select_half_q[branch] ? COEF_SECOND : COEF_FIRST;

      always_ff @(posedge clk) begin
        if (ingress_pfb_compute_valid) begin
          mult_high_q[branch][tap] <= HIGH_W'(sample) * HIGH_W'(coef_high);
          mult_low_q[branch][tap]  <= LOW_W'(sample) * $signed(LOW_W'(coef_low));
        end
      end
    end
  end

  // Branch sums with rounding
  for (genvar branch = 0; branch < PASS_BRANCHES; branch++) begin : gen_sum
    acc_t acc;

    always_comb begin
      acc = ROUND_HALF;
      for (int tap = 0; tap < TAPS_PER_BRANCH; tap++) begin
        acc += (ACC_W'(mult_high_q[branch][tap]) <<< LOW_BITS) + ACC_W'(mult_low_q[branch][tap]);
      end
    end

    always_ff @(posedge clk) begin
      if (mult_valid_q) begin
        sum_branch_q[branch] <= DATA_W'(acc >>> BRANCH_SHIFT);
      end
    end
  end

  // Complex points, z[n] = y[2n] + j y[2n+1]
  for (genvar point = 0; point < POINTS_PER_CYCLE; point++) begin : gen_point
    assign pfb_fft_points[point].re = sum_branch_q[2*point];
    assign pfb_fft_points[point].im = sum_branch_q[2*point+1];
  end

  // Triplicated valid and tags
  elb_tmr_reg_mon #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_mult_valid_reg (
      .clk     (clk),
      .rst_n   (rst_n),
      .enable  (1'b1),
      .d       (ingress_pfb_compute_valid),
      .q       (mult_valid_q),
      .disagree(disagree[0])
  );

  elb_tmr_reg_mon #(
      .WIDTH      ($bits(frame_tag_t)),
      .RESET_VALUE('0)
  ) u_mult_tag_reg (
      .clk     (clk),
      .rst_n   (rst_n),
      .enable  (ingress_pfb_compute_valid),
      .d       (ingress_pfb_compute_tag),
      .q       (mult_tag_q),
      .disagree(disagree[1])
  );

  elb_tmr_reg_mon #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_sum_valid_reg (
      .clk     (clk),
      .rst_n   (rst_n),
      .enable  (1'b1),
      .d       (mult_valid_q),
      .q       (sum_valid_q),
      .disagree(disagree[2])
  );

  elb_tmr_reg_mon #(
      .WIDTH      ($bits(frame_tag_t)),
      .RESET_VALUE('0)
  ) u_sum_tag_reg (
      .clk     (clk),
      .rst_n   (rst_n),
      .enable  (mult_valid_q),
      .d       (mult_tag_q),
      .q       (sum_tag_q),
      .disagree(disagree[3])
  );

  assign pfb_fft_valid = sum_valid_q;
  assign pfb_fft_tag   = sum_tag_q;
  assign pfb_disagree  = |disagree;

endmodule
