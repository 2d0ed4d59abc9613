// LMS estimator: window votes and the step engine, configured from the voted store words
module elb_lms
  import elb_pkg::*;
#(
    parameter variant_e VARIANT = VARIANT_GOS
) (
    input  logic                                              clk,
    input  logic         [             2:0]                   rst_n,
    input  out_beat_t                                         corr_lms_beat,
    input  beat_flags_t                                       corr_lms_flags,
    input  logic                                              mon_lms_gate,
    // Only the fields below are read from the store words
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic         [ STORE_WORDS-1:0][STORE_DATA_W-1:0] store_lms_word,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                              lms_store_valid,
    output logic         [STORE_ADDR_W-1:0]                   lms_store_index,
    output logic         [STORE_DATA_W-1:0]                   lms_store_data,
    input  logic                                              store_lms_grant,
    input  logic                                              store_write_valid,
    input  logic         [STORE_ADDR_W-1:0]                   store_write_index,
    input  logic         [             1:0]                   store_write_source,
    output coef_status_t [       COEFS-1:0]                   lms_coef_status,
    output coef_gear_t   [       COEFS-1:0]                   lms_coef_gear,
    output logic         [  LOOP_TYPES-1:0]                   lms_loop_lock,
    output logic                                              lms_runaway_event,
    output logic                                              lms_drop_event
);

  localparam int unsigned USED_TYPES = (VARIANT == VARIANT_GOS) ? LOOP_TYPES : LOOP_SKEW;
  localparam logic [LOOP_TYPES-1:0] USED_TYPE_MASK = LOOP_TYPES'((1 << USED_TYPES) - 1);
  localparam int unsigned DWELL_FIELD_W = 10;

  logic      [    LOOP_TYPES-1:0]                   cfg_enable;
  logic      [    LOOP_TYPES-1:0]                   cfg_hold;
  logic      [    LOOP_TYPES-1:0][  EXPONENT_W-1:0] cfg_acq;
  logic      [    LOOP_TYPES-1:0][  EXPONENT_W-1:0] cfg_track;
  logic      [  LOCK_COUNT_W-1:0]                   cfg_block_steps;
  logic      [  LOCK_COUNT_W-1:0]                   cfg_balance;
  logic      [    LOOP_TYPES-1:0][ DWELL_CFG_W-1:0] cfg_dwell;
  logic      [CHANGE_COUNT_W-1:0]                   cfg_change_length;
  logic      [CHANGE_COUNT_W-1:0]                   cfg_change_bound;
  logic      [ CENTRE_BAND_W-1:0]                   cfg_gain_band;
  logic      [ CENTRE_BAND_W-1:0]                   cfg_skew_band;
  alpha_cfg_t                                       cfg_alpha;
  logic      [  LOCK_COUNT_W-1:0]                   cfg_alternations;
  logic      [  LOCK_COUNT_W-1:0]                   cfg_runaway;
  logic      [         COEFS-1:0][STORE_DATA_W-1:0] store_step_coef;
  logic      [         COEFS-1:0][STORE_DATA_W-1:0] store_step_snap;

  logic      [    LOOP_TYPES-1:0]                   vote_step_close;
  sum_sign_e [     DECISIONS-1:0]                   vote_step_sign;
  logic      [    LOOP_TYPES-1:0]                   vote_step_clear;
  logic                                             step_vote_done;

  // Loop control
  assign cfg_enable = store_lms_word[WORD_LOOP_CTRL][LOOP_CTRL_ENABLE_LSB+:LOOP_TYPES]
                    & USED_TYPE_MASK;
  assign cfg_hold = store_lms_word[WORD_LOOP_CTRL][LOOP_CTRL_HOLD_LSB+:LOOP_TYPES] & USED_TYPE_MASK;

  // Step exponents and dwells, one field per loop type
  for (genvar loop_type = 0; loop_type < LOOP_TYPES; loop_type++) begin : gen_exponent
    assign cfg_acq[loop_type] =
        store_lms_word[WORD_LOOP_ACQ][loop_type*LOOP_EXP_FIELD_W+:EXPONENT_W];
    assign cfg_track[loop_type] =
        store_lms_word[WORD_LOOP_TRACK][loop_type*LOOP_EXP_FIELD_W+:EXPONENT_W];
    assign cfg_dwell[loop_type] =
        store_lms_word[WORD_DWELL_CFG][loop_type*DWELL_FIELD_W+:DWELL_CFG_W];
  end

  // Change detection and centring
  assign cfg_change_length = store_lms_word[WORD_CHANGE_CFG][CHANGE_CFG_LENGTH_LSB+:CHANGE_COUNT_W];
  assign cfg_change_bound = store_lms_word[WORD_CHANGE_CFG][CHANGE_CFG_BOUND_LSB+:CHANGE_COUNT_W];
  assign cfg_gain_band = store_lms_word[WORD_CENTRE_CFG][CENTRE_CFG_GAIN_LSB+:CENTRE_BAND_W];
  assign cfg_skew_band = store_lms_word[WORD_CENTRE_CFG][CENTRE_CFG_SKEW_LSB+:CENTRE_BAND_W];
  assign cfg_alpha = alpha_terms(store_lms_word[WORD_ALPHA_CFG]);

  // Lock and runaway limits
  assign cfg_block_steps = store_lms_word[WORD_LOCK_CFG][LOCK_CFG_STEPS_LSB+:LOCK_COUNT_W];
  assign cfg_balance = store_lms_word[WORD_LOCK_CFG][LOCK_CFG_BALANCE_LSB+:LOCK_COUNT_W];
  assign cfg_alternations = store_lms_word[WORD_LOCK_CFG][LOCK_CFG_ALT_LSB+:LOCK_COUNT_W];
  assign cfg_runaway = store_lms_word[WORD_RUNAWAY_CFG][LOCK_COUNT_W-1:0];

  // Coefficients and snapshots in slot order
  for (genvar coef = 0; coef < COEFS; coef++) begin : gen_coef_word
    assign store_step_coef[coef] = store_lms_word[coef_index(coef)];
    assign store_step_snap[coef] = store_lms_word[snap_index(coef)];
  end

  elb_lms_vote #(
      .VARIANT(VARIANT)
  ) u_vote (
      .clk            (clk),
      .rst_n          (rst_n),
      .corr_lms_beat  (corr_lms_beat),
      .corr_lms_flags (corr_lms_flags),
      .mon_lms_gate   (mon_lms_gate),
      .cfg_enable     (cfg_enable),
      .cfg_hold       (cfg_hold),
      .cfg_alpha      (cfg_alpha),
      .step_vote_done (step_vote_done),
      .vote_step_close(vote_step_close),
      .vote_step_sign (vote_step_sign),
      .vote_step_clear(vote_step_clear)
  );

  elb_lms_step #(
      .VARIANT(VARIANT)
  ) u_step (
      .clk               (clk),
      .rst_n             (rst_n),
      .vote_step_close   (vote_step_close),
      .vote_step_sign    (vote_step_sign),
      .vote_step_clear   (vote_step_clear),
      .step_vote_done    (step_vote_done),
      .store_step_coef   (store_step_coef),
      .store_step_snap   (store_step_snap),
      .cfg_acq           (cfg_acq),
      .cfg_track         (cfg_track),
      .cfg_dwell         (cfg_dwell),
      .cfg_change_length (cfg_change_length),
      .cfg_change_bound  (cfg_change_bound),
      .cfg_gain_band     (cfg_gain_band),
      .cfg_skew_band     (cfg_skew_band),
      .cfg_block_steps   (cfg_block_steps),
      .cfg_balance       (cfg_balance),
      .cfg_alternations  (cfg_alternations),
      .cfg_runaway       (cfg_runaway),
      .cfg_enable        (cfg_enable),
      .cfg_hold          (cfg_hold),
      .step_store_valid  (lms_store_valid),
      .step_store_index  (lms_store_index),
      .step_store_data   (lms_store_data),
      .store_step_grant  (store_lms_grant),
      .store_write_valid (store_write_valid),
      .store_write_index (store_write_index),
      .store_write_source(store_write_source),
      .step_coef_status  (lms_coef_status),
      .step_coef_gear    (lms_coef_gear),
      .step_loop_lock    (lms_loop_lock),
      .step_runaway_event(lms_runaway_event),
      .step_drop_event   (lms_drop_event)
  );

endmodule
