// Estimator step engine
//
// When windows close we walk the slots of the closed loop types: the decision slots of offsets
// 0..3, gains 1..3 and skews 0..3, each gain and skew group followed by four centring slots
// that move the whole set by one common step. A slot reads the voted coefficient, adds or
// subtracts its step, clamps and asks for the store port in the same cycle, so no other write
// can land between the read and the write. A granted decision step that makes a snapshot due,
// and the centring slot of g_0 once every gain is LOCKED, take a second cycle to copy the
// voted coefficient into its snapshot word. A slot that loses the port to a write of
// another word tries again on the next cycle, and one that loses it to a write of its own word
// ends.
//
// The slot is a registered one-hot select. Every voted coefficient is compared with its range
// moved by its own step ahead of the slot mux, which then only picks the outcome.
module elb_lms_step
  import elb_pkg::*;
#(
    parameter variant_e VARIANT = VARIANT_GOS
) (
    input  logic                                                clk,
    input  logic         [               2:0]                   rst_n,
    input  logic         [    LOOP_TYPES-1:0]                   vote_step_close,
    input  sum_sign_e    [     DECISIONS-1:0]                   vote_step_sign,
    input  logic         [    LOOP_TYPES-1:0]                   vote_step_clear,
    output logic                                                step_vote_done,
    input  logic         [         COEFS-1:0][STORE_DATA_W-1:0] store_step_coef,
    input  logic         [         COEFS-1:0][STORE_DATA_W-1:0] store_step_snap,
    input  logic         [    LOOP_TYPES-1:0][  EXPONENT_W-1:0] cfg_acq,
    input  logic         [    LOOP_TYPES-1:0][  EXPONENT_W-1:0] cfg_track,
    input  logic         [    LOOP_TYPES-1:0][ DWELL_CFG_W-1:0] cfg_dwell,
    input  logic         [CHANGE_COUNT_W-1:0]                   cfg_change_length,
    input  logic         [CHANGE_COUNT_W-1:0]                   cfg_change_bound,
    input  logic         [ CENTRE_BAND_W-1:0]                   cfg_gain_band,
    input  logic         [ CENTRE_BAND_W-1:0]                   cfg_skew_band,
    input  logic         [  LOCK_COUNT_W-1:0]                   cfg_block_steps,
    input  logic         [  LOCK_COUNT_W-1:0]                   cfg_balance,
    input  logic         [  LOCK_COUNT_W-1:0]                   cfg_alternations,
    input  logic         [  LOCK_COUNT_W-1:0]                   cfg_runaway,
    input  logic         [    LOOP_TYPES-1:0]                   cfg_enable,
    input  logic         [    LOOP_TYPES-1:0]                   cfg_hold,
    output logic                                                step_store_valid,
    output logic         [  STORE_ADDR_W-1:0]                   step_store_index,
    output logic         [  STORE_DATA_W-1:0]                   step_store_data,
    input  logic                                                store_step_grant,
    input  logic                                                store_write_valid,
    input  logic         [  STORE_ADDR_W-1:0]                   store_write_index,
    input  logic         [               1:0]                   store_write_source,
    output coef_status_t [         COEFS-1:0]                   step_coef_status,
    output coef_gear_t   [         COEFS-1:0]                   step_coef_gear,
    output logic         [    LOOP_TYPES-1:0]                   step_loop_lock,
    output logic                                                step_runaway_event,
    output logic                                                step_drop_event
);

  localparam bit HAS_SKEW = VARIANT == VARIANT_GOS;
  localparam int unsigned USED_TYPES = HAS_SKEW ? LOOP_TYPES : LOOP_SKEW;
  localparam logic [LOOP_TYPES-1:0] USED_TYPE_MASK = LOOP_TYPES'((1 << USED_TYPES) - 1);

  // Slot arithmetic holds every coefficient format with its sign and a carry
  localparam int unsigned VALUE_W = GAIN_W + 2;
  localparam int unsigned SHIFT_W = 4;
  localparam int unsigned SHIFTS = 1 << SHIFT_W;

  // Slots in sequence order
  localparam int unsigned SLOT_OFFSET0 = 0;
  localparam int unsigned SLOT_GAIN1 = SLOT_OFFSET0 + SUBADCS;
  localparam int unsigned SLOT_GAIN_CENTRE0 = SLOT_GAIN1 + SUBADCS - 1;
  localparam int unsigned SLOT_SKEW0 = SLOT_GAIN_CENTRE0 + SUBADCS;
  localparam int unsigned SLOT_SKEW_CENTRE0 = SLOT_SKEW0 + SUBADCS;
  localparam int unsigned SLOTS = SLOT_SKEW_CENTRE0 + SUBADCS;

  typedef logic [SLOTS-1:0] slots_t;
  typedef logic signed [VALUE_W-1:0] value_t;

  localparam value_t OFFSET_LOW = VALUE_W'(OFFSET_MIN);
  localparam value_t OFFSET_HIGH = VALUE_W'(OFFSET_MAX);
  localparam value_t GAIN_LOW = VALUE_W'(GAIN_MIN);
  localparam value_t GAIN_HIGH = VALUE_W'(GAIN_MAX);
  localparam value_t SKEW_LOW = VALUE_W'(SKEW_MIN);
  localparam value_t SKEW_HIGH = VALUE_W'(SKEW_MAX);

  // Coefficient, loop type and kind of each slot
  function automatic int unsigned slot_coef(input int unsigned slot);
    if (slot < SLOT_GAIN1) return COEF_OFFSET0 + slot - SLOT_OFFSET0;
    else if (slot < SLOT_GAIN_CENTRE0) return COEF_GAIN0 + 1 + slot - SLOT_GAIN1;
    else if (slot < SLOT_SKEW0) return COEF_GAIN0 + slot - SLOT_GAIN_CENTRE0;
    else if (slot < SLOT_SKEW_CENTRE0) return COEF_SKEW0 + slot - SLOT_SKEW0;
    return COEF_SKEW0 + slot - SLOT_SKEW_CENTRE0;
  endfunction

  function automatic logic slot_centring(input int unsigned slot);
    return (slot >= SLOT_GAIN_CENTRE0 && slot < SLOT_SKEW0) || slot >= SLOT_SKEW_CENTRE0;
  endfunction

  function automatic slots_t type_slots(input int unsigned loop_type);
    slots_t slots;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      slots[slot] = slot_coef(slot) / SUBADCS == loop_type;
    end
    return slots;
  endfunction

  function automatic slots_t centring_slots();
    slots_t slots;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      slots[slot] = slot_centring(slot);
    end
    return slots;
  endfunction

  localparam slots_t CENTRING_SLOTS = centring_slots();
  localparam slots_t REFERENCE_SLOTS = SLOTS'(1) << SLOT_GAIN_CENTRE0;
  localparam slots_t OFFSET_SLOTS = type_slots(LOOP_OFFSET);
  localparam slots_t GAIN_SLOTS = type_slots(LOOP_GAIN);
  localparam slots_t SKEW_SLOTS = type_slots(LOOP_SKEW);

  // Decision-driven coefficients: every offset and skew, and the gains but g_0
  function automatic logic decision_driven(input int unsigned coef);
    return coef / SUBADCS != LOOP_GAIN || coef % SUBADCS != 0;
  endfunction

  // Decision slot of a decision-driven coefficient
  function automatic int unsigned decision_slot(input int unsigned coef);
    case (coef / SUBADCS)
      LOOP_OFFSET: return SLOT_OFFSET0 + coef % SUBADCS;
      LOOP_GAIN: return SLOT_GAIN1 + coef % SUBADCS - 1;
      default: return SLOT_SKEW0 + coef % SUBADCS;
    endcase
  endfunction

  function automatic value_t type_bound(input int unsigned loop_type, input logic high);
    case (loop_type)
      LOOP_OFFSET: return high ? OFFSET_HIGH : OFFSET_LOW;
      LOOP_GAIN: return high ? GAIN_HIGH : GAIN_LOW;
      default: return high ? SKEW_HIGH : SKEW_LOW;
    endcase
  endfunction

  // Clamp bounds with the step folded in, per loop type and shift
  typedef value_t [LOOP_TYPES-1:0][SHIFTS-1:0] bound_table_t;

  function automatic bound_table_t bound_table(input logic high, input logic up);
    bound_table_t table_value;
    for (int unsigned loop_type = 0; loop_type < LOOP_TYPES; loop_type++) begin
      for (int unsigned shift = 0; shift < SHIFTS; shift++) begin
        table_value[loop_type][shift] = up ? type_bound(loop_type, high) - (value_t'(1) <<< shift) :
            type_bound(loop_type, high) + (value_t'(1) <<< shift);
      end
    end
    return table_value;
  endfunction

  localparam bound_table_t UP_HIGH_BOUND = bound_table(1'b1, 1'b1);
  localparam bound_table_t UP_LOW_BOUND = bound_table(1'b0, 1'b1);
  localparam bound_table_t DOWN_HIGH_BOUND = bound_table(1'b1, 1'b0);
  localparam bound_table_t DOWN_LOW_BOUND = bound_table(1'b0, 1'b0);

  // Sequencer position: the slots still to run, the current one, and the snapshot cycle
  typedef struct packed {
    slots_t pending;
    slots_t select;
    logic   snap_phase;
  } seq_t;

  localparam seq_t SEQ_RESET = '{pending: '0, select: '0, snap_phase: 1'b0};

  seq_t                                         seq_q;
  seq_t                                         seq_d;

  // Slot position
  slots_t                                       close_slots;
  slots_t                                       select_hold;
  slots_t                                       select_next;
  slots_t                                       pending_rest;
  logic      [       COEFS-1:0]                 coef_select;
  logic      [       COEFS-1:0]                 decision_select;
  logic      [  LOOP_TYPES-1:0]                 slot_type_select;
  logic                                         slot_active;
  logic                                         slot_centring_now;
  logic                                         slot_reference;
  logic                                         slot_last;

  // The entries of g_0 and the skews of GO are constants. The full states and the step and
  // reset strobes are also read by the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  sum_sign_e [       COEFS-1:0]                 decision_dir;
  logic      [       COEFS-1:0][   SHIFT_W-1:0] decision_shift;
  coef_fsm_t [       COEFS-1:0]                 coef_state;
  logic      [       COEFS-1:0]                 coef_step;
  logic      [       COEFS-1:0]                 coef_reset;
  logic      [       COEFS-1:0]                 coef_locked;
  /* verilator lint_on UNUSEDSIGNAL */

  // Directions and step sizes
  sum_sign_e [       COEFS-1:0]                 coef_dir;
  logic      [       COEFS-1:0][   SHIFT_W-1:0] coef_shift;
  sum_sign_e                                    gain_centre_dir;
  sum_sign_e                                    skew_centre_dir;
  logic      [     SHIFT_W-1:0]                 gain_centre_shift;
  logic      [     SHIFT_W-1:0]                 skew_centre_shift;
  logic                                         any_close;
  gain_t     [     SUBADCS-1:0]                 gain_set;
  skew_t     [     SUBADCS-1:0]                 skew_set;
  logic      [     SUBADCS-1:1][EXPONENT_W-1:0] gain_exponent;
  logic      [     SUBADCS-1:0][EXPONENT_W-1:0] skew_exponent;
  sum_sign_e                                    slot_dir;
  logic                                         slot_up;
  logic                                         slot_zero;
  logic                                         slot_idle;

  // Loop states
  logic      [       COEFS-1:0][EXPONENT_W-1:0] coef_exponent;
  logic      [       COEFS-1:0]                 coef_runaway_armed;
  logic      [       COEFS-1:0]                 coef_due_up;
  logic      [       COEFS-1:0]                 coef_due_down;
  logic      [       COEFS-1:0]                 coef_drop_up;
  logic      [       COEFS-1:0]                 coef_drop_down;

  // Slot arithmetic
  value_t    [       COEFS-1:0]                 snap_value;
  logic      [STORE_DATA_W-1:0]                 slot_word;
  value_t                                       slot_value;
  value_t                                       slot_snap;
  logic      [     SHIFT_W-1:0]                 slot_shift;
  logic      [     VALUE_W-1:0]                 slot_step_mask;
  value_t                                       slot_low;
  value_t                                       slot_high;
  logic      [       COEFS-1:0]                 coef_high;
  logic      [       COEFS-1:0]                 coef_low;
  logic      [       COEFS-1:0]                 coef_clamped;
  logic                                         slot_runaway_armed;
  logic                                         slot_due_up;
  logic                                         slot_due_down;
  logic                                         slot_drop_up;
  logic                                         slot_drop_down;
  value_t                                       up_value;
  value_t                                       down_value;
  logic                                         slot_high_hit;
  value_t                                       stepped_value;
  value_t                                       clamp_value;
  value_t                                       snap_result;
  value_t                                       step_result;
  logic                                         slot_clamped;
  logic                                         slot_runaway;
  logic                                         slot_snap_due;
  logic      [       COEFS-1:0]                 coef_at_bound;
  logic      [  LOOP_TYPES-1:0]                 type_settled;
  logic                                         reference_locked;
  logic                                         reference_at_bound;
  logic                                         reference_snap_due;
  logic                                         slot_drop;
  logic      [STORE_ADDR_W-1:0]                 slot_coef_index;
  logic      [STORE_ADDR_W-1:0]                 slot_snap_index;

  // Port outcome
  logic                                         slot_granted;
  logic                                         slot_lost;
  logic                                         slot_stepped;
  logic                                         slot_decided;
  logic                                         slot_end;
  logic                                         snap_next;

  typedef struct packed {
    logic runaway;
    logic drop;
  } step_events_t;

  step_events_t events_d;
  step_events_t events_q;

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

  // The slot's single-bit steps are written as log-depth trees, like the compares in elb_pkg,
  // because synthesis builds them as ripple chains otherwise and the slot would not fit the cycle.
  localparam int unsigned TREE_LEVELS = $clog2(VALUE_W);

  // Bit i of the result is the AND of bits 0 to i
  function automatic logic [VALUE_W-2:0] prefix_and(input logic [VALUE_W-2:0] bits);
    logic [VALUE_W-2:0] result;
    result = bits;
    for (int unsigned level = 0; level < TREE_LEVELS; level++) begin
      for (int position = VALUE_W - 2; position >= (1 << level); position--) begin
        result[position] = result[position] && result[position-(1<<level)];
      end
    end
    return result;
  endfunction

  // value + 2^k or value - 2^k, given the mask of bits k and up. Bit i flips when every bit from
  // k to i - 1 carries (all ones up, all zeros down).
  function automatic value_t step_by(input value_t value, input logic [VALUE_W-1:0] mask,
                                     input logic up);
    logic [VALUE_W-2:0] propagate;
    logic [VALUE_W-2:0] carries;
    propagate = (up ? value[VALUE_W-2:0] : ~value[VALUE_W-2:0]) | ~mask[VALUE_W-2:0];
    carries   = prefix_and(propagate);
    return value ^ (mask & {carries, 1'b1});
  endfunction

  function automatic slots_t lowest(input slots_t slots);
    return slots & (~slots + SLOTS'(1));
  endfunction

  // Slot position: a close is registered first, so the first slot runs in the cycle after it.
  // A close never arrives while a sequence runs.
  always_comb begin
    close_slots = '0;
    if (vote_step_close[LOOP_OFFSET]) close_slots |= OFFSET_SLOTS;
    if (vote_step_close[LOOP_GAIN]) close_slots |= GAIN_SLOTS;
    if (HAS_SKEW && vote_step_close[LOOP_SKEW]) close_slots |= SKEW_SLOTS;
  end

  assign slot_active = seq_q.pending != '0;
  assign pending_rest = seq_q.pending & ~seq_q.select;
  assign slot_last = pending_rest == '0;
  assign slot_centring_now = |(seq_q.select & CENTRING_SLOTS);
  assign slot_reference = |(seq_q.select & REFERENCE_SLOTS);

  assign slot_type_select[LOOP_OFFSET] = |(seq_q.select & OFFSET_SLOTS);
  assign slot_type_select[LOOP_GAIN] = |(seq_q.select & GAIN_SLOTS);
  assign slot_type_select[LOOP_SKEW] = |(seq_q.select & SKEW_SLOTS);

  // Every slot mux is a one-hot AND-OR straight from the select flops
  always_comb begin
    coef_select     = '0;
    decision_select = '0;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      coef_select[slot_coef(slot)] |= seq_q.select[slot];
      if (!slot_centring(slot)) decision_select[slot_coef(slot)] |= seq_q.select[slot];
    end
  end

  // Voted snapshots in slot arithmetic form
  for (genvar coef = 0; coef < COEFS; coef++) begin : gen_value
    assign snap_value[coef] = value_t'(store_step_snap[coef][VALUE_W-1:0]);
  end

  // Centring direction and common step, registered with the close
  assign any_close = |(vote_step_close & USED_TYPE_MASK);

  for (genvar sub = 0; sub < SUBADCS; sub++) begin : gen_centre_set
    assign gain_set[sub] = store_step_coef[COEF_GAIN0+sub][GAIN_W-1:0];
    assign skew_set[sub] = store_step_coef[COEF_SKEW0+sub][SKEW_W-1:0];
    assign skew_exponent[sub] = coef_exponent[COEF_SKEW0+sub];
    if (sub > 0) begin : gen_exponent
      assign gain_exponent[sub] = coef_exponent[COEF_GAIN0+sub];
    end
  end

  elb_lms_centre #(
      .VARIANT(VARIANT),
      .SHIFT_W(SHIFT_W)
  ) u_centre (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .vote_centre_close        (any_close),
      .store_centre_gain        (gain_set),
      .store_centre_skew        (skew_set),
      .cfg_gain_band            (cfg_gain_band),
      .cfg_skew_band            (cfg_skew_band),
      .coef_centre_gain_exponent(gain_exponent),
      .coef_centre_skew_exponent(skew_exponent),
      .centre_step_gain_dir     (gain_centre_dir),
      .centre_step_skew_dir     (skew_centre_dir),
      .centre_step_gain_shift   (gain_centre_shift),
      .centre_step_skew_shift   (skew_centre_shift)
  );

  // Decision directions: a positive skew sum lowers s_k
  always_comb begin
    decision_dir = {COEFS{SUM_ZERO}};
    for (int unsigned sub = 0; sub < SUBADCS; sub++) begin
      decision_dir[COEF_OFFSET0+sub] = vote_step_sign[DECISION_OFFSET0+sub];
    end
    for (int unsigned sub = 1; sub < SUBADCS; sub++) begin
      decision_dir[COEF_GAIN0+sub] = vote_step_sign[DECISION_GAIN1+sub-1];
    end
    for (int unsigned sub = 0; sub < SUBADCS; sub++) begin
      if (HAS_SKEW) decision_dir[COEF_SKEW0+sub] = negate(vote_step_sign[DECISION_SKEW0+sub]);
    end
  end

  // A gain or skew whose decision slot has passed takes the centring step of its type. The
  // choice comes straight from a pending flop, so it adds one mux in front of the clamp table.
  for (genvar coef = 0; coef < COEFS; coef++) begin : gen_dir
    localparam int unsigned LOOP_TYPE = coef / SUBADCS;
    localparam logic GAIN_TYPE = LOOP_TYPE == LOOP_GAIN;

    if (LOOP_TYPE == LOOP_OFFSET) begin : gen_decision_only
      assign coef_dir[coef]   = decision_dir[coef];
      assign coef_shift[coef] = decision_shift[coef];
    end else if (!decision_driven(coef)) begin : gen_centre_only
      assign coef_dir[coef]   = GAIN_TYPE ? gain_centre_dir : skew_centre_dir;
      assign coef_shift[coef] = GAIN_TYPE ? gain_centre_shift : skew_centre_shift;
    end else begin : gen_both
      localparam int unsigned DECISION_SLOT = decision_slot(coef);

      always_comb begin
        if (seq_q.pending[DECISION_SLOT]) begin
          coef_dir[coef]   = decision_dir[coef];
          coef_shift[coef] = decision_shift[coef];
        end else begin
          coef_dir[coef]   = GAIN_TYPE ? gain_centre_dir : skew_centre_dir;
          coef_shift[coef] = GAIN_TYPE ? gain_centre_shift : skew_centre_shift;
        end
      end
    end
  end

  // Slot muxes
  always_comb begin
    slot_dir           = SUM_ZERO;
    slot_word          = '0;
    slot_snap          = '0;
    slot_shift         = '0;
    slot_runaway_armed = 1'b0;
    slot_due_up        = 1'b0;
    slot_due_down      = 1'b0;
    slot_drop_up       = 1'b0;
    slot_drop_down     = 1'b0;
    slot_coef_index    = '0;
    slot_snap_index    = '0;
    for (int unsigned coef = 0; coef < COEFS; coef++) begin
      slot_dir = sum_sign_e'(slot_dir | ({$bits(sum_sign_e) {coef_select[coef]}} & coef_dir[coef]));
      slot_word |= {STORE_DATA_W{coef_select[coef]}} & store_step_coef[coef];
      slot_snap |= {VALUE_W{coef_select[coef]}} & snap_value[coef];
      slot_shift |= {SHIFT_W{coef_select[coef]}} & coef_shift[coef];
      slot_coef_index |= {STORE_ADDR_W{coef_select[coef]}} & coef_index(coef);
      slot_snap_index |= {STORE_ADDR_W{coef_select[coef]}} & snap_index(coef);
      slot_runaway_armed |= decision_select[coef] && coef_runaway_armed[coef];
      slot_due_up |= decision_select[coef] && coef_due_up[coef];
      slot_due_down |= decision_select[coef] && coef_due_down[coef];
      slot_drop_up |= decision_select[coef] && coef_drop_up[coef];
      slot_drop_down |= decision_select[coef] && coef_drop_down[coef];
    end
  end

  assign slot_value = value_t'(slot_word[VALUE_W-1:0]);
  assign slot_up    = slot_dir == SUM_POSITIVE;
  assign slot_zero  = (slot_dir != SUM_POSITIVE) && (slot_dir != SUM_NEGATIVE);

  // A slot of a type that is disabled or held in the slot's cycle does nothing
  assign slot_idle = !(|(slot_type_select & cfg_enable)) || (|(slot_type_select & cfg_hold));

  // Clamp range of the slot's loop type
  always_comb begin
    slot_low  = '0;
    slot_high = '0;
    for (int unsigned loop_type = 0; loop_type < LOOP_TYPES; loop_type++) begin
      if (slot_type_select[loop_type]) begin
        slot_low  = type_bound(loop_type, 1'b0);
        slot_high = type_bound(loop_type, 1'b1);
      end
    end
  end

  // Every coefficient is compared with its own range moved by its own step in its own direction
  // (v + step >= high is v >= high - step), and the slot only picks the outcome. This keeps the
  // slot mux off the path from the voted word to the clamp.
  for (genvar coef = 0; coef < COEFS; coef++) begin : gen_clamp
    localparam int unsigned LOOP_TYPE = coef / SUBADCS;

    if (LOOP_TYPE < USED_TYPES) begin : gen_used
      value_t               value;
      logic                 up;
      logic   [VALUE_W-2:0] step_mask;
      value_t               high_bound;
      value_t               low_bound;
      logic                 up_wrap;
      logic                 down_wrap;
      logic                 reach_high;
      logic                 reach_low;

      assign value = value_t'(store_step_coef[coef][VALUE_W-1:0]);
      assign up = coef_dir[coef] == SUM_POSITIVE;
      assign step_mask = ~(((VALUE_W - 1)'(1) << coef_shift[coef]) - (VALUE_W - 1)'(1));
      assign high_bound = up ? UP_HIGH_BOUND[LOOP_TYPE][coef_shift[coef]]
                             : DOWN_HIGH_BOUND[LOOP_TYPE][coef_shift[coef]];
      assign low_bound = up ? UP_LOW_BOUND[LOOP_TYPE][coef_shift[coef]]
                            : DOWN_LOW_BOUND[LOOP_TYPE][coef_shift[coef]];

      // A sum that wraps past the top or bottom of the slot width lands beyond the opposite
      // bound, so we detect the wrap from the bits at and above the step and clamp as the
      // wrapped sum would. Only a corrupted vote can be that far out.
      assign up_wrap = !value[VALUE_W-1] && (&(value[VALUE_W-2:0] | ~step_mask));
      assign down_wrap = value[VALUE_W-1] && !(|(value[VALUE_W-2:0] & step_mask));

      assign reach_high = at_least(TREE_COMPARE_W'(value), TREE_COMPARE_W'(high_bound));
      assign reach_low = at_least(TREE_COMPARE_W'(low_bound), TREE_COMPARE_W'(value));

      assign coef_high[coef] = up ? reach_high && !up_wrap : reach_high || down_wrap;
      assign coef_low[coef] = up ? reach_low || up_wrap : reach_low && !down_wrap;
    end else begin : gen_absent
      assign coef_high[coef] = 1'b0;
      assign coef_low[coef]  = 1'b0;
    end
  end

  assign coef_clamped = coef_high | coef_low;

  // Both directions are stepped, and the direction picks one at the end. A sum is only written
  // when it lies inside the range.
  assign slot_step_mask = ~((VALUE_W'(1) << slot_shift) - VALUE_W'(1));

  assign up_value = step_by(slot_value, slot_step_mask, 1'b1);
  assign down_value = step_by(slot_value, slot_step_mask, 1'b0);

  assign snap_result = limit(slot_snap, slot_low, slot_high);

  // Only a decision slot arms a runaway, makes a snapshot due or drops a gear
  assign slot_clamped = |(coef_select & coef_clamped);
  assign slot_high_hit = |(coef_select & coef_high);
  assign slot_runaway = slot_clamped && slot_runaway_armed;
  assign slot_snap_due = (slot_up ? slot_due_up : slot_due_down) && !slot_clamped;
  assign slot_drop = slot_up ? slot_drop_up : slot_drop_down;

  assign stepped_value = slot_up ? up_value : down_value;
  assign clamp_value = slot_high_hit ? slot_high : slot_low;

  always_comb begin
    if (!slot_clamped) begin
      step_result = stepped_value;
    end else if (slot_runaway_armed) begin
      step_result = snap_result;
    end else begin
      step_result = clamp_value;
    end
  end

  // Store request
  assign step_store_valid = slot_active && !slot_idle && (seq_q.snap_phase || !slot_zero);
  assign step_store_index = seq_q.snap_phase ? slot_snap_index : slot_coef_index;
  assign step_store_data = seq_q.snap_phase ? slot_word : STORE_DATA_W'(step_result);

  // Port outcome
  assign slot_granted = step_store_valid && store_step_grant;
  assign slot_lost = step_store_valid && !store_step_grant && store_write_valid
                   && (store_write_index == step_store_index);
  assign slot_stepped = slot_granted && !seq_q.snap_phase;
  assign slot_decided = slot_stepped && !slot_centring_now;

  // The centring slot of g_0 or s_0 is followed by a snapshot once its whole type is LOCKED,
  // whether it stepped or not, unless the value it leaves sits at a bound
  assign reference_snap_due = slot_reference && reference_locked
                            && !(slot_zero ? reference_at_bound : slot_clamped);

  assign snap_next = !seq_q.snap_phase && !slot_idle
                   && ((slot_decided && slot_snap_due)
                    || (reference_snap_due && (slot_zero || slot_stepped)));

  always_comb begin
    if (seq_q.snap_phase) begin
      slot_end = slot_idle || slot_granted || slot_lost;
    end else begin
      slot_end = slot_idle || slot_lost || ((slot_zero || slot_stepped) && !snap_next);
    end
  end

  assign step_vote_done = slot_active && slot_end && slot_last;

  // Sequencer. Both candidates of the next select are decoded from the current position, so
  // the slot's outcome only picks one.
  assign select_hold = lowest(seq_q.pending | close_slots);
  assign select_next = lowest(pending_rest | close_slots);

  always_comb begin
    seq_d.pending    = seq_q.pending | close_slots;
    seq_d.select     = select_hold;
    seq_d.snap_phase = seq_q.snap_phase;
    if (slot_active && slot_end) begin
      seq_d.pending    = pending_rest | close_slots;
      seq_d.select     = select_next;
      seq_d.snap_phase = 1'b0;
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

  // Runaway and drop events, one cycle after the step lands
  assign events_d.runaway = slot_decided && slot_runaway;
  assign events_d.drop    = slot_decided && !slot_runaway && slot_drop;

  elb_tmr_reg #(
      .WIDTH      ($bits(step_events_t)),
      .RESET_VALUE('0)
  ) u_events_reg (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(1'b1),
      .d     (events_d),
      .q     (events_q)
  );

  assign step_runaway_event = events_q.runaway;
  assign step_drop_event    = events_q.drop;

  // Coefficient states
  for (genvar coef = 0; coef < COEFS; coef++) begin : gen_coef
    localparam int unsigned LOOP_TYPE = coef / SUBADCS;
    localparam logic [STORE_ADDR_W-1:0] INDEX = coef_index(coef);

    if (LOOP_TYPE < USED_TYPES && decision_driven(coef)) begin : gen_used
      localparam logic [EXPONENT_W-1:0] ACQ_RESET =
          LOOP_ACQ_RESET[LOOP_TYPE*LOOP_EXP_FIELD_W+:EXPONENT_W];

      // An APB write of the coefficient returns its state to reset
      assign coef_reset[coef] = vote_step_clear[LOOP_TYPE]
                              || (store_write_valid && store_write_source == 2'(REQ_BRIDGE)
                                  && store_write_index == INDEX);
      assign coef_step[coef] = slot_decided && decision_select[coef];

      elb_lms_coef #(
          .SHIFT_W  (SHIFT_W),
          .ACQ_RESET(ACQ_RESET)
      ) u_coef (
          .clk                    (clk),
          .rst_n                  (rst_n),
          .slot_coef_step         (coef_step[coef]),
          .slot_coef_up           (coef_dir[coef] == SUM_POSITIVE),
          .slot_coef_clamped      (coef_clamped[coef]),
          .step_coef_reset        (coef_reset[coef]),
          .cfg_acq                (cfg_acq[LOOP_TYPE]),
          .cfg_track              (cfg_track[LOOP_TYPE]),
          .cfg_dwell              (cfg_dwell[LOOP_TYPE]),
          .cfg_change_length      (cfg_change_length),
          .cfg_change_bound       (cfg_change_bound),
          .cfg_block_steps        (cfg_block_steps),
          .cfg_balance            (cfg_balance),
          .cfg_alternations       (cfg_alternations),
          .cfg_runaway            (cfg_runaway),
          .coef_slot_shift        (decision_shift[coef]),
          .coef_slot_runaway_armed(coef_runaway_armed[coef]),
          .coef_slot_due_up       (coef_due_up[coef]),
          .coef_slot_due_down     (coef_due_down[coef]),
          .coef_slot_drop_up      (coef_drop_up[coef]),
          .coef_slot_drop_down    (coef_drop_down[coef]),
          .coef_exponent          (coef_exponent[coef]),
          .coef_state             (coef_state[coef])
      );

      assign coef_locked[coef] = coef_state[coef].state == COEF_LOCKED;

      always_comb begin
        step_coef_status[coef]           = '0;
        step_coef_status[coef].clamp_run = coef_state[coef].clamp_run;
        step_coef_status[coef].alt_run   = coef_state[coef].alt_run;
        step_coef_status[coef].exponent  = coef_exponent[coef];
        step_coef_status[coef].locked    = coef_locked[coef];

        step_coef_gear[coef]             = '0;
        step_coef_gear[coef].gear        = coef_state[coef].gear;
        step_coef_gear[coef].drops       = coef_state[coef].drops;
        step_coef_gear[coef].dwell       = GEAR_DWELL_FIELD_W'(coef_state[coef].dwell);
      end
    end else begin : gen_stateless
      // g_0 only takes centring steps and keeps no loop state, and GO has no skew loop
      assign coef_reset[coef]         = 1'b0;
      assign coef_step[coef]          = 1'b0;
      assign coef_state[coef]         = COEF_FSM_RESET;
      assign coef_exponent[coef]      = '0;
      assign decision_shift[coef]     = '0;
      assign coef_runaway_armed[coef] = 1'b0;
      assign coef_due_up[coef]        = 1'b0;
      assign coef_due_down[coef]      = 1'b0;
      assign coef_drop_up[coef]       = 1'b0;
      assign coef_drop_down[coef]     = 1'b0;
      assign coef_locked[coef]        = 1'b1;
      assign step_coef_status[coef]   = '0;
      assign step_coef_gear[coef]     = '0;
    end
  end

  // A type is locked when it is enabled and all its decision-driven coefficients are LOCKED
  for (genvar loop_type = 0; loop_type < LOOP_TYPES; loop_type++) begin : gen_lock
    if (loop_type < USED_TYPES) begin : gen_used
      assign type_settled[loop_type] = &coef_locked[loop_type*SUBADCS+:SUBADCS];
    end else begin : gen_absent
      assign type_settled[loop_type] = 1'b0;
    end
  end

  assign step_loop_lock = cfg_enable & type_settled;

  // Reference snapshot conditions of g_0
  for (genvar coef = 0; coef < COEFS; coef++) begin : gen_bound
    localparam int unsigned LOOP_TYPE = coef / SUBADCS;

    if (LOOP_TYPE < USED_TYPES && !decision_driven(coef)) begin : gen_reference
      value_t value;

      assign value = value_t'(store_step_coef[coef][VALUE_W-1:0]);
      assign coef_at_bound[coef] = value == type_bound(
          LOOP_TYPE, 1'b1
      ) || value == type_bound(
          LOOP_TYPE, 1'b0
      );
    end else begin : gen_other
      assign coef_at_bound[coef] = 1'b0;
    end
  end

  assign reference_locked   = |(slot_type_select & type_settled);
  assign reference_at_bound = |(coef_select & coef_at_bound);

endmodule
