// Channelizer polyphase filter
//
// We keep the input history as a shift register of beats and run one pass of 128 multipliers
// for each beat accepted while aligned. A multiplier has a fixed lane and two constant
// coefficients: after a frame's second beat it forms a tap of branch p < 32, and after the
// first beat the same tap of branch p + 32, whose sample then sits one beat deeper. Each
// multiplier's samples are picked as the beat goes into the history, and its product is formed
// as five partial products, one per 4-bit coefficient slice. The partial products are then cut
// at the rounding point, so no adder is wider than the branch output.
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

  // Slots of the history once the beat is in, slot 0 the beat itself. The half-0 taps reach one
  // slot past the deepest half-1 tap, and slot 0 needs no register.
  localparam int unsigned HISTORY_SLOTS = DEEPEST_TAP / LANES + 1;

  // Coefficient slices, c = sum over j of slice j * 2^(SLICE_BITS j), the top slice signed and
  // the others unsigned
  localparam int unsigned SLICE_BITS = 4;
  localparam int unsigned SLICES = (COEF_W + SLICE_BITS - 1) / SLICE_BITS;
  localparam int unsigned PART_W = SAMPLE_W + SLICE_BITS + 1;

  // Below the rounding point: the low bits of all partial products of a branch and the rounding
  // half, whose carry into the branch output needs CARRY_W bits
  localparam int unsigned PARTS = TAPS_PER_BRANCH * SLICES;
  localparam int unsigned LOW_W = BRANCH_SHIFT + $clog2(PARTS + 1);
  localparam int unsigned CARRY_W = LOW_W - BRANCH_SHIFT;

  // Branch output, wide enough for every input code (checked below). The sums above the
  // rounding point are formed modulo 2^BRANCH_W, which is exact because the result fits.
  localparam int unsigned BRANCH_W = 18;

  typedef logic signed [PART_W-1:0] part_t;
  typedef logic [LOW_W-1:0] low_t;
  typedef logic signed [BRANCH_W-1:0] branch_t;

  localparam low_t ROUND_HALF = LOW_W'(1) << (BRANCH_SHIFT - 1);

  // Slice of a coefficient as a factor
  function automatic part_t slice_factor(input logic [COEF_W-1:0] coef, input int unsigned slice);
    longint value;
    value = longint'($signed(coef)) >>> (SLICE_BITS * slice);
    if (slice != SLICES - 1) begin
      value = value & ((longint'(1) << SLICE_BITS) - 1);
    end
    return PART_W'(value);
  endfunction

  // Largest magnitude of one branch's coefficient sum
  function automatic longint coef_sum_peak();
    longint peak;
    longint total;
    longint coef;
    peak = 0;
    for (int branch = 0; branch < BRANCHES; branch++) begin
      total = 0;
      for (int tap = 0; tap < TAPS_PER_BRANCH; tap++) begin
        coef  = longint'(PROTO_COEF[branch+BRANCHES*tap]);
        total = total + ((coef < 0) ? -coef : coef);
      end
      peak = (total > peak) ? total : peak;
    end
    return peak;
  endfunction

  localparam longint SAMPLE_PEAK = longint'(1) << (SAMPLE_W - 1);
  localparam longint BRANCH_PEAK = (coef_sum_peak() * SAMPLE_PEAK) >> BRANCH_SHIFT;

  if (BRANCH_PEAK + 1 >= (longint'(1) << (BRANCH_W - 1))) begin : gen_branch_width_check
    $error("elb_chan_pfb: a branch output can exceed BRANCH_W bits");
  end

  // History before this beat, history_q[0] the previous beat
  logic       [HISTORY_SLOTS-1:0][         BEAT_W-1:0]             history_q;
  logic       [  HISTORY_SLOTS:0][         BEAT_W-1:0]             history_next;

  // Samples per multiplier, loaded with each beat, the one for the unused coefficient zero
  sample_t    [PASS_BRANCHES-1:0][TAPS_PER_BRANCH-1:0]             select_second_q;
  sample_t    [PASS_BRANCHES-1:0][TAPS_PER_BRANCH-1:0]             select_first_q;

  // Partial products
  logic                                                            part_valid_q;
  frame_tag_t                                                      part_tag_q;
  part_t      [PASS_BRANCHES-1:0][TAPS_PER_BRANCH-1:0][SLICES-1:0] part_q;

  // Branch sums cut at the rounding point
  logic                                                            split_valid_q;
  frame_tag_t                                                      split_tag_q;
  logic       [PASS_BRANCHES-1:0][        CARRY_W-1:0]             split_carry_q;
  branch_t    [PASS_BRANCHES-1:0][TAPS_PER_BRANCH-1:0]             split_high_q;

  // Branch outputs
  logic                                                            sum_valid_q;
  frame_tag_t                                                      sum_tag_q;
  data_t      [PASS_BRANCHES-1:0]                                  sum_branch_q;

  logic       [              5:0]                                  disagree;

  assign history_next = {history_q, ingress_pfb_beat_data};

  always_ff @(posedge clk) begin
    if (ingress_pfb_beat_valid) begin
      history_q <= history_next[HISTORY_SLOTS-1:0];
    end
  end

  for (genvar branch = 0; branch < PASS_BRANCHES; branch++) begin : gen_branch
    logic    [TAPS_PER_BRANCH-1:0][SLICES-1:0][BRANCH_SHIFT-1:0] low_part;
    branch_t [TAPS_PER_BRANCH-1:0][SLICES-1:0]                   high_part;
    low_t                                                        low_sum;
    branch_t [TAPS_PER_BRANCH-1:0]                               high_sum;
    branch_t                                                     branch_sum;

    for (genvar tap = 0; tap < TAPS_PER_BRANCH; tap++) begin : gen_tap
      localparam int unsigned LANE = LANES - 1 - (branch % LANES);
      localparam int unsigned SLOT = (branch + BRANCHES * tap) / LANES;
      localparam logic [COEF_W-1:0] COEF_SECOND = PROTO_COEF[branch+BRANCHES*tap];
      localparam logic [COEF_W-1:0] COEF_FIRST = PROTO_COEF[branch+PASS_BRANCHES+BRANCHES*tap];

      // Sample select. Zeroing the sample of the unused coefficient leaves both products
      // with constant factors and keeps the half out of the multipliers.
      always_ff @(posedge clk) begin
        if (ingress_pfb_beat_valid) begin
          select_second_q[branch][tap] <= ingress_pfb_beat_half
              ? history_next[SLOT][LANE*SAMPLE_W+:SAMPLE_W] : '0;
          select_first_q[branch][tap] <= ingress_pfb_beat_half
              ? '0 : history_next[SLOT+1][LANE*SAMPLE_W+:SAMPLE_W];
        end
      end

      for (genvar slice = 0; slice < SLICES; slice++) begin : gen_slice
        localparam part_t FACTOR_SECOND = slice_factor(COEF_SECOND, slice);
        localparam part_t FACTOR_FIRST = slice_factor(COEF_FIRST, slice);
        localparam int unsigned WEIGHT = SLICE_BITS * slice;

        logic signed [PART_W+WEIGHT-1:0] weighted;

        // One of the two samples is zero, so the OR of the products is their sum
        always_ff @(posedge clk) begin
          if (ingress_pfb_compute_valid) begin
            part_q[branch][tap][slice] <= (PART_W'(select_second_q[branch][tap]) * FACTOR_SECOND)
                                        | (PART_W'(select_first_q[branch][tap]) * FACTOR_FIRST);
          end
        end

        // part * 2^WEIGHT = high * 2^BRANCH_SHIFT + low, low unsigned
        assign weighted = (PART_W + WEIGHT)'(part_q[branch][tap][slice]) <<< WEIGHT;
        assign low_part[tap][slice] = BRANCH_SHIFT'(weighted);
        assign high_part[tap][slice] = BRANCH_W'(weighted >>> BRANCH_SHIFT);
      end
    end

    // Carry out of the low bits, and the high bits per tap
    always_comb begin
      low_sum = ROUND_HALF;
      for (int tap = 0; tap < TAPS_PER_BRANCH; tap++) begin
        high_sum[tap] = '0;
        for (int slice = 0; slice < SLICES; slice++) begin
          low_sum += LOW_W'(low_part[tap][slice]);
          high_sum[tap] += high_part[tap][slice];
        end
      end
    end

    always_ff @(posedge clk) begin
      if (part_valid_q) begin
        split_carry_q[branch] <= low_sum[BRANCH_SHIFT+:CARRY_W];
        split_high_q[branch]  <= high_sum;
      end
    end

    // Branch output
    always_comb begin
      branch_sum = BRANCH_W'(split_carry_q[branch]);
      for (int tap = 0; tap < TAPS_PER_BRANCH; tap++) begin
        branch_sum += split_high_q[branch][tap];
      end
    end

    always_ff @(posedge clk) begin
      if (split_valid_q) begin
        sum_branch_q[branch] <= DATA_W'(branch_sum);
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
  ) u_part_valid_reg (
      .clk     (clk),
      .rst_n   (rst_n),
      .enable  (1'b1),
      .d       (ingress_pfb_compute_valid),
      .q       (part_valid_q),
      .disagree(disagree[0])
  );

  elb_tmr_reg_mon #(
      .WIDTH      ($bits(frame_tag_t)),
      .RESET_VALUE('0)
  ) u_part_tag_reg (
      .clk     (clk),
      .rst_n   (rst_n),
      .enable  (ingress_pfb_compute_valid),
      .d       (ingress_pfb_compute_tag),
      .q       (part_tag_q),
      .disagree(disagree[1])
  );

  elb_tmr_reg_mon #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_split_valid_reg (
      .clk     (clk),
      .rst_n   (rst_n),
      .enable  (1'b1),
      .d       (part_valid_q),
      .q       (split_valid_q),
      .disagree(disagree[2])
  );

  elb_tmr_reg_mon #(
      .WIDTH      ($bits(frame_tag_t)),
      .RESET_VALUE('0)
  ) u_split_tag_reg (
      .clk     (clk),
      .rst_n   (rst_n),
      .enable  (part_valid_q),
      .d       (part_tag_q),
      .q       (split_tag_q),
      .disagree(disagree[3])
  );

  elb_tmr_reg_mon #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_sum_valid_reg (
      .clk     (clk),
      .rst_n   (rst_n),
      .enable  (1'b1),
      .d       (split_valid_q),
      .q       (sum_valid_q),
      .disagree(disagree[4])
  );

  elb_tmr_reg_mon #(
      .WIDTH      ($bits(frame_tag_t)),
      .RESET_VALUE('0)
  ) u_sum_tag_reg (
      .clk     (clk),
      .rst_n   (rst_n),
      .enable  (split_valid_q),
      .d       (split_tag_q),
      .q       (sum_tag_q),
      .disagree(disagree[5])
  );

  assign pfb_fft_valid = sum_valid_q;
  assign pfb_fft_tag   = sum_tag_q;
  assign pfb_disagree  = |disagree;

endmodule
