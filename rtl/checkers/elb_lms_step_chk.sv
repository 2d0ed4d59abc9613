// Step engine invariants, bound to every elb_lms_step
module elb_lms_step_chk
  import elb_pkg::*;
#(
    parameter variant_e    VARIANT = VARIANT_GOS,
    parameter int unsigned VALUE_W = GAIN_W + 2,
    parameter int unsigned SLOTS   = 18
) (
    input logic                                                clk,
    input logic         [               2:0]                   rst_n,
    input logic         [    LOOP_TYPES-1:0]                   vote_step_close,
    input logic         [    LOOP_TYPES-1:0]                   vote_step_clear,
    input logic                                                step_vote_done,
    input logic         [    LOOP_TYPES-1:0]                   cfg_enable,
    input logic         [    LOOP_TYPES-1:0][  EXPONENT_W-1:0] cfg_acq,
    input logic         [    LOOP_TYPES-1:0][  EXPONENT_W-1:0] cfg_track,
    input logic         [    LOOP_TYPES-1:0][ DWELL_CFG_W-1:0] cfg_dwell,
    input logic         [CHANGE_COUNT_W-1:0]                   cfg_change_length,
    input logic                                                step_store_valid,
    input logic         [  STORE_ADDR_W-1:0]                   step_store_index,
    input logic         [  STORE_DATA_W-1:0]                   step_store_data,
    input logic                                                store_step_grant,
    input logic                                                store_write_valid,
    input logic         [  STORE_ADDR_W-1:0]                   store_write_index,
    input logic         [               1:0]                   store_write_source,
    input coef_status_t [         COEFS-1:0]                   step_coef_status,
    input coef_gear_t   [         COEFS-1:0]                   step_coef_gear,
    input logic         [    LOOP_TYPES-1:0]                   step_loop_lock,
    input logic                                                step_runaway_event,
    input logic                                                step_drop_event,
    input logic         [         SLOTS-1:0]                   seq_pending,
    input logic         [         SLOTS-1:0]                   seq_select,
    input logic                                                seq_snap_phase,
    input logic                                                slot_active,
    input logic                                                slot_idle,
    input logic                                                slot_stepped,
    input logic                                                slot_decided,
    input logic                                                slot_centring,
    input logic                                                slot_reference,
    input logic                                                slot_clamped,
    input logic                                                slot_runaway,
    input logic                                                slot_drop,
    input logic signed  [       VALUE_W-1:0]                   slot_value,
    input logic         [         COEFS-1:0][STORE_DATA_W-1:0] store_step_coef,
    input logic         [         COEFS-1:0]                   coef_step,
    input logic         [         COEFS-1:0]                   coef_reset,
    input coef_fsm_t    [         COEFS-1:0]                   coef_state
);

  localparam bit HAS_SKEW = VARIANT == VARIANT_GOS;
  localparam int unsigned USED_TYPES = HAS_SKEW ? LOOP_TYPES : LOOP_SKEW;
  localparam logic [LOOP_TYPES-1:0] USED_TYPE_MASK = LOOP_TYPES'((1 << USED_TYPES) - 1);
  localparam int signed STEP_MAX = 1 << (STEP_UNIT_SHIFT - EXPONENT_MIN);

  // Slot of the g_0 centring step, after the four offsets and three gains
  localparam logic [SLOTS-1:0] GAIN_REFERENCE = SLOTS'(1) << (2 * SUBADCS - 1);

  logic                                        active;
  logic                                        step_request;
  logic                                        index_is_coef;
  logic                                        index_is_snap;
  logic signed [STORE_DATA_W-1:0]              step_move;
  logic        [STORE_DATA_W-1:0]              snapshot_source;

  // Terms of each coefficient, kept in module-level arrays. Verilator reads a signal declared in
  // a generate block from the first block's copy inside $past and $stable and in the antecedent
  // of |=>, so the properties below use no generate-local signals.
  logic        [       COEFS-1:0][   GEAR_W:0] acq_plus_gear;
  logic        [       COEFS-1:0][DWELL_W+7:0] dwell_limit;
  logic        [       COEFS-1:0]              drop_step;
  logic        [       COEFS-1:0]              runaway_step;
  coef_fsm_t   [       COEFS-1:0]              state;

  assign active = reset_vote(rst_n);
  assign state = coef_state;

  assign step_request = step_store_valid && !seq_snap_phase;
  assign index_is_coef = coef_word(step_store_index) && (HAS_SKEW || !skew_word(step_store_index));
  assign index_is_snap = !coef_word(
      step_store_index
  ) && (step_store_index < STORE_ADDR_W'(WORD_FRAME_CFG)) && (HAS_SKEW || !skew_word(
      step_store_index
  ));
  assign step_move = $signed(step_store_data) - STORE_DATA_W'(slot_value);

  // Voted coefficient of the snapshot word being written
  always_comb begin
    snapshot_source = '0;
    for (int unsigned coef = 0; coef < COEFS; coef++) begin
      if (snap_index(coef) == step_store_index) snapshot_source = store_step_coef[coef];
    end
  end

  // Sequences never overlap, because the vote unit settles after each one
  a_close_only_when_idle :
  assert property (@(posedge clk) disable iff (!active)
      (vote_step_close & USED_TYPE_MASK) != '0 |-> seq_pending == '0);

  a_close_of_built_types :
  assert property (@(posedge clk) disable iff (!active) (vote_step_close & ~USED_TYPE_MASK) == '0);

  // One slot at a time, and it is the first pending one
  a_one_slot :
  assert property (@(posedge clk) disable iff (!active) $onehot0(seq_select));

  a_slot_is_lowest_pending :
  assert property (@(posedge clk) disable iff (!active)
      seq_select == (seq_pending & (~seq_pending + SLOTS'(1))));

  // At most one coefficient state loads a step per cycle, and only in a decision slot
  a_one_state_step :
  assert property (@(posedge clk) disable iff (!active) $onehot0(coef_step));

  a_centring_steps_no_state :
  assert property (@(posedge clk) disable iff (!active) slot_centring |-> coef_step == '0);

  a_centring_writes_gain_or_skew :
  assert property (@(posedge clk) disable iff (!active)
      slot_centring && step_store_valid && !seq_snap_phase |-> coef_word(
      step_store_index
  ) && word_kind(
      step_store_index
  ) != KIND_OFFSET);

  // Only g_0 has a reference snapshot, and s_0 snapshots through its own loop state
  a_reference_snapshot_word :
  assert property (@(posedge clk) disable iff (!active)
      slot_centring && step_store_valid && seq_snap_phase
      |-> step_store_index == snap_index(
      COEF_GAIN0
  ));

  a_reference_is_gain :
  assert property (@(posedge clk) disable iff (!active)
      slot_reference |-> (seq_select & GAIN_REFERENCE) != '0);

  a_centring_no_runaway_or_drop :
  assert property (@(posedge clk) disable iff (!active)
      slot_centring |-> !slot_decided && (!seq_snap_phase || slot_reference));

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
      step_store_valid && seq_snap_phase |-> step_store_data == snapshot_source);

  // Port handshake
  a_grant_needs_request :
  assert property (@(posedge clk) disable iff (!active) store_step_grant |-> step_store_valid);

  a_grant_is_the_write :
  assert property (@(posedge clk) disable iff (!active)
      store_step_grant |-> store_write_valid && (store_write_index == step_store_index)
      && (store_write_source == 2'(REQ_LMS)));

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

  // Snapshot cycle follows a granted, unclamped decision step of the same slot
  a_snapshot_after_step :
  assert property (@(posedge clk) disable iff (!active) $rose(
      seq_snap_phase
  ) |-> $past(
      (slot_decided && !slot_clamped) || (slot_reference && !slot_idle)
  ) && $stable(
      seq_select
  ));

  // A reference snapshot needs every decision-driven gain LOCKED
  a_reference_snapshot_when_settled :
  assert property (@(posedge clk) disable iff (!active) $rose(
      seq_snap_phase
  ) && slot_reference |-> $past(
      (seq_select & GAIN_REFERENCE) != '0 && step_coef_status[COEF_GAIN0+1].locked
      && step_coef_status[COEF_GAIN0+2].locked && step_coef_status[COEF_GAIN0+3].locked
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

  // Events
  a_runaway_after_clamped_step :
  assert property (@(posedge clk) disable iff (!active) step_runaway_event |-> $past(
      slot_decided && slot_clamped && slot_runaway
  ));

  a_drop_after_decision_step :
  assert property (@(posedge clk) disable iff (!active) step_drop_event |-> $past(
      slot_decided && slot_drop && !slot_runaway
  ));

  a_one_event_per_step :
  assert property (@(posedge clk) disable iff (!active) !(step_drop_event && step_runaway_event));

  // Lock and status
  for (genvar loop_type = 0; loop_type < LOOP_TYPES; loop_type++) begin : gen_type
    a_lock_needs_enable :
    assert property (@(posedge clk) disable iff (!active)
        step_loop_lock[loop_type] |-> cfg_enable[loop_type]);

    a_lock_all_locked :
    assert property (@(posedge clk) disable iff (!active)
        step_loop_lock[loop_type]
        |-> step_coef_status[loop_type*SUBADCS+1].locked
            && step_coef_status[loop_type*SUBADCS+2].locked
            && step_coef_status[loop_type*SUBADCS+3].locked
            && (loop_type == LOOP_GAIN || step_coef_status[loop_type*SUBADCS].locked));

    a_clear_unlocks :
    assert property (@(posedge clk) disable iff (!active)
        vote_step_clear[loop_type] |=> !step_coef_status[loop_type*SUBADCS].locked
        && !step_coef_status[loop_type*SUBADCS+1].locked
        && !step_coef_status[loop_type*SUBADCS+2].locked
        && !step_coef_status[loop_type*SUBADCS+3].locked);
  end

  for (genvar coef = 0; coef < COEFS; coef++) begin : gen_coef
    localparam int unsigned LOOP_TYPE = coef / SUBADCS;
    localparam logic STATELESS = (LOOP_TYPE == LOOP_GAIN && coef % SUBADCS == 0)
                               || (!HAS_SKEW && LOOP_TYPE == LOOP_SKEW);
    localparam logic [STORE_ADDR_W-1:0] INDEX = coef_index(coef);

    if (STATELESS) begin : gen_stateless
      assign acq_plus_gear[coef] = '0;
      assign dwell_limit[coef]   = '0;
      assign drop_step[coef]     = 1'b0;
      assign runaway_step[coef]  = 1'b0;

      a_stateless_reads_zero :
      assert property (@(posedge clk) disable iff (!active)
          step_coef_status[coef] == '0 && step_coef_gear[coef] == '0);

      a_stateless_never_steps :
      assert property (@(posedge clk) disable iff (!active) !coef_step[coef]);
    end else begin : gen_state
      assign acq_plus_gear[coef] = (GEAR_W + 1)'(cfg_acq[LOOP_TYPE])
                                 + (GEAR_W + 1)'(state[coef].gear);
      assign dwell_limit[coef] = (DWELL_W + 8)'(cfg_dwell[LOOP_TYPE]) << state[coef].gear;
      assign drop_step[coef] = coef_step[coef] && slot_drop && !slot_runaway && !coef_reset[coef];
      assign runaway_step[coef] = coef_step[coef] && slot_runaway && !coef_reset[coef];

      a_status_reserved_zero :
      assert property (@(posedge clk) disable iff (!active)
          (step_coef_status[coef].reserved_high == '0)
          && (step_coef_status[coef].reserved_low == '0)
          && (step_coef_gear[coef].reserved_high == '0)
          && (step_coef_gear[coef].reserved_low == '0));

      // The state moves only on its own decision step or a return to reset
      a_state_only_by_step :
      assert property (@(posedge clk) disable iff (!active)
          !coef_step[coef] && !coef_reset[coef] |=> $stable(
          coef_state[coef]
      ));

      a_reset_clears_state :
      assert property (@(posedge clk) disable iff (!active)
          coef_reset[coef] |=> coef_state[coef] == COEF_FSM_RESET);

      a_runaway_clears_state :
      assert property (@(posedge clk) disable iff (!active)
          runaway_step[coef] |=> coef_state[coef] == COEF_FSM_RESET);

      a_bridge_write_resets :
      assert property (@(posedge clk) disable iff (!active)
          store_write_valid && store_write_source == 2'(REQ_BRIDGE) && store_write_index == INDEX
          |-> coef_reset[coef]);

      // Gears stay within the exponent range and rise only while a + gear < t
      a_gear_in_range :
      assert property (@(posedge clk) disable iff (!active) state[coef].gear <= GEAR_W'(GEAR_MAX));

      a_gear_rises_below_track :
      assert property (@(posedge clk) disable iff (!active)
          coef_step[coef] && !coef_reset[coef] ##1 state[coef].gear > $past(
          state[coef].gear
      ) |-> $past(
          acq_plus_gear[coef] < (GEAR_W + 1)'(cfg_track[LOOP_TYPE])
      ) && state[coef].gear == $past(
          state[coef].gear
      ) + GEAR_W'(1) && state[coef].dwell == '0);

      // After a step the dwell stands below D * 2^gear
      a_dwell_below_limit :
      assert property (@(posedge clk) disable iff (!active)
          coef_step[coef] && !coef_reset[coef] |=> state[coef].dwell == '0 || (DWELL_W + 8)'(
          state[coef].dwell
      ) < $past(
          dwell_limit[coef]
      ));

      a_dwell_stops_at_track :
      assert property (@(posedge clk) disable iff (!active)
          coef_step[coef] && !coef_reset[coef] && acq_plus_gear[coef] >= (GEAR_W + 1)'(
          cfg_track[LOOP_TYPE]
      ) |=> state[coef].dwell == '0);

      // ACQUIRE keeps the gear, the dwell and the change block at zero
      a_acquire_at_gear_zero :
      assert property (@(posedge clk) disable iff (!active)
          state[coef].state == COEF_ACQUIRE
          |-> state[coef].gear == '0 && state[coef].dwell == '0
          && state[coef].change_steps == '0 && state[coef].change_net == '0);

      a_change_block_bounded :
      assert property (@(posedge clk) disable iff (!active)
          (state[coef].change_net >= 0 ? state[coef].change_net : -state[coef].change_net)
          <= (CHANGE_NET_W)'(state[coef].change_steps));

      // Drops
      a_drop_only_locked :
      assert property (@(posedge clk) disable iff (!active)
          drop_step[coef] |-> state[coef].state == COEF_LOCKED
          && (CHANGE_COUNT_W + 1)'(state[coef].change_steps) + 1 >= (CHANGE_COUNT_W + 1)'(
          cfg_change_length
      ));

      a_drop_at_gear_zero_acquires :
      assert property (@(posedge clk) disable iff (!active)
          drop_step[coef] && state[coef].gear == '0
          |=> state[coef].state == COEF_ACQUIRE && state[coef].alt_run == '0
          && state[coef].lock_steps == '0 && state[coef].lock_net == '0);

      a_drop_falls_one_gear :
      assert property (@(posedge clk) disable iff (!active)
          drop_step[coef] && state[coef].gear != '0
          |=> state[coef].state == COEF_LOCKED && state[coef].dwell == '0
          && state[coef].gear == $past(
          state[coef].gear
      ) - GEAR_W'(1));

      a_drop_counted :
      assert property (@(posedge clk) disable iff (!active)
          drop_step[coef] |=> state[coef].drops == (($past(
          state[coef].drops
      ) == '1) ? '1 : $past(
          state[coef].drops
      ) + 1'b1));

      // Only the returns to reset (a clear, an APB write, a runaway) take the count down
      a_drops_only_rise :
      assert property (@(posedge clk) disable iff (!active)
          !coef_reset[coef] && !runaway_step[coef] |=> state[coef].drops >= $past(
          state[coef].drops
      ));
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
        step_coef_gear,
        step_loop_lock,
        step_runaway_event,
        step_drop_event
      }
  ));

endmodule
