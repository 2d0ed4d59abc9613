// Estimator step engine against a write of its own word in the same cycle
//
// Every input of the step engine is free. Another writer of higher priority may take the
// store port in any cycle, for any word. A slot that loses the port to a write of its own
// word must end, so it is not offered again unless a new window close asks for it.
module elb_step_fv
  import elb_pkg::*;
(
    input logic                                         clk,
    input logic      [    LOOP_TYPES-1:0]               vote_step_close,
    input sum_sign_e [     DECISIONS-1:0]               vote_step_sign,
    input logic      [    LOOP_TYPES-1:0]               vote_step_clear,
    input logic      [         COEFS-1:0][STORE_DATA_W-1:0] store_step_coef,
    input logic      [         COEFS-1:0][STORE_DATA_W-1:0] store_step_snap,
    input logic      [    LOOP_TYPES-1:0][  EXPONENT_W-1:0] cfg_acq,
    input logic      [    LOOP_TYPES-1:0][  EXPONENT_W-1:0] cfg_track,
    input logic      [    LOOP_TYPES-1:0][ DWELL_CFG_W-1:0] cfg_dwell,
    input logic      [CHANGE_COUNT_W-1:0]               cfg_change_length,
    input logic      [CHANGE_COUNT_W-1:0]               cfg_change_bound,
    input logic      [ CENTRE_BAND_W-1:0]               cfg_gain_band,
    input logic      [ CENTRE_BAND_W-1:0]               cfg_skew_band,
    input logic      [  LOCK_COUNT_W-1:0]               cfg_block_steps,
    input logic      [  LOCK_COUNT_W-1:0]               cfg_balance,
    input logic      [  LOCK_COUNT_W-1:0]               cfg_alternations,
    input logic      [  LOCK_COUNT_W-1:0]               cfg_runaway,
    input logic      [    LOOP_TYPES-1:0]               cfg_enable,
    input logic      [    LOOP_TYPES-1:0]               cfg_hold,
    input logic                                         other_valid,
    input logic      [  STORE_ADDR_W-1:0]               other_index
);

  logic                                        started_q = 1'b0;
  logic         [               2:0]           rst_n;
  logic                                        step_vote_done;
  logic                                        step_store_valid;
  logic         [  STORE_ADDR_W-1:0]           step_store_index;
  logic         [  STORE_DATA_W-1:0]           step_store_data;
  logic                                        store_step_grant;
  logic                                        store_write_valid;
  logic         [  STORE_ADDR_W-1:0]           store_write_index;
  logic         [               1:0]           store_write_source;
  coef_status_t [         COEFS-1:0]           step_coef_status;
  coef_gear_t   [         COEFS-1:0]           step_coef_gear;
  logic         [    LOOP_TYPES-1:0]           step_loop_lock;
  logic                                        step_runaway_event;
  logic                                        step_drop_event;

  always_ff @(posedge clk) started_q <= 1'b1;
  assign rst_n = {3{started_q}};

  // Store port: the other writer stands for a recovery or a bridge write
  assign store_step_grant   = step_store_valid && !other_valid;
  assign store_write_valid  = other_valid || step_store_valid;
  assign store_write_index  = other_valid ? other_index : step_store_index;
  assign store_write_source = other_valid ? 2'(REQ_BRIDGE) : 2'(REQ_LMS);

  elb_lms_step #(
      .VARIANT(VARIANT_GOS)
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
      .step_store_valid  (step_store_valid),
      .step_store_index  (step_store_index),
      .step_store_data   (step_store_data),
      .store_step_grant  (store_step_grant),
      .store_write_valid (store_write_valid),
      .store_write_index (store_write_index),
      .store_write_source(store_write_source),
      .step_coef_status  (step_coef_status),
      .step_coef_gear    (step_coef_gear),
      .step_loop_lock    (step_loop_lock),
      .step_runaway_event(step_runaway_event),
      .step_drop_event   (step_drop_event)
  );

  // The slot of the previous cycle, if it lost the port to a write of its own word and no
  // window close asked for it again
  localparam int unsigned SLOT_BITS = 32;

  logic                 dropped_q = 1'b0;
  logic [SLOT_BITS-1:0] dropped_slot_q;

  always_ff @(posedge clk) begin
    dropped_q <= started_q && step_store_valid && other_valid && other_index == step_store_index
               && (u_step.close_slots & u_step.seq_q.select) == '0;
    dropped_slot_q <= SLOT_BITS'(u_step.seq_q.select);
  end

  always_comb begin
    if (started_q) begin
      // The other write wins the port, and the step's write does not land
      if (step_store_valid && other_valid) assert (!store_step_grant);

      // The dropped slot is over: it is neither pending nor offered
      if (dropped_q) begin
        assert ((SLOT_BITS'(u_step.seq_q.pending) & dropped_slot_q) == '0);
        assert (!(step_store_valid && (SLOT_BITS'(u_step.seq_q.select) & dropped_slot_q) != '0));
      end
    end
  end

  // Reachability
  always_ff @(posedge clk) begin
    cover (dropped_q);
  end

endmodule
