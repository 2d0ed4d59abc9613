// Estimator step engine
//
// When windows close we walk one slot per coefficient of the closed loop types, offsets, then
// gains, then skews. A slot reads the voted coefficient, adds or subtracts the step, clamps it
// and asks for the store port in the same cycle, so no other write can land between the read
// and the write. A granted step that makes a snapshot due takes a second cycle to copy the
// voted coefficient into its snapshot word. A slot that loses the port to a write of another
// word tries again on the next cycle, and one that loses it to a write of its own word ends.
//
// The slot is chosen by a registered one-hot select. Every voted coefficient is compared with
// its range moved by its own step ahead of the slot mux, which then only picks the outcome.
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
  localparam int unsigned SHIFTS = 1 << SHIFT_W;

  // Clamp bounds with the step folded in, per loop type and shift
  typedef value_t [LOOP_TYPES-1:0][SHIFTS-1:0] bound_table_t;

  function automatic value_t type_bound(input int unsigned loop_type, input logic high);
    case (loop_type)
      LOOP_OFFSET: return high ? OFFSET_HIGH : OFFSET_LOW;
      LOOP_GAIN: return high ? GAIN_HIGH : GAIN_LOW;
      default: return high ? SKEW_HIGH : SKEW_LOW;
    endcase
  endfunction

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
    logic [COEFS-1:0]      select;
  } seq_t;

  localparam seq_t SEQ_RESET = '{pending: '0, sub: '0, snap_phase: 1'b0, select: '0};

  seq_t                                      seq_q;
  seq_t                                      seq_d;

  // Slot position
  logic      [  LOOP_TYPES-1:0]              close;
  logic      [  LOOP_TYPES-1:0]              slot_types;
  logic      [  LOOP_TYPES-1:0]              slot_type_onehot;
  logic      [      TYPE_W-1:0]              slot_type;
  logic      [      COEF_W-1:0]              slot_coef;
  logic      [       COEFS-1:0]              slot_select;
  logic      [  LOOP_TYPES-1:0]              slot_type_select;
  logic                                      slot_active;
  logic                                      slot_last;
  logic      [       COEFS-1:0]              select_hold;
  logic      [       COEFS-1:0]              select_next;

  // Directions
  sum_sign_e [       COEFS-1:0]              coef_dir;
  sum_sign_e                                 gain_common_d;
  sum_sign_e                                 skew_common_d;
  sum_sign_e                                 gain_common_dir;
  sum_sign_e                                 skew_common_dir;
  sum_sign_e                                 slot_dir;
  logic                                      slot_up;
  logic                                      slot_zero;
  logic                                      slot_idle;

  // Slot arithmetic
  value_t    [       COEFS-1:0]              snap_value;
  logic      [       COEFS-1:0][SHIFT_W-1:0] coef_shift;
  logic      [       COEFS-1:0]              coef_runaway_armed;
  logic      [       COEFS-1:0]              coef_due_up;
  logic      [       COEFS-1:0]              coef_due_down;
  logic      [STORE_DATA_W-1:0]              slot_word;
  value_t                                    slot_value;
  value_t                                    slot_snap;
  logic      [     SHIFT_W-1:0]              slot_shift;
  logic      [     VALUE_W-1:0]              slot_step_mask;
  value_t                                    slot_low;
  value_t                                    slot_high;
  logic      [       COEFS-1:0]              coef_high;
  logic      [       COEFS-1:0]              coef_low;
  logic      [       COEFS-1:0]              coef_clamped;
  logic                                      slot_runaway_armed;
  logic                                      slot_due_up;
  logic                                      slot_due_down;
  value_t                                    up_value;
  value_t                                    down_value;
  logic                                      slot_high_hit;
  value_t                                    stepped_value;
  value_t                                    clamp_value;
  value_t                                    snap_result;
  value_t                                    step_result;
  logic                                      slot_clamped;
  logic                                      slot_runaway;
  logic                                      slot_snap_due;

  // Port outcome
  logic                                      slot_granted;
  logic                                      slot_lost;
  logic                                      slot_stepped;
  logic                                      slot_end;
  logic                                      snap_next;
  logic      [       COEFS-1:0]              coef_locked;
  logic                                      runaway_q;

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

  // The slot's compares and single-bit steps are written as log-depth trees, because synthesis
  // builds them as ripple chains otherwise and the slot would not fit the cycle.
  localparam int unsigned TREE_LEVELS = $clog2(VALUE_W);
  localparam int unsigned TREE_W = 1 << TREE_LEVELS;

  // a >= b, signed
  function automatic logic at_least(input value_t a, input value_t b);
    logic [ TREE_W-1:0] greater;
    logic [ TREE_W-1:0] equal;
    logic [VALUE_W-1:0] a_offset;
    logic [VALUE_W-1:0] b_offset;
    a_offset = {~a[VALUE_W-1], a[VALUE_W-2:0]};
    b_offset = {~b[VALUE_W-1], b[VALUE_W-2:0]};
    greater = '0;
    equal = '1;
    greater[TREE_W-1-:VALUE_W] = a_offset & ~b_offset;
    equal[TREE_W-1-:VALUE_W] = ~(a_offset ^ b_offset);
    for (int unsigned level = 0; level < TREE_LEVELS; level++) begin
      for (int unsigned pair = 0; pair < (TREE_W >> (level + 1)); pair++) begin
        greater[pair] = greater[2*pair+1] || (equal[2*pair+1] && greater[2*pair]);
        equal[pair]   = equal[2*pair+1] && equal[2*pair];
      end
    end
    return greater[0] || equal[0];
  endfunction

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

  // One-hot select of the lowest pending type's coefficient at position sub
  function automatic logic [COEFS-1:0] select_of(input logic [LOOP_TYPES-1:0] types,
                                                 input logic [SUB_W-1:0] sub);
    logic [LOOP_TYPES-1:0] lowest;
    logic [COEFS-1:0] select;
    lowest = types & (~types + LOOP_TYPES'(1));
    for (int unsigned loop_type = 0; loop_type < LOOP_TYPES; loop_type++) begin
      for (int unsigned position = 0; position < SUBADCS; position++) begin
        select[loop_type*SUBADCS+position] = lowest[loop_type] && (sub == SUB_W'(position));
      end
    end
    return select;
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

  assign slot_coef   = {slot_type, seq_q.sub};
  assign slot_last   = (slot_types == slot_type_onehot) && (seq_q.sub == SUB_LAST);

  // The registered select equals select_of(seq_q.pending, seq_q.sub), so every slot mux is a
  // one-hot AND-OR straight from flops.
  assign slot_select = seq_q.select;

  for (genvar loop_type = 0; loop_type < LOOP_TYPES; loop_type++) begin : gen_type_select
    assign slot_type_select[loop_type] = |slot_select[loop_type*SUBADCS+:SUBADCS];
  end

  // Voted coefficients and snapshots in slot arithmetic form
  for (genvar coef = 0; coef < COEFS; coef++) begin : gen_value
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

  // Slot muxes
  always_comb begin
    slot_dir           = SUM_ZERO;
    slot_word          = '0;
    slot_snap          = '0;
    slot_shift         = '0;
    slot_runaway_armed = 1'b0;
    slot_due_up        = 1'b0;
    slot_due_down      = 1'b0;
    for (int unsigned coef = 0; coef < COEFS; coef++) begin
      slot_dir = sum_sign_e'(slot_dir | ({$bits(sum_sign_e) {slot_select[coef]}} & coef_dir[coef]));
      slot_word |= {STORE_DATA_W{slot_select[coef]}} & store_step_coef[coef];
      slot_snap |= {VALUE_W{slot_select[coef]}} & snap_value[coef];
      slot_shift |= {SHIFT_W{slot_select[coef]}} & coef_shift[coef];
      slot_runaway_armed |= slot_select[coef] && coef_runaway_armed[coef];
      slot_due_up |= slot_select[coef] && coef_due_up[coef];
      slot_due_down |= slot_select[coef] && coef_due_down[coef];
    end
  end

  assign slot_value = value_t'(slot_word[VALUE_W-1:0]);
  assign slot_up    = slot_dir == SUM_POSITIVE;
  assign slot_zero  = (slot_dir != SUM_POSITIVE) && (slot_dir != SUM_NEGATIVE);

  // A slot of a type that was disabled or held after its window closed does nothing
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

    if (coef < USED_COEFS) begin : gen_used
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

      assign reach_high = at_least(value, high_bound);
      assign reach_low = at_least(low_bound, value);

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

  assign slot_clamped = |(slot_select & coef_clamped);
  assign slot_high_hit = |(slot_select & coef_high);
  assign slot_runaway = slot_clamped && slot_runaway_armed;
  assign slot_snap_due = (slot_up ? slot_due_up : slot_due_down) && !slot_clamped;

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
  assign step_store_index = seq_q.snap_phase ? SNAP_INDEX[slot_coef] : COEF_INDEX[slot_coef];
  assign step_store_data = seq_q.snap_phase ? slot_word : STORE_DATA_W'(step_result);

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

  // Sequencer. Both candidates of the next select are decoded from the current position, so
  // the slot's outcome only picks one.
  always_comb begin
    select_hold = select_of(slot_types | close, seq_q.sub);
    if (seq_q.sub == SUB_LAST) begin
      select_next = select_of((slot_types & ~slot_type_onehot) | close, '0);
    end else begin
      select_next = select_of(slot_types | close, seq_q.sub + SUB_W'(1));
    end
  end

  always_comb begin
    seq_d.pending    = slot_types | close;
    seq_d.sub        = seq_q.sub;
    seq_d.snap_phase = seq_q.snap_phase;
    seq_d.select     = select_hold;
    if (slot_active && slot_end) begin
      seq_d.snap_phase = 1'b0;
      seq_d.select     = select_next;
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

      assign coef_step = slot_stepped && slot_select[coef];

      elb_lms_coef #(
          .SHIFT_W(SHIFT_W)
      ) u_coef (
          .clk                    (clk),
          .rst_n                  (rst_n),
          .slot_coef_step         (coef_step),
          .slot_coef_up           (slot_up),
          .slot_coef_clamped      (slot_clamped),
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
