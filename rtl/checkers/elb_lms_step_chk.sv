// Step engine invariants, bound to every elb_lms_step
module elb_lms_step_chk
  import elb_pkg::*;
#(
    parameter variant_e    VARIANT = VARIANT_GOS,
    parameter int unsigned VALUE_W = GAIN_W + 2
) (
    input logic                            clk,
    input logic         [             2:0] rst_n,
    input logic         [  LOOP_TYPES-1:0] vote_step_close,
    input logic         [  LOOP_TYPES-1:0] vote_step_clear,
    input logic                            step_vote_done,
    input logic         [  LOOP_TYPES-1:0] cfg_enable,
    input logic                            step_store_valid,
    input logic         [STORE_ADDR_W-1:0] step_store_index,
    input logic         [STORE_DATA_W-1:0] step_store_data,
    input logic                            store_step_grant,
    input logic                            store_write_valid,
    input logic         [STORE_ADDR_W-1:0] store_write_index,
    input coef_status_t [       COEFS-1:0] step_coef_status,
    input logic         [  LOOP_TYPES-1:0] step_loop_lock,
    input logic                            step_runaway_event,
    input logic         [  LOOP_TYPES-1:0] seq_pending,
    input logic                            seq_snap_phase,
    input logic                            slot_active,
    input logic                            slot_idle,
    input logic                            slot_stepped,
    input logic                            slot_clamped,
    input logic                            slot_runaway,
    input logic signed  [     VALUE_W-1:0] slot_value,
    input logic         [STORE_DATA_W-1:0] slot_coef_word
);

  localparam bit HAS_SKEW = VARIANT == VARIANT_GOS;
  localparam int unsigned USED_TYPES = HAS_SKEW ? LOOP_TYPES : LOOP_SKEW;
  localparam logic [LOOP_TYPES-1:0] USED_TYPE_MASK = LOOP_TYPES'((1 << USED_TYPES) - 1);
  localparam int signed STEP_MAX = 1 << (STEP_UNIT_SHIFT - EXPONENT_MIN);

  logic                           active;
  logic                           step_request;
  logic                           index_is_coef;
  logic                           index_is_snap;
  logic signed [STORE_DATA_W-1:0] step_move;

  assign active = reset_vote(rst_n);

  assign step_request = step_store_valid && !seq_snap_phase;
  assign index_is_coef = coef_word(step_store_index) && (HAS_SKEW || !skew_word(step_store_index));
  assign index_is_snap = !coef_word(
      step_store_index
  ) && (step_store_index < STORE_ADDR_W'(WORD_FRAME_CFG)) && (HAS_SKEW || !skew_word(
      step_store_index
  ));
  assign step_move = $signed(step_store_data) - STORE_DATA_W'(slot_value);

  // Sequences never overlap, because the vote unit settles after each one
  a_close_only_when_idle :
  assert property (@(posedge clk) disable iff (!active)
      (vote_step_close & USED_TYPE_MASK) != '0 |-> seq_pending == '0);

  a_close_of_built_types :
  assert property (@(posedge clk) disable iff (!active) (vote_step_close & ~USED_TYPE_MASK) == '0);

  // Requests
  a_request_in_sequence :
  assert property (@(posedge clk) disable iff (!active) step_store_valid |-> slot_active);

  a_step_to_coefficient :
  assert property (@(posedge clk) disable iff (!active) step_request |-> index_is_coef);

  a_snapshot_to_snapshot :
  assert property (@(posedge clk) disable iff (!active)
      step_store_valid && seq_snap_phase |-> index_is_snap);

  a_step_within_clamp :
  assert property (@(posedge clk) disable iff (!active) step_request |-> word_legal(
      step_store_index, step_store_data
  ));

  a_step_at_most_one_step :
  assert property (@(posedge clk) disable iff (!active) step_request && !slot_runaway && word_legal(
      step_store_index, STORE_DATA_W'(slot_value)
  ) |-> (step_move <= STEP_MAX) && (step_move >= -STEP_MAX));

  a_snapshot_copies_voted :
  assert property (@(posedge clk) disable iff (!active)
      step_store_valid && seq_snap_phase |-> step_store_data == slot_coef_word);

  // Port handshake
  a_grant_needs_request :
  assert property (@(posedge clk) disable iff (!active) store_step_grant |-> step_store_valid);

  a_grant_is_the_write :
  assert property (@(posedge clk) disable iff (!active)
      store_step_grant |-> store_write_valid && (store_write_index == step_store_index));

  a_refused_only_for_other_writer :
  assert property (@(posedge clk) disable iff (!active)
      step_store_valid && !store_step_grant |-> store_write_valid);

  // A slot whose type is disabled or held meanwhile ends without its write
  a_request_held_while_waiting :
  assert property (@(posedge clk) disable iff (!active)
      step_store_valid && !store_step_grant && (store_write_index != step_store_index)
      |=> slot_idle || (step_store_valid && $stable(
      step_store_index
  )));

  // Snapshot cycle follows a granted step of the same slot
  a_snapshot_after_step :
  assert property (@(posedge clk) disable iff (!active) $rose(
      seq_snap_phase
  ) |-> $past(
      slot_stepped && !slot_clamped
  ));

  a_snapshot_in_sequence :
  assert property (@(posedge clk) disable iff (!active) seq_snap_phase |-> seq_pending != '0);

  // End of sequence
  a_done_in_sequence :
  assert property (@(posedge clk) disable iff (!active) step_vote_done |-> slot_active);

  a_done_ends_sequence :
  assert property (@(posedge clk) disable iff (!active)
      step_vote_done |=> (seq_pending == '0) && !seq_snap_phase);

  a_sequence_ends_with_done :
  assert property (@(posedge clk) disable iff (!active) slot_active ##1 !slot_active |-> $past(
      step_vote_done
  ));

  // Runaway
  a_runaway_after_clamped_step :
  assert property (@(posedge clk) disable iff (!active) step_runaway_event |-> $past(
      slot_stepped && slot_clamped && slot_runaway
  ));

  // Lock and status
  for (genvar loop_type = 0; loop_type < LOOP_TYPES; loop_type++) begin : gen_type
    a_lock_needs_enable :
    assert property (@(posedge clk) disable iff (!active)
        step_loop_lock[loop_type] |-> cfg_enable[loop_type]);

    a_lock_all_locked :
    assert property (@(posedge clk) disable iff (!active)
        step_loop_lock[loop_type]
        |-> step_coef_status[loop_type*SUBADCS].locked
            && step_coef_status[loop_type*SUBADCS+1].locked
            && step_coef_status[loop_type*SUBADCS+2].locked
            && step_coef_status[loop_type*SUBADCS+3].locked);

    a_clear_unlocks :
    assert property (@(posedge clk) disable iff (!active)
        vote_step_clear[loop_type] |=> !step_coef_status[loop_type*SUBADCS].locked
        && !step_coef_status[loop_type*SUBADCS+1].locked
        && !step_coef_status[loop_type*SUBADCS+2].locked
        && !step_coef_status[loop_type*SUBADCS+3].locked);
  end

  for (genvar coef = 0; coef < COEFS; coef++) begin : gen_status
    if (!HAS_SKEW && (coef >= COEF_SKEW0)) begin : gen_absent
      a_absent_status_zero :
      assert property (@(posedge clk) disable iff (!active) step_coef_status[coef] == '0);
    end else begin : gen_present
      a_status_reserved_zero :
      assert property (@(posedge clk) disable iff (!active)
          (step_coef_status[coef].reserved_high == '0)
          && (step_coef_status[coef].reserved_low == '0));
    end
  end

  a_no_x :
  assert property (@(posedge clk) disable iff (!active) !$isunknown(
      {
        step_vote_done,
        step_store_valid,
        step_store_index,
        step_store_data,
        step_coef_status,
        step_loop_lock,
        step_runaway_event
      }
  ));

endmodule
