// Health monitor: short-window level, over-range and fs/4 detectors and the loop gate
//
// The raw beat in the ingress register, less the voted offset of each sub-converter in whole
// LSB, is registered once more, reduced to per-sub-converter level sums, I and Q and an
// over-range bit on the next edge and added into the window sums on the edge after. A window
// is judged over the fourth and fifth edges after its last beat reached the ingress register:
// the compares are prepared on the fourth, and the gate and conditions change on the fifth. A
// bad window raises the gate, and the gate falls after the programmed number of clean windows
// in a row. The long-window stuck-bit and missing-code checks sit in u_code_mon and take the
// raw beat straight from the ingress register.
module elb_health_mon
  import elb_pkg::*;
(
    input  logic                                            clk,
    input  logic        [            2:0]                   rst_n,
    input  raw_beat_t                                       ingress_mon_beat_s1,
    // The frame-sync flag is not watched
    /* verilator lint_off UNUSEDSIGNAL */
    input  beat_flags_t                                     ingress_mon_flags_s1,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [STORE_WORDS-1:0][STORE_DATA_W-1:0] store_mon_word,
    output logic                                            mon_lms_gate,
    output mon_flags_t                                      mon_flags,
    output logic        [    SUBADCS-1:0][    SAMPLE_W-1:0] mon_stuck_bits,
    output logic        [    SUBADCS-1:0][             7:0] mon_missing_codes,
    output logic        [    LEAKY_W-1:0]                   mon_leaky,
    output logic        [ MON_EVENTS-1:0]                   mon_events
);

  localparam int unsigned LOG_W = 4;
  localparam int unsigned INDEX_W = MON_SHORT_LOG_MAX;
  localparam logic [LOG_W-1:0] SHORT_LOG_MIN = LOG_W'(MON_SHORT_LOG_MIN);
  localparam logic [LOG_W-1:0] SHORT_LOG_MAX = LOG_W'(MON_SHORT_LOG_MAX);
  localparam logic [LOG_W-1:0] SHORT_LOG_RESET = MON_CFG_RESET[MON_CFG_SHORT_LSB+:LOG_W];
  localparam int unsigned HOLDOFF_W = 8;
  localparam int unsigned RATIO_W = 8;
  localparam int unsigned OVR_COUNT_W = 8;

  // Offset-free samples: x less the offset in whole LSB (-64 to 64) needs 13 bits
  localparam int unsigned OFFSET_LSB_W = OFFSET_W - OFFSET_FRAC;
  localparam int unsigned CLEAN_W = SAMPLE_W + 1;

  // Level: |x'| below 4096 fits the ones' complement trick on 12 bits, four samples per beat,
  // up to 2^8 beats
  localparam int unsigned MAGNITUDE_W = SAMPLE_W;
  localparam int unsigned BEAT_LEVEL_W = SAMPLE_W + 2;
  localparam int unsigned LEVEL_W = BEAT_LEVEL_W + MON_SHORT_LOG_MAX;
  localparam int unsigned TOTAL_W = LEVEL_W + 2;
  localparam int unsigned DEAD_SHIFT = 2;

  // I and Q: four differences of 14 bits per beat, up to 2^8 beats
  localparam int unsigned BEAT_IQ_W = SAMPLE_W + 4;
  localparam int unsigned IQ_W = BEAT_IQ_W + MON_SHORT_LOG_MAX;
  localparam int unsigned TONE_W = IQ_W;
  localparam int unsigned PRODUCT_W = RATIO_W + TOTAL_W;
  localparam int unsigned COMPARE_W = PRODUCT_W + 2;

  localparam int unsigned OVER_W = MON_SHORT_LOG_MAX + 1;
  localparam logic [LEAKY_W-1:0] LEAKY_TRIP_LEVEL = LEAKY_W'(LEAKY_TRIP);
  localparam int unsigned LEAKY_SUM_W = LEAKY_W + 1;

  typedef logic [SUBADCS-1:0][BEAT_LEVEL_W-1:0] beat_level_t;

  // Three words to a sum word and a carry word
  function automatic logic [2*(RATIO_W+LEVEL_W+2)-1:0] carry_save(
      input logic [RATIO_W+LEVEL_W+1:0] a, input logic [RATIO_W+LEVEL_W+1:0] b,
      input logic [RATIO_W+LEVEL_W+1:0] c);
    return {a ^ b ^ c, ((a & b) | (a & c) | (b & c)) << 1};
  endfunction
  typedef logic [SUBADCS-1:0][LEVEL_W-1:0] level_t;

  // Carry into the top bit of a + b, from a log-depth generate and propagate tree
  function automatic logic carry_into_top(input logic [COMPARE_W-1:0] a,
                                          input logic [COMPARE_W-1:0] b);
    logic [COMPARE_W-1:0] generated;
    logic [COMPARE_W-1:0] propagated;
    generated  = a & b;
    propagated = a ^ b;
    for (int unsigned level = 0; level < $clog2(COMPARE_W); level++) begin
      for (int position = COMPARE_W - 1; position >= (1 << level); position--) begin
        generated[position]  = generated[position]
                             || (propagated[position] && generated[position-(1<<level)]);
        propagated[position] = propagated[position] && propagated[position-(1<<level)];
      end
    end
    return generated[COMPARE_W-2];
  endfunction

  // Window position of a beat, carried down the pipeline
  typedef struct packed {
    logic             valid;
    logic             first;
    logic             last;
    logic             over;
    logic [LOG_W-1:0] log;
  } short_ctrl_t;

  localparam short_ctrl_t SHORT_CTRL_RESET = '{
      valid: 1'b0,
      first: 1'b0,
      last: 1'b0,
      over: 1'b0,
      log: '0
  };

  // Window to judge on the next edge, with its length
  typedef struct packed {
    logic             eval;
    logic [LOG_W-1:0] log;
  } eval_ctrl_t;

  localparam eval_ctrl_t EVAL_CTRL_RESET = '{eval: 1'b0, log: '0};

  // Compares of one window that need no product, prepared a cycle before it is judged
  typedef struct packed {
    logic dead;
    logic over_count;
    logic leaky_trip;
    logic leaky_live;
  } judge_t;

  // Conditions of one window
  typedef struct packed {
    logic fs4;
    logic over_range;
    logic dead;
  } conditions_t;

  // Configuration, voted store words
  logic        [           LOG_W-1:0]               cfg_short_log;
  logic        [           LOG_W-1:0]               cfg_long_log;
  logic        [       HOLDOFF_W-1:0]               cfg_holdoff;
  logic        [MON_LEVEL_DEAD_W-1:0]               cfg_dead_level;
  logic        [         RATIO_W-1:0]               cfg_fs4_ratio;
  logic        [     OVR_COUNT_W-1:0]               cfg_ovr_count;
  logic        [         LEAKY_W-1:0]               cfg_leaky_limit;

  // Window counter
  logic                                             settled_q;
  logic        [         INDEX_W-1:0]               index_q;
  logic        [         INDEX_W-1:0]               index_d;
  logic        [           LOG_W-1:0]               log_q;
  logic        [         INDEX_W-1:0]               last_index;
  logic                                             window_start;
  short_ctrl_t                                      ctrl_s1;
  short_ctrl_t                                      ctrl_s2;
  eval_ctrl_t                                       ctrl_s2_eval;
  eval_ctrl_t                                       ctrl_s3;

  // Beat reduction
  logic signed [    OFFSET_LSB_W-1:0]               offset_lsb             [SUBADCS];
  logic                                             clean_valid_s1;
  logic                                             clean_over_s1;
  logic signed [         CLEAN_W-1:0]               clean_sample_s1        [  LANES];
  beat_level_t                                      beat_level_s1;
  logic signed [       BEAT_IQ_W-1:0]               beat_i_s1;
  logic signed [       BEAT_IQ_W-1:0]               beat_q_s1;
  beat_level_t                                      beat_level_s2;
  logic signed [       BEAT_IQ_W-1:0]               beat_i_s2;
  logic signed [       BEAT_IQ_W-1:0]               beat_q_s2;

  // Window sums
  level_t                                           level_s3;
  level_t                                           level_d;
  logic        [         TOTAL_W-1:0]               total_s3;
  logic        [         TOTAL_W-1:0]               total_d;
  logic signed [            IQ_W-1:0]               sum_i_s3;
  logic signed [            IQ_W-1:0]               sum_q_s3;
  logic        [          OVER_W-1:0]               over_s3;

  // Leaky over-range counter
  logic        [         LEAKY_W-1:0]               leaky_q;
  logic        [     LEAKY_SUM_W-1:0]               leaky_sum;
  logic        [         LEAKY_W-1:0]               leaky_d;
  logic                                             leaky_live_s3;
  logic                                             leaky_trip_s3;

  // Compares prepared for the evaluation edge
  logic                                             eval_s4;
  judge_t                                           judge_d;
  judge_t                                           judge_s4;
  logic        [          TONE_W-1:0]               tone_s4;
  logic        [       PRODUCT_W-1:0]               ratio_sum;
  logic        [       PRODUCT_W-1:0]               ratio_carry;
  logic        [       PRODUCT_W-1:0]               ratio_sum_s4;
  logic        [       PRODUCT_W-1:0]               ratio_carry_s4;
  logic        [       COMPARE_W-1:0]               margin_tone;
  logic        [       COMPARE_W-1:0]               margin_sum_term;
  logic        [       COMPARE_W-1:0]               margin_carry_term;
  logic        [       COMPARE_W-1:0]               margin_sum;
  logic        [       COMPARE_W-1:0]               margin_carry;
  logic                                             margin_carry_top;

  // Judgement
  logic        [         LEVEL_W-1:0]               dead_level;
  logic        [          TONE_W-1:0]               tone;
  logic        [       PRODUCT_W-1:0]               tone_scaled;

  conditions_t                                      conditions_d;
  conditions_t                                      conditions_q;
  logic                                             window_bad;
  logic                                             gate_q;
  logic                                             gate_d;
  logic        [       HOLDOFF_W-1:0]               clean_q;
  logic        [       HOLDOFF_W-1:0]               clean_d;
  logic        [       HOLDOFF_W-1:0]               clean_inc;
  conditions_t                                      events_d;
  conditions_t                                      events_q;

  // Long window
  logic        [         SUBADCS-1:0][SAMPLE_W-1:0] code_mon_stuck_bits;
  logic        [         SUBADCS-1:0][         7:0] code_mon_missing_codes;
  logic                                             code_mon_stuck_event;
  logic                                             code_mon_missing_event;

  // Configuration fields
  assign cfg_long_log    = store_mon_word[WORD_MON_CFG][MON_CFG_LONG_LSB+:LOG_W];
  assign cfg_holdoff     = store_mon_word[WORD_MON_CFG][MON_CFG_HOLDOFF_LSB+:HOLDOFF_W];
  assign cfg_dead_level  = store_mon_word[WORD_MON_LEVEL][MON_LEVEL_DEAD_LSB+:MON_LEVEL_DEAD_W];
  assign cfg_fs4_ratio   = store_mon_word[WORD_MON_LEVEL][MON_LEVEL_FS4_LSB+:RATIO_W];
  assign cfg_ovr_count   = store_mon_word[WORD_MON_OVR][MON_OVR_COUNT_LSB+:OVR_COUNT_W];
  assign cfg_leaky_limit = store_mon_word[WORD_MON_OVR][MON_OVR_LIMIT_LSB+:LEAKY_W];

  // Legal short window only, so the counter and the dead level always agree
  always_comb begin
    cfg_short_log = store_mon_word[WORD_MON_CFG][MON_CFG_SHORT_LSB+:LOG_W];
    if (cfg_short_log < SHORT_LOG_MIN) begin
      cfg_short_log = SHORT_LOG_MIN;
    end else if (cfg_short_log > SHORT_LOG_MAX) begin
      cfg_short_log = SHORT_LOG_MAX;
    end
  end

  // The ingress register leaves no reset, so the beats it holds up to the edge on which we
  // leave reset were sampled before the reset ended. The first beat we take is the one
  // sampled on that edge.
  elb_tmr_reg #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_settled_reg (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(!settled_q),
      .d     (1'b1),
      .q     (settled_q)
  );

  // The short windows work on a copy of the beat one edge behind the ingress register, with
  // the offsets already removed, so they see the settled flag one edge later as well
  elb_tmr_reg #(
      .WIDTH      (2),
      .RESET_VALUE('0)
  ) u_clean_ctrl_reg (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(1'b1),
      .d     ({settled_q, |ingress_mon_flags_s1.over_range}),
      .q     ({clean_valid_s1, clean_over_s1})
  );

  // Position of the beat in the offset-free register
  assign last_index = INDEX_W'((32'd1 << log_q) - 32'd1);

  always_comb begin
    ctrl_s1.valid = clean_valid_s1;
    ctrl_s1.first = index_q == '0;
    ctrl_s1.last  = index_q == last_index;
    ctrl_s1.over  = clean_over_s1;
    ctrl_s1.log   = log_q;
  end

  assign index_d = (!clean_valid_s1 || ctrl_s1.last) ? '0 : index_q + INDEX_W'(1);
  assign window_start = index_d == '0;

  elb_tmr_reg #(
      .WIDTH      (INDEX_W),
      .RESET_VALUE('0)
  ) u_index_reg (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(1'b1),
      .d     (index_d),
      .q     (index_q)
  );

  elb_tmr_reg #(
      .WIDTH      (LOG_W),
      .RESET_VALUE(SHORT_LOG_RESET)
  ) u_log_reg (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(window_start),
      .d     (cfg_short_log),
      .q     (log_q)
  );

  elb_tmr_reg #(
      .WIDTH      ($bits(short_ctrl_t)),
      .RESET_VALUE(SHORT_CTRL_RESET)
  ) u_ctrl_s2_reg (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(1'b1),
      .d     (ctrl_s1),
      .q     (ctrl_s2)
  );

  assign ctrl_s2_eval.eval = ctrl_s2.valid && ctrl_s2.last;
  assign ctrl_s2_eval.log  = ctrl_s2.log;

  elb_tmr_reg #(
      .WIDTH      ($bits(eval_ctrl_t)),
      .RESET_VALUE(EVAL_CTRL_RESET)
  ) u_ctrl_s3_reg (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(1'b1),
      .d     (ctrl_s2_eval),
      .q     (ctrl_s3)
  );

  // Offsets in whole LSB, rounded down. Removing them keeps a common offset from hiding a
  // dead input and from diluting an fs/4 tone. The offset-free samples get a register of
  // their own, because the subtract does not fit in front of the beat reduction.
  always_comb begin
    for (int sub = 0; sub < SUBADCS; sub++) begin
      offset_lsb[sub] =
          OFFSET_LSB_W'($signed(store_mon_word[WORD_OFFSET+sub][OFFSET_W-1:0]) >>> OFFSET_FRAC);
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      clean_sample_s1[lane] <= CLEAN_W'(ingress_mon_beat_s1[lane])
                             - CLEAN_W'(offset_lsb[lane%SUBADCS]);
    end
  end

  // Beat reduction. |x'| is taken as the ones' complement magnitude plus the count of negative
  // samples, so the four increments share the adder tree instead of each needing a carry chain.
  always_comb begin
    for (int sub = 0; sub < SUBADCS; sub++) begin
      logic [BEAT_LEVEL_W-1:0] negatives;
      logic [BEAT_LEVEL_W-1:0] magnitudes;
      negatives  = '0;
      magnitudes = '0;
      for (int group = 0; group < GROUPS; group++) begin
        logic signed [CLEAN_W-1:0] sample;
        sample = clean_sample_s1[group*SUBADCS+sub];
        negatives = negatives + BEAT_LEVEL_W'(sample[CLEAN_W-1]);
        magnitudes = magnitudes
                   + BEAT_LEVEL_W'(sample[MAGNITUDE_W-1:0] ^ {MAGNITUDE_W{sample[CLEAN_W-1]}});
      end
      beat_level_s1[sub] = magnitudes + negatives;
    end
  end

  always_comb begin
    beat_i_s1 = '0;
    beat_q_s1 = '0;
    for (int group = 0; group < GROUPS; group++) begin
      beat_i_s1 = beat_i_s1 + BEAT_IQ_W'(clean_sample_s1[group*SUBADCS])
                - BEAT_IQ_W'(clean_sample_s1[group*SUBADCS+2]);
      beat_q_s1 = beat_q_s1 + BEAT_IQ_W'(clean_sample_s1[group*SUBADCS+1])
                - BEAT_IQ_W'(clean_sample_s1[group*SUBADCS+3]);
    end
  end

  // The statistics keep no reset. The first beat of every window loads them, and a reset of
  // one copy alone, which the protected registers outvote, must leave them alone as well.
  always_ff @(posedge clk) begin
    if (ctrl_s1.valid) begin
      beat_level_s2 <= beat_level_s1;
      beat_i_s2     <= beat_i_s1;
      beat_q_s2     <= beat_q_s1;
    end
  end

  // Window sums, restarted by the first beat of a window
  always_comb begin
    total_d = ctrl_s2.first ? '0 : total_s3;
    for (int sub = 0; sub < SUBADCS; sub++) begin
      level_d[sub] = (ctrl_s2.first ? '0 : level_s3[sub]) + LEVEL_W'(beat_level_s2[sub]);
      total_d      = total_d + TOTAL_W'(beat_level_s2[sub]);
    end
  end

  always_ff @(posedge clk) begin
    if (ctrl_s2.valid) begin
      level_s3 <= level_d;
      total_s3 <= total_d;
      sum_i_s3 <= (ctrl_s2.first ? '0 : sum_i_s3) + IQ_W'(beat_i_s2);
      sum_q_s3 <= (ctrl_s2.first ? '0 : sum_q_s3) + IQ_W'(beat_q_s2);
      over_s3  <= (ctrl_s2.first ? '0 : over_s3) + OVER_W'(ctrl_s2.over);
    end
  end

  // Leaky over-range counter, kept within 0 and the limit on every beat. It takes a beat on
  // the edge after the beat reached the ingress register, and the evaluation two edges later
  // needs its value after that beat, so we keep whether it was zero one edge longer.
  assign leaky_sum = ctrl_s1.over ? {1'b0, leaky_q} + LEAKY_SUM_W'(LEAKY_GAIN)
                                  : {1'b0, leaky_q} - LEAKY_SUM_W'(leaky_q != '0);

  assign leaky_d = (leaky_sum > {1'b0, cfg_leaky_limit}) ? cfg_leaky_limit : leaky_sum[LEAKY_W-1:0];

  elb_tmr_reg #(
      .WIDTH      (LEAKY_W),
      .RESET_VALUE('0)
  ) u_leaky_reg (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(ctrl_s1.valid),
      .d     (leaky_d),
      .q     (leaky_q)
  );

  elb_tmr_reg #(
      .WIDTH      (2),
      .RESET_VALUE('0)
  ) u_leaky_live_reg (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(1'b1),
      .d     ({leaky_q >= LEAKY_TRIP_LEVEL, leaky_q != '0}),
      .q     ({leaky_trip_s3, leaky_live_s3})
  );

  // Window compares, with the thresholds as they are on the edge after the window's sums are
  // complete. The product r A alone fills most of a cycle, so it is registered before the
  // compare.
  assign dead_level = LEVEL_W'(cfg_dead_level) << (ctrl_s3.log + LOG_W'(DEAD_SHIFT));

  always_comb begin
    judge_d.dead = 1'b0;
    for (int sub = 0; sub < SUBADCS; sub++) begin
      judge_d.dead = judge_d.dead | (level_s3[sub] < dead_level);
    end
    judge_d.over_count = over_s3 >= OVER_W'(cfg_ovr_count);
    judge_d.leaky_trip = leaky_trip_s3;
    judge_d.leaky_live = leaky_live_s3;
  end

  assign tone = $unsigned(
      sum_i_s3[IQ_W-1] ? -sum_i_s3 : sum_i_s3
  ) + $unsigned(
      sum_q_s3[IQ_W-1] ? -sum_q_s3 : sum_q_s3
  );
  // r A as eight shifted copies of A, reduced to a sum and a carry word by carry-save adders.
  // No carry propagates before the evaluation edge, where one subtraction does the compare.
  always_comb begin
    logic [PRODUCT_W-1:0] terms[RATIO_W];
    logic [PRODUCT_W-1:0] level1[6];
    logic [PRODUCT_W-1:0] level2[4];
    logic [PRODUCT_W-1:0] level3[3];
    for (int unsigned bit_index = 0; bit_index < RATIO_W; bit_index++) begin
      terms[bit_index] = cfg_fs4_ratio[bit_index] ? (PRODUCT_W'(total_s3) << bit_index) : '0;
    end
    {level1[0], level1[1]} = carry_save(terms[0], terms[1], terms[2]);
    {level1[2], level1[3]} = carry_save(terms[3], terms[4], terms[5]);
    level1[4] = terms[6];
    level1[5] = terms[7];
    {level2[0], level2[1]} = carry_save(level1[0], level1[1], level1[2]);
    {level2[2], level2[3]} = carry_save(level1[3], level1[4], level1[5]);
    {level3[0], level3[1]} = carry_save(level2[0], level2[1], level2[2]);
    level3[2] = level2[3];
    {ratio_sum, ratio_carry} = carry_save(level3[0], level3[1], level3[2]);
  end

  elb_tmr_reg #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_eval_s4_reg (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(1'b1),
      .d     (ctrl_s3.eval),
      .q     (eval_s4)
  );

  elb_tmr_reg #(
      .WIDTH      ($bits(judge_t)),
      .RESET_VALUE('0)
  ) u_judge_reg (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(ctrl_s3.eval),
      .d     (judge_d),
      .q     (judge_s4)
  );

  always_ff @(posedge clk) begin
    if (ctrl_s3.eval) begin
      tone_s4        <= tone;
      ratio_sum_s4   <= ratio_sum;
      ratio_carry_s4 <= ratio_carry;
    end
  end

  // Window conditions
  assign conditions_d.dead = judge_s4.dead;
  assign conditions_d.over_range = judge_s4.over_count || judge_s4.leaky_trip
                                 || (conditions_q.over_range && judge_s4.leaky_live);

  // 256 (|I| + |Q|) against r A, both exact
  // r A is below 2^32, so the sum and carry words add without overflow, and the difference
  // needs two more bits for its sign. The tone is flagged when the difference less one,
  // 256 (|I| + |Q|) + ~sum + ~carry + 1, is not negative. One more carry-save stage takes the
  // three words, its free carry bit adds the one, and a carry tree gives the sign, because
  // synthesis may build a plain subtraction here as a ripple chain.
  assign tone_scaled = {tone_s4, RATIO_W'(0)};
  assign margin_tone = COMPARE_W'(tone_scaled);
  assign margin_sum_term = ~COMPARE_W'(ratio_sum_s4);
  assign margin_carry_term = ~COMPARE_W'(ratio_carry_s4);
  assign margin_sum = margin_tone ^ margin_sum_term ^ margin_carry_term;
  assign margin_carry = (((margin_tone & margin_sum_term) | (margin_tone & margin_carry_term)
                       | (margin_sum_term & margin_carry_term)) << 1) | COMPARE_W'(1);
  assign margin_carry_top = carry_into_top(margin_sum, margin_carry);
  assign conditions_d.fs4 = !(margin_sum[COMPARE_W-1] ^ margin_carry[COMPARE_W-1] ^ margin_carry_top);

  assign window_bad = |conditions_d;

  elb_tmr_reg #(
      .WIDTH      ($bits(conditions_t)),
      .RESET_VALUE('0)
  ) u_conditions_reg (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(eval_s4),
      .d     (conditions_d),
      .q     (conditions_q)
  );

  // Gate and clean count
  assign clean_inc = clean_q + HOLDOFF_W'(1);

  always_comb begin
    gate_d  = gate_q;
    clean_d = clean_q;
    if (window_bad) begin
      gate_d  = 1'b1;
      clean_d = '0;
    end else if (gate_q) begin
      if (clean_inc >= cfg_holdoff) begin
        gate_d  = 1'b0;
        clean_d = '0;
      end else begin
        clean_d = clean_inc;
      end
    end
  end

  elb_tmr_reg #(
      .WIDTH      (1),
      .RESET_VALUE(1'b1)
  ) u_gate_reg (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(eval_s4),
      .d     (gate_d),
      .q     (gate_q)
  );

  elb_tmr_reg #(
      .WIDTH      (HOLDOFF_W),
      .RESET_VALUE('0)
  ) u_clean_reg (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(eval_s4),
      .d     (clean_d),
      .q     (clean_q)
  );

  // Condition events
  assign events_d = eval_s4 ? conditions_d : '0;

  elb_tmr_reg #(
      .WIDTH      ($bits(conditions_t)),
      .RESET_VALUE('0)
  ) u_events_reg (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(1'b1),
      .d     (events_d),
      .q     (events_q)
  );

  // Long window
  elb_code_mon u_code_mon (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .mon_code_beat_s1      (ingress_mon_beat_s1),
      .mon_code_valid_s1     (settled_q),
      .mon_code_long_log     (cfg_long_log),
      .code_mon_stuck_bits   (code_mon_stuck_bits),
      .code_mon_missing_codes(code_mon_missing_codes),
      .code_mon_stuck_event  (code_mon_stuck_event),
      .code_mon_missing_event(code_mon_missing_event)
  );

  // Outputs
  assign mon_lms_gate = gate_q;
  assign mon_leaky = leaky_q;
  assign mon_stuck_bits = code_mon_stuck_bits;
  assign mon_missing_codes = code_mon_missing_codes;

  always_comb begin
    mon_flags.gate       = gate_q;
    mon_flags.dead       = conditions_q.dead;
    mon_flags.over_range = conditions_q.over_range;
    mon_flags.fs4        = conditions_q.fs4;
    for (int sub = 0; sub < SUBADCS; sub++) begin
      mon_flags.stuck[sub]   = |code_mon_stuck_bits[sub];
      mon_flags.missing[sub] = |code_mon_missing_codes[sub];
    end
  end

  always_comb begin
    mon_events                     = '0;
    mon_events[MON_EVENT_DEAD]     = events_q.dead;
    mon_events[MON_EVENT_OVR_RATE] = events_q.over_range;
    mon_events[MON_EVENT_FS4]      = events_q.fs4;
    mon_events[MON_EVENT_STUCK]    = code_mon_stuck_event;
    mon_events[MON_EVENT_MISSING]  = code_mon_missing_event;
  end

endmodule
