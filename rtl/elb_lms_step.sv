// Estimator step engine
//
// When windows close we walk one slot per coefficient of the closed loop types, offsets, then
// gains, then skews. A slot reads the voted coefficient, adds or subtracts the step, clamps it
// and asks for the store port in the same cycle, so no other write can land between the read
// and the write. A granted step that makes a snapshot due takes a second cycle to copy the
// voted coefficient into its snapshot word. A slot that loses the port to a write of another
// word tries again on the next cycle, and one that loses it to a write of its own word ends.
module elb_lms_step
  import elb_pkg::*;
#(
    parameter variant_e VARIANT = VARIANT_GOS
) (
    input  logic                                              clk,
    input  logic         [             2:0]                   rst_n,
    input  logic         [  LOOP_TYPES-1:0]                   vote_step_close,
    input  sum_sign_e    [   DECISIONS-1:0]                   vote_step_sign,
    input  logic         [  LOOP_TYPES-1:0]                   vote_step_clear,
    output logic                                              step_vote_done,
    input  logic         [       COEFS-1:0][STORE_DATA_W-1:0] store_step_coef,
    input  logic         [       COEFS-1:0][STORE_DATA_W-1:0] store_step_snap,
    input  logic         [  LOOP_TYPES-1:0][  EXPONENT_W-1:0] cfg_acq,
    input  logic         [  LOOP_TYPES-1:0][  EXPONENT_W-1:0] cfg_track,
    input  logic         [LOCK_COUNT_W-1:0]                   cfg_block_steps,
    input  logic         [LOCK_COUNT_W-1:0]                   cfg_balance,
    input  logic         [LOCK_COUNT_W-1:0]                   cfg_drop,
    input  logic         [LOCK_COUNT_W-1:0]                   cfg_alternations,
    input  logic         [LOCK_COUNT_W-1:0]                   cfg_runaway,
    input  logic         [  LOOP_TYPES-1:0]                   cfg_enable,
    input  logic         [  LOOP_TYPES-1:0]                   cfg_hold,
    output logic                                              step_store_valid,
    output logic         [STORE_ADDR_W-1:0]                   step_store_index,
    output logic         [STORE_DATA_W-1:0]                   step_store_data,
    input  logic                                              store_step_grant,
    input  logic                                              store_write_valid,
    input  logic         [STORE_ADDR_W-1:0]                   store_write_index,
    output coef_status_t [       COEFS-1:0]                   step_coef_status,
    output logic         [  LOOP_TYPES-1:0]                   step_loop_lock,
    output logic                                              step_runaway_event
);

  localparam int unsigned USED_TYPES = (VARIANT == VARIANT_GOS) ? LOOP_TYPES : LOOP_SKEW;
  localparam int unsigned USED_COEFS = USED_TYPES * SUBADCS;
  localparam logic [LOOP_TYPES-1:0] USED_TYPE_MASK = LOOP_TYPES'((1 << USED_TYPES) - 1);

  // Slot arithmetic holds every coefficient format with its sign and a carry
  localparam int unsigned VALUE_W = GAIN_W + 2;
  localparam int unsigned SHIFT_W = 4;
  localparam int unsigned SUB_W = $clog2(SUBADCS);
  localparam int unsigned TYPE_W = $clog2(LOOP_TYPES);
  localparam int unsigned COEF_W = $clog2(COEFS);

  // Common-mode sums of the reference coefficients
  localparam int unsigned GAIN_SUM_W = GAIN_W + SUB_W;
  localparam int unsigned SKEW_SUM_W = SKEW_W + SUB_W;
  localparam logic [GAIN_SUM_W-1:0] GAIN_SUM_CENTRE = GAIN_SUM_W'(GAIN_ONE) << SUB_W;

  typedef logic signed [VALUE_W-1:0] value_t;

  localparam value_t OFFSET_LOW = VALUE_W'(OFFSET_MIN);
  localparam value_t OFFSET_HIGH = VALUE_W'(OFFSET_MAX);
  localparam value_t GAIN_LOW = VALUE_W'(GAIN_MIN);
  localparam value_t GAIN_HIGH = VALUE_W'(GAIN_MAX);
  localparam value_t SKEW_LOW = VALUE_W'(SKEW_MIN);
  localparam value_t SKEW_HIGH = VALUE_W'(SKEW_MAX);
  localparam logic [SUB_W-1:0] SUB_LAST = SUB_W'(SUBADCS - 1);

  // Store words of each slot
  typedef logic [COEFS-1:0][STORE_ADDR_W-1:0] index_table_t;

  function automatic index_table_t index_table(input logic snapshot);
    index_table_t table_value;
    for (int unsigned coef = 0; coef < COEFS; coef++) begin
      table_value[coef] = snapshot ? snap_index(coef) : coef_index(coef);
    end
    return table_value;
  endfunction

  localparam index_table_t COEF_INDEX = index_table(1'b0);
  localparam index_table_t SNAP_INDEX = index_table(1'b1);

  // Sequencer position
  typedef struct packed {
    logic [LOOP_TYPES-1:0] pending;
    logic [SUB_W-1:0]      sub;
    logic                  snap_phase;
  } seq_t;

  localparam seq_t SEQ_RESET = '{pending: '0, sub: '0, snap_phase: 1'b0};

  seq_t                                    seq_q;
  seq_t                                    seq_d;

  // Slot position
  logic      [LOOP_TYPES-1:0]              close;
  logic      [LOOP_TYPES-1:0]              slot_types;
  logic      [LOOP_TYPES-1:0]              slot_type_onehot;
  logic      [    TYPE_W-1:0]              slot_type;
  logic      [    COEF_W-1:0]              slot_coef;
  logic                                    slot_active;
  logic                                    slot_last;

  // Directions
  sum_sign_e [     COEFS-1:0]              coef_dir;
  sum_sign_e                               gain_common_d;
  sum_sign_e                               skew_common_d;
  sum_sign_e                               gain_common_dir;
  sum_sign_e                               skew_common_dir;
  sum_sign_e                               slot_dir;
  logic                                    slot_up;
  logic                                    slot_zero;
  logic                                    slot_idle;

  // Slot arithmetic
  value_t    [     COEFS-1:0]              coef_value;
  value_t    [     COEFS-1:0]              snap_value;
  logic      [     COEFS-1:0][SHIFT_W-1:0] coef_shift;
  logic      [     COEFS-1:0]              coef_runaway_armed;
  logic      [     COEFS-1:0]              coef_due_up;
  logic      [     COEFS-1:0]              coef_due_down;
  value_t                                  slot_value;
  value_t                                  slot_snap;
  value_t                                  slot_step;
  value_t                                  slot_low;
  value_t                                  slot_high;
  value_t                                  up_value;
  value_t                                  down_value;
  value_t                                  up_result;
  value_t                                  down_result;
  value_t                                  snap_result;
  value_t                                  step_result;
  logic                                    up_clamped;
  logic                                    down_clamped;
  logic                                    slot_clamped;
  logic                                    slot_runaway;
  logic                                    slot_snap_due;

  // Port outcome
  logic                                    slot_granted;
  logic                                    slot_lost;
  logic                                    slot_stepped;
  logic                                    slot_end;
  logic                                    snap_next;
  logic      [     COEFS-1:0]              coef_locked;
  logic                                    runaway_q;

  function automatic sum_sign_e negate(input sum_sign_e sign);
    case (sign)
      SUM_POSITIVE: return SUM_NEGATIVE;
      SUM_NEGATIVE: return SUM_POSITIVE;
      default: return SUM_ZERO;
    endcase
  endfunction

  function automatic value_t limit(input value_t value, input value_t low, input value_t high);
    if (value >= high) return high;
    else if (value <= low) return low;
    else return value;
  endfunction

  // Slot position: a close is registered first, so the first slot runs in the cycle after it.
  // A close never arrives while a sequence runs.
  assign close = vote_step_close & USED_TYPE_MASK;
  assign slot_types = seq_q.pending;
  assign slot_active = slot_types != '0;
  assign slot_type_onehot = slot_types & (~slot_types + LOOP_TYPES'(1));

  always_comb begin
    slot_type = '0;
    for (int unsigned loop_type = LOOP_TYPES; loop_type > 0; loop_type--) begin
      if (slot_types[loop_type-1]) begin
        slot_type = TYPE_W'(loop_type - 1);
      end
    end
  end

  assign slot_coef = {slot_type, seq_q.sub};
  assign slot_last = (slot_types == slot_type_onehot) && (seq_q.sub == SUB_LAST);

  // Voted coefficients and snapshots in slot arithmetic form
  for (genvar coef = 0; coef < COEFS; coef++) begin : gen_value
    assign coef_value[coef] = value_t'(store_step_coef[coef][VALUE_W-1:0]);
    assign snap_value[coef] = value_t'(store_step_snap[coef][VALUE_W-1:0]);
  end

  // Common mode of g_0 and s_0, moved against the summed deviation. The direction is registered
  // and so comes from the words of the cycle before, because the sum of four words in front of
  // the slot's adder and clamp does not fit one cycle.
  always_comb begin
    logic [GAIN_SUM_W-1:0] gain_sum;
    gain_sum = '0;
    for (int unsigned sub = 0; sub < SUBADCS; sub++) begin
      gain_sum += GAIN_SUM_W'(store_step_coef[COEF_GAIN0+sub][GAIN_W-1:0]);
    end
    if (gain_sum > GAIN_SUM_CENTRE) begin
      gain_common_d = SUM_NEGATIVE;
    end else if (gain_sum < GAIN_SUM_CENTRE) begin
      gain_common_d = SUM_POSITIVE;
    end else begin
      gain_common_d = SUM_ZERO;
    end
  end

  if (VARIANT == VARIANT_GOS) begin : gen_skew_common
    always_comb begin
      logic signed [SKEW_SUM_W-1:0] skew_sum;
      skew_sum = '0;
      for (int unsigned sub = 0; sub < SUBADCS; sub++) begin
        skew_sum += SKEW_SUM_W'($signed(store_step_coef[COEF_SKEW0+sub][SKEW_W-1:0]));
      end
      if (skew_sum > 0) begin
        skew_common_d = SUM_NEGATIVE;
      end else if (skew_sum < 0) begin
        skew_common_d = SUM_POSITIVE;
      end else begin
        skew_common_d = SUM_ZERO;
      end
    end
  end else begin : gen_no_skew_common
    assign skew_common_d = SUM_ZERO;
  end

  elb_tmr_reg #(
      .WIDTH      (2 * $bits(sum_sign_e)),
      .RESET_VALUE({SUM_ZERO, SUM_ZERO})
  ) u_common_reg (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(1'b1),
      .d     ({gain_common_d, skew_common_d}),
      .q     ({gain_common_dir, skew_common_dir})
  );

  // Step direction of every coefficient
  always_comb begin
    coef_dir = {COEFS{SUM_ZERO}};
    for (int unsigned sub = 0; sub < SUBADCS; sub++) begin
      coef_dir[COEF_OFFSET0+sub] = vote_step_sign[DECISION_OFFSET0+sub];
    end
    coef_dir[COEF_GAIN0] = gain_common_dir;
    for (int unsigned sub = 1; sub < SUBADCS; sub++) begin
      coef_dir[COEF_GAIN0+sub] = vote_step_sign[DECISION_GAIN1+sub-1];
    end
    if (VARIANT == VARIANT_GOS) begin
      coef_dir[COEF_SKEW0] = skew_common_dir;
      for (int unsigned sub = 1; sub < SUBADCS; sub++) begin
        coef_dir[COEF_SKEW0+sub] = negate(vote_step_sign[DECISION_SKEW1+sub-1]);
      end
    end
  end

  assign slot_dir  = coef_dir[slot_coef];
  assign slot_up   = slot_dir == SUM_POSITIVE;
  assign slot_zero = (slot_dir != SUM_POSITIVE) && (slot_dir != SUM_NEGATIVE);

  // A slot of a type that was disabled or held after its window closed does nothing
  assign slot_idle = !cfg_enable[slot_type] || cfg_hold[slot_type];

  // Clamp range of the slot's loop type
  always_comb begin
    case (slot_type)
      TYPE_W'(LOOP_OFFSET): begin
        slot_low  = OFFSET_LOW;
        slot_high = OFFSET_HIGH;
      end
      TYPE_W'(LOOP_GAIN): begin
        slot_low  = GAIN_LOW;
        slot_high = GAIN_HIGH;
      end
      default: begin
        slot_low  = SKEW_LOW;
        slot_high = SKEW_HIGH;
      end
    endcase
  end

  // Both directions are stepped and clamped before the direction is known, because the
  // common-mode direction of g_0 and s_0 settles last.
  assign slot_value = coef_value[slot_coef];
  assign slot_snap = snap_value[slot_coef];
  assign slot_step = value_t'(1) <<< coef_shift[slot_coef];

  assign up_value = slot_value + slot_step;
  assign down_value = slot_value - slot_step;
  assign up_clamped = (up_value >= slot_high) || (up_value <= slot_low);
  assign down_clamped = (down_value >= slot_high) || (down_value <= slot_low);
  assign up_result = limit(up_value, slot_low, slot_high);
  assign down_result = limit(down_value, slot_low, slot_high);
  assign snap_result = limit(slot_snap, slot_low, slot_high);

  assign slot_clamped = slot_up ? up_clamped : down_clamped;
  assign slot_runaway = slot_clamped && coef_runaway_armed[slot_coef];
  assign slot_snap_due = (slot_up ? coef_due_up[slot_coef] : coef_due_down[slot_coef])
                       && !slot_clamped;

  always_comb begin
    if (slot_runaway) begin
      step_result = snap_result;
    end else if (slot_up) begin
      step_result = up_result;
    end else begin
      step_result = down_result;
    end
  end

  // Store request
  assign step_store_valid = slot_active && !slot_idle && (seq_q.snap_phase || !slot_zero);
  assign step_store_index = seq_q.snap_phase ? SNAP_INDEX[slot_coef] : COEF_INDEX[slot_coef];
  assign step_store_data = seq_q.snap_phase ? store_step_coef[slot_coef]
                                            : STORE_DATA_W'(step_result);

  // Port outcome
  assign slot_granted = step_store_valid && store_step_grant;
  assign slot_lost = step_store_valid && !store_step_grant && store_write_valid
                   && (store_write_index == step_store_index);
  assign slot_stepped = slot_granted && !seq_q.snap_phase;
  assign snap_next = slot_stepped && slot_snap_due;

  always_comb begin
    if (seq_q.snap_phase) begin
      slot_end = slot_idle || slot_granted || slot_lost;
    end else begin
      slot_end = slot_idle || slot_zero || slot_lost || (slot_stepped && !slot_snap_due);
    end
  end

  assign step_vote_done = slot_active && slot_end && slot_last;

  // Sequencer
  always_comb begin
    seq_d.pending    = slot_types | close;
    seq_d.sub        = seq_q.sub;
    seq_d.snap_phase = seq_q.snap_phase;
    if (slot_active && slot_end) begin
      seq_d.snap_phase = 1'b0;
      if (seq_q.sub == SUB_LAST) begin
        seq_d.pending = (slot_types & ~slot_type_onehot) | close;
        seq_d.sub     = '0;
      end else begin
        seq_d.sub = seq_q.sub + SUB_W'(1);
      end
    end else if (snap_next) begin
      seq_d.snap_phase = 1'b1;
    end
  end

  elb_tmr_reg #(
      .WIDTH      ($bits(seq_t)),
      .RESET_VALUE(SEQ_RESET)
  ) u_seq_reg (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(1'b1),
      .d     (seq_d),
      .q     (seq_q)
  );

  // Runaway event, one cycle after the restore lands
  elb_tmr_reg #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_runaway_reg (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(1'b1),
      .d     (slot_stepped && slot_runaway),
      .q     (runaway_q)
  );

  assign step_runaway_event = runaway_q;

  // Coefficient states
  for (genvar coef = 0; coef < COEFS; coef++) begin : gen_coef
    localparam int unsigned LOOP_TYPE = coef / SUBADCS;

    if (coef < USED_COEFS) begin : gen_used
      logic coef_step;

      assign coef_step = slot_stepped && (slot_coef == COEF_W'(coef));

      elb_lms_coef #(
          .SHIFT_W(SHIFT_W)
      ) u_coef (
          .clk                    (clk),
          .rst_n                  (rst_n),
          .slot_coef_step         (coef_step),
          .slot_coef_up           (slot_up),
          .slot_coef_clamped      (slot_clamped),
          .slot_coef_runaway      (slot_runaway),
          .vote_coef_clear        (vote_step_clear[LOOP_TYPE]),
          .cfg_acq                (cfg_acq[LOOP_TYPE]),
          .cfg_track              (cfg_track[LOOP_TYPE]),
          .cfg_block_steps        (cfg_block_steps),
          .cfg_balance            (cfg_balance),
          .cfg_drop               (cfg_drop),
          .cfg_alternations       (cfg_alternations),
          .cfg_runaway            (cfg_runaway),
          .coef_slot_shift        (coef_shift[coef]),
          .coef_slot_runaway_armed(coef_runaway_armed[coef]),
          .coef_slot_due_up       (coef_due_up[coef]),
          .coef_slot_due_down     (coef_due_down[coef]),
          .coef_status            (step_coef_status[coef]),
          .coef_locked            (coef_locked[coef])
      );
    end else begin : gen_absent
      assign coef_shift[coef]         = '0;
      assign coef_runaway_armed[coef] = 1'b0;
      assign coef_due_up[coef]        = 1'b0;
      assign coef_due_down[coef]      = 1'b0;
      assign step_coef_status[coef]   = '0;
      assign coef_locked[coef]        = 1'b0;
    end
  end

  // Loop lock
  for (genvar loop_type = 0; loop_type < LOOP_TYPES; loop_type++) begin : gen_lock
    assign step_loop_lock[loop_type] = cfg_enable[loop_type]
                                     && (&coef_locked[loop_type*SUBADCS+:SUBADCS]);
  end

endmodule
