// Long-window stuck-bit and missing-code monitor
//
// Over each long window we record, per sub-converter and bit, whether the bit was seen 0 and
// seen 1, and count how often each value of the three LSBs occurs. A beat is reduced to those
// seen bits and bin increments in the cycle after it reaches the ingress register, added into
// the window statistics on the next edge, and the window is judged on the edge after that.
module elb_code_mon
  import elb_pkg::*;
(
    input  logic                                  clk,
    input  logic      [        2:0]               rst_n,
    input  raw_beat_t                             mon_code_beat_s1,
    input  logic                                  mon_code_valid_s1,
    input  logic      [        3:0]               mon_code_long_log,
    output logic      [SUBADCS-1:0][SAMPLE_W-1:0] code_mon_stuck_bits,
    output logic      [SUBADCS-1:0][         7:0] code_mon_missing_codes,
    output logic                                  code_mon_stuck_event,
    output logic                                  code_mon_missing_event
);

  localparam int unsigned FIELD_W = 4;
  localparam int unsigned LOG_W = $clog2(MON_LONG_LOG_MAX + 1);
  localparam int unsigned INDEX_W = MON_LONG_LOG_MAX;
  localparam int unsigned CODE_BITS = 3;
  localparam int unsigned CODES = 1 << CODE_BITS;
  localparam int unsigned INC_W = $clog2(GROUPS + 1);

  // A bin only has to be compared with its share of a quarter, 2^(l-3), so it saturates just
  // above the largest one.
  localparam int unsigned HIST_W = MON_LONG_LOG_MAX - CODE_BITS + 1;
  localparam logic [LOG_W-1:0] LONG_LOG_MIN = LOG_W'(MON_LONG_LOG_MIN);
  localparam logic [LOG_W-1:0] LONG_LOG_RESET = LOG_W'(MON_CFG_RESET[MON_CFG_LONG_LSB+:FIELD_W]);

  typedef logic [SUBADCS-1:0][SAMPLE_W-1:0] bit_set_t;
  typedef logic [SUBADCS-1:0][CODES-1:0][INC_W-1:0] code_inc_t;
  typedef logic [SUBADCS-1:0][CODES-1:0][HIST_W-1:0] code_hist_t;
  typedef logic [SUBADCS-1:0][CODES-1:0] code_set_t;

  // Window position of a beat, carried down the pipeline
  typedef struct packed {
    logic             valid;
    logic             first;
    logic             last;
    logic [LOG_W-1:0] log;
  } long_ctrl_t;

  localparam long_ctrl_t LONG_CTRL_RESET = '{valid: 1'b0, first: 1'b0, last: 1'b0, log: '0};

  // Window to judge on the next edge, with its length
  typedef struct packed {
    logic             eval;
    logic [LOG_W-1:0] log;
  } eval_ctrl_t;

  localparam eval_ctrl_t EVAL_CTRL_RESET = '{eval: 1'b0, log: '0};

  // Window counter
  logic       [INDEX_W-1:0] index_q;
  logic       [INDEX_W-1:0] index_d;
  logic       [  LOG_W-1:0] log_q;
  logic       [  LOG_W-1:0] log_d;
  logic       [  LOG_W-1:0] cfg_log;
  logic       [INDEX_W-1:0] last_index;
  logic                     window_start;
  long_ctrl_t               ctrl_s1;
  long_ctrl_t               ctrl_s2;
  eval_ctrl_t               ctrl_s2_eval;
  eval_ctrl_t               ctrl_s3;

  // Per-beat reduction and window statistics
  bit_set_t                 seen_one_s1;
  bit_set_t                 seen_zero_s1;
  code_inc_t                code_inc_s1;
  bit_set_t                 seen_one_s2;
  bit_set_t                 seen_zero_s2;
  code_inc_t                code_inc_s2;
  bit_set_t                 seen_one_s3;
  bit_set_t                 seen_zero_s3;
  code_hist_t               code_hist_s3;
  code_hist_t               code_hist_d;

  // Window results
  bit_set_t                 stuck_d;
  code_set_t                missing_d;
  logic       [ HIST_W-1:0] missing_level;
  bit_set_t                 stuck_q;
  code_set_t                missing_q;
  logic       [        1:0] events_d;
  logic       [        1:0] events_q;

  // Legal long window only, so the counter and the missing level always agree. The field
  // cannot exceed the longest legal window.
  always_comb begin
    cfg_log = mon_code_long_log;
    if (cfg_log < LONG_LOG_MIN) begin
      cfg_log = LONG_LOG_MIN;
    end
  end

  // Position of the beat in the ingress register
  assign last_index = INDEX_W'((32'd1 << log_q) - 32'd1);

  always_comb begin
    ctrl_s1.valid = mon_code_valid_s1;
    ctrl_s1.first = index_q == '0;
    ctrl_s1.last  = index_q == last_index;
    ctrl_s1.log   = log_q;
  end

  // The first beat after reset starts a window, whatever the counter held
  assign index_d = (!mon_code_valid_s1 || ctrl_s1.last) ? '0 : index_q + INDEX_W'(1);
  assign window_start = index_d == '0;
  assign log_d = cfg_log;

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
      .RESET_VALUE(LONG_LOG_RESET)
  ) u_log_reg (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(window_start),
      .d     (log_d),
      .q     (log_q)
  );

  elb_tmr_reg #(
      .WIDTH      ($bits(long_ctrl_t)),
      .RESET_VALUE(LONG_CTRL_RESET)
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

  // Beat reduction
  always_comb begin
    seen_one_s1  = '0;
    seen_zero_s1 = '0;
    code_inc_s1  = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      seen_one_s1[lane%SUBADCS]  = seen_one_s1[lane%SUBADCS] | mon_code_beat_s1[lane];
      seen_zero_s1[lane%SUBADCS] = seen_zero_s1[lane%SUBADCS] | ~mon_code_beat_s1[lane];
      for (int code = 0; code < CODES; code++) begin
        if (mon_code_beat_s1[lane][CODE_BITS-1:0] == CODE_BITS'(code)) begin
          code_inc_s1[lane%SUBADCS][code] = code_inc_s1[lane%SUBADCS][code] + INC_W'(1);
        end
      end
    end
  end

  // Loaded by the first beat of every window, so no reset, as in the short-window sums
  always_ff @(posedge clk) begin
    if (ctrl_s1.valid) begin
      seen_one_s2  <= seen_one_s1;
      seen_zero_s2 <= seen_zero_s1;
      code_inc_s2  <= code_inc_s1;
    end
  end

  // Window statistics, restarted by the first beat of a window
  always_comb begin
    for (int sub = 0; sub < SUBADCS; sub++) begin
      for (int code = 0; code < CODES; code++) begin
        logic [HIST_W:0] sum;
        sum = (ctrl_s2.first ? '0 : {1'b0, code_hist_s3[sub][code]})
            + (HIST_W + 1)'(code_inc_s2[sub][code]);
        code_hist_d[sub][code] = sum[HIST_W] ? '1 : sum[HIST_W-1:0];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ctrl_s2.valid) begin
      seen_one_s3  <= ctrl_s2.first ? seen_one_s2 : (seen_one_s3 | seen_one_s2);
      seen_zero_s3 <= ctrl_s2.first ? seen_zero_s2 : (seen_zero_s3 | seen_zero_s2);
      code_hist_s3 <= code_hist_d;
    end
  end

  // Judgement of a finished window
  assign missing_level = HIST_W'(32'd1 << (ctrl_s3.log - LOG_W'(CODE_BITS)));

  always_comb begin
    stuck_d = ~(seen_one_s3 & seen_zero_s3);
    for (int sub = 0; sub < SUBADCS; sub++) begin
      for (int code = 0; code < CODES; code++) begin
        missing_d[sub][code] = code_hist_s3[sub][code] < missing_level;
      end
    end
  end

  assign events_d = {ctrl_s3.eval && (|missing_d), ctrl_s3.eval && (|stuck_d)};

  elb_tmr_reg #(
      .WIDTH      ($bits(bit_set_t)),
      .RESET_VALUE('0)
  ) u_stuck_reg (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(ctrl_s3.eval),
      .d     (stuck_d),
      .q     (stuck_q)
  );

  elb_tmr_reg #(
      .WIDTH      ($bits(code_set_t)),
      .RESET_VALUE('0)
  ) u_missing_reg (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(ctrl_s3.eval),
      .d     (missing_d),
      .q     (missing_q)
  );

  elb_tmr_reg #(
      .WIDTH      (2),
      .RESET_VALUE('0)
  ) u_events_reg (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(1'b1),
      .d     (events_d),
      .q     (events_q)
  );

  assign code_mon_stuck_bits    = stuck_q;
  assign code_mon_missing_codes = missing_q;
  assign code_mon_stuck_event   = events_q[0];
  assign code_mon_missing_event = events_q[1];

endmodule
