// Loop state of one decision-driven estimator coefficient
//
// We keep the ACQUIRE or LOCKED state of one coefficient with its alternation and clamp runs,
// lock block, gear and dwell, change block and drop count, and apply the lock, gear and drop
// rules when the step engine reports a granted decision step. The next state is formed for
// both directions and both clamp outcomes ahead of the port grant, which only loads it. The
// step size in use is registered one cycle ahead so the slot adds a ready-made step.
module elb_lms_coef
  import elb_pkg::*;
#(
    parameter int unsigned                  SHIFT_W   = 4,
    parameter logic        [EXPONENT_W-1:0] ACQ_RESET = EXPONENT_W'(EXPONENT_MIN)
) (
    input  logic                           clk,
    input  logic      [               2:0] rst_n,
    input  logic                           slot_coef_step,
    input  logic                           slot_coef_up,
    input  logic                           slot_coef_clamped,
    input  logic                           step_coef_reset,
    input  logic      [    EXPONENT_W-1:0] cfg_acq,
    input  logic      [    EXPONENT_W-1:0] cfg_track,
    input  logic      [   DWELL_CFG_W-1:0] cfg_dwell,
    input  logic      [CHANGE_COUNT_W-1:0] cfg_change_length,
    input  logic      [CHANGE_COUNT_W-1:0] cfg_change_bound,
    input  logic      [  LOCK_COUNT_W-1:0] cfg_block_steps,
    input  logic      [  LOCK_COUNT_W-1:0] cfg_balance,
    input  logic      [  LOCK_COUNT_W-1:0] cfg_alternations,
    input  logic      [  LOCK_COUNT_W-1:0] cfg_runaway,
    output logic      [       SHIFT_W-1:0] coef_slot_shift,
    output logic                           coef_slot_runaway_armed,
    output logic                           coef_slot_due_up,
    output logic                           coef_slot_due_down,
    output logic                           coef_slot_drop_up,
    output logic                           coef_slot_drop_down,
    output logic      [    EXPONENT_W-1:0] coef_exponent,
    output coef_fsm_t                      coef_state
);

  localparam int unsigned SUM_W = EXPONENT_W + 1;
  localparam int unsigned GEAR_SHIFT_W = $clog2(GEAR_MAX);
  localparam int unsigned DIRECTIONS = 2;
  localparam logic [LOCK_COUNT_W-1:0] COUNT_ONE = LOCK_COUNT_W'(1);
  localparam logic [LOCK_COUNT_W-1:0] COUNT_MAX = '1;
  localparam logic [DROP_COUNT_FIELD_W-1:0] DROPS_MAX = '1;

  // Counter steps and compares are written as log-depth trees, because synthesis builds a plain
  // +1 or >= as a ripple chain and the lock and drop checks feed the slot's snapshot decision.
  // The helpers work on 32-bit words, and callers keep the low bits, so the sums wrap as the
  // narrow ones would.
  localparam int unsigned TREE_W = TREE_COMPARE_W;
  localparam int unsigned TREE_LEVELS = TREE_COMPARE_LEVELS;

  typedef logic [TREE_W-1:0] tree_t;

  localparam tree_t TREE_ONE = tree_t'(1);
  localparam tree_t ALL_ONES = '1;

  coef_fsm_t                          state_q;
  coef_fsm_t                          state_free;
  coef_fsm_t                          state_clamped;
  coef_fsm_t                          state_step;
  coef_fsm_t                          state_d;
  logic                               state_en;
  logic      [           SHIFT_W-1:0] shift_d;

  coef_fsm_t [        DIRECTIONS-1:0] state_dir;
  logic      [        DIRECTIONS-1:0] due_dir;
  logic      [        DIRECTIONS-1:0] drop_dir;
  logic      [      LOCK_COUNT_W-1:0] alt_run_inc;
  logic      [      LOCK_COUNT_W-1:0] clamp_run_inc;
  logic      [      LOCK_COUNT_W-1:0] lock_steps_next;
  logic                               lock_end;
  logic      [    CHANGE_COUNT_W-1:0] change_steps_next;
  logic                               change_end;
  logic      [             SUM_W-1:0] acq_plus_gear;
  logic                               gear_room;
  logic      [           DWELL_W-1:0] dwell_next;
  logic                               dwell_done;
  logic      [DROP_COUNT_FIELD_W-1:0] drops_inc;

  // Check limits, each moved by one
  tree_t                              runaway_less_one;
  tree_t                              alternations_less_one;
  logic                               alternations_at_one;
  logic                               alt_run_reaches;
  tree_t                              block_steps_less_one;
  tree_t                              change_length_less_one;
  tree_t                              balance_plus_one;
  tree_t                              balance_negated;
  tree_t                              change_bound_plus_one;
  tree_t                              change_bound_negated;
  tree_t                              dwell_less_one;
  tree_t                              dwell_last;
  logic      [      GEAR_SHIFT_W-1:0] gear_shift;
  tree_t                              lock_net_wide;
  tree_t                              change_net_wide;

  // n = max(a, min(a + gear, t))
  function automatic logic [EXPONENT_W-1:0] exponent_of(input logic [EXPONENT_W-1:0] acq,
                                                        input logic [EXPONENT_W-1:0] track,
                                                        input logic [SUM_W-1:0] acq_gear);
    logic [EXPONENT_W-1:0] capped;
    capped = (acq_gear < SUM_W'(track)) ? acq_gear[EXPONENT_W-1:0] : track;
    return (capped > acq) ? capped : acq;
  endfunction

  // Bit i of the result is the AND of bits 0 to i
  function automatic tree_t prefix_and(input tree_t bits);
    tree_t result;
    result = bits;
    for (int unsigned level = 0; level < TREE_LEVELS; level++) begin
      for (int position = TREE_W - 1; position >= (1 << level); position--) begin
        result[position] = result[position] && result[position-(1<<level)];
      end
    end
    return result;
  endfunction

  // value + 1 or value - 1: bit i flips when every bit below it is one (up) or zero (down)
  function automatic tree_t step_one(input tree_t value, input logic up);
    tree_t carries;
    carries = prefix_and(up ? value : ~value);
    return value ^ ((carries << 1) | tree_t'(1));
  endfunction

  // a >= b for words of the tree width, read as signed
  function automatic logic no_less(input tree_t a, input tree_t b);
    return at_least(a, b);
  endfunction

  // Exponent in use, and the step shift for the next cycle's slot
  assign acq_plus_gear = SUM_W'(cfg_acq) + SUM_W'(state_q.gear);
  assign coef_exponent = exponent_of(cfg_acq, cfg_track, acq_plus_gear);
  assign shift_d = SHIFT_W'(EXPONENT_W'(STEP_UNIT_SHIFT) - coef_exponent);

  // Limits of the checks. Every check compares a state field as it stands with its limit moved
  // by one, so no increment of the field sits in front of the compare: x + 1 >= L is x >= L - 1,
  // |n + 1| > E is n >= E or n < -E - 1 (which is ~E), and |n - 1| > E is n > E + 1 or n <= -E.
  // The moves work on the voted configuration of the same cycle, because a write that lands
  // just before a step must apply to it.
  assign runaway_less_one = step_one(tree_t'(cfg_runaway), 1'b0);
  assign alternations_less_one = step_one(tree_t'(cfg_alternations), 1'b0);
  assign alternations_at_one = no_less(TREE_ONE, tree_t'(cfg_alternations));
  assign block_steps_less_one = step_one(tree_t'(cfg_block_steps), 1'b0);
  assign change_length_less_one = step_one(tree_t'(cfg_change_length), 1'b0);
  assign balance_plus_one = step_one(tree_t'(cfg_balance), 1'b1);
  assign balance_negated = step_one(~tree_t'(cfg_balance), 1'b1);
  assign change_bound_plus_one = step_one(tree_t'(cfg_change_bound), 1'b1);
  assign change_bound_negated = step_one(~tree_t'(cfg_change_bound), 1'b1);

  // Net movements in the tree width with their sign
  assign lock_net_wide = {{(TREE_W - NET_W) {state_q.lock_net[NET_W-1]}}, state_q.lock_net};
  assign change_net_wide = {
    {(TREE_W - CHANGE_NET_W) {state_q.change_net[CHANGE_NET_W-1]}}, state_q.change_net
  };

  // Runs
  assign alt_run_inc = (state_q.alt_run == COUNT_MAX) ? COUNT_MAX : LOCK_COUNT_W'(step_one(
      tree_t'(state_q.alt_run), 1'b1
  ));
  assign clamp_run_inc = (state_q.clamp_run == COUNT_MAX) ? COUNT_MAX : LOCK_COUNT_W'(step_one(
      tree_t'(state_q.clamp_run), 1'b1
  ));
  assign coef_slot_runaway_armed = no_less(tree_t'(state_q.clamp_run), runaway_less_one);
  assign alt_run_reaches = no_less(tree_t'(state_q.alt_run), alternations_less_one);

  // Block ends, the same for both directions
  assign lock_steps_next = LOCK_COUNT_W'(step_one(tree_t'(state_q.lock_steps), 1'b1));
  assign lock_end = no_less(tree_t'(state_q.lock_steps), block_steps_less_one);
  assign change_steps_next = CHANGE_COUNT_W'(step_one(tree_t'(state_q.change_steps), 1'b1));
  assign change_end = no_less(tree_t'(state_q.change_steps), change_length_less_one);

  // Dwell of the current gear, D * 2^gear, less one. While the gear has room it is below
  // GEAR_MAX, so its low bits are the whole shift.
  assign gear_room = acq_plus_gear < SUM_W'(cfg_track);
  assign dwell_next = DWELL_W'(step_one(tree_t'(state_q.dwell), 1'b1));
  assign gear_shift = state_q.gear[GEAR_SHIFT_W-1:0];
  assign dwell_less_one = step_one(tree_t'(cfg_dwell), 1'b0);
  assign dwell_last = (dwell_less_one << gear_shift) | ~(ALL_ONES << gear_shift);
  assign dwell_done = no_less(tree_t'(state_q.dwell), dwell_last);

  assign drops_inc = (state_q.drops == DROPS_MAX) ? DROPS_MAX
                                                  : state_q.drops + DROP_COUNT_FIELD_W'(1);

  // Next state after an unclamped step down (0) or up (1)
  for (genvar dir = 0; dir < DIRECTIONS; dir++) begin : gen_dir
    localparam logic UP = dir != 0;

    logic        [LOCK_COUNT_W-1:0] alt_run_next;
    logic                           alt_restart;
    logic signed [       NET_W-1:0] lock_net_next;
    logic signed [CHANGE_NET_W-1:0] change_net_next;
    logic                           lock_high;
    logic                           lock_low;
    logic                           lock_over;
    logic                           change_high;
    logic                           change_low;
    logic                           change_over;
    logic                           lock_pass;
    logic                           lock_declared;
    logic                           drop;

    assign alt_restart = (state_q.alt_run == '0) || (state_q.last_up == UP);
    assign alt_run_next = alt_restart ? COUNT_ONE : alt_run_inc;

    assign lock_net_next = NET_W'(step_one(tree_t'($unsigned(state_q.lock_net)), UP));
    assign change_net_next = CHANGE_NET_W'(step_one(tree_t'($unsigned(state_q.change_net)), UP));

    // Net movement after this step beyond the balance or the change bound
    if (UP) begin : gen_up
      assign lock_high = no_less(lock_net_wide, tree_t'(cfg_balance));
      assign lock_low = !no_less(lock_net_wide, ~tree_t'(cfg_balance));
      assign change_high = no_less(change_net_wide, tree_t'(cfg_change_bound));
      assign change_low = !no_less(change_net_wide, ~tree_t'(cfg_change_bound));
    end else begin : gen_down
      assign lock_high = !no_less(balance_plus_one, lock_net_wide);
      assign lock_low = no_less(balance_negated, lock_net_wide);
      assign change_high = !no_less(change_bound_plus_one, change_net_wide);
      assign change_low = no_less(change_bound_negated, change_net_wide);
    end

    assign lock_over = lock_high || lock_low;
    assign change_over = change_high || change_low;
    assign lock_pass = lock_end && !lock_over;
    assign lock_declared = (alt_restart ? alternations_at_one : alt_run_reaches) || lock_pass;
    assign drop = (state_q.state == COEF_LOCKED) && change_end && change_over;

    always_comb begin
      state_dir[dir]            = state_q;
      state_dir[dir].last_up    = UP;
      state_dir[dir].alt_run    = alt_run_next;
      state_dir[dir].lock_steps = lock_end ? '0 : lock_steps_next;
      state_dir[dir].lock_net   = lock_end ? '0 : lock_net_next;
      due_dir[dir]              = 1'b0;

      if (state_q.state == COEF_ACQUIRE) begin
        if (lock_declared) begin
          state_dir[dir].state        = COEF_LOCKED;
          state_dir[dir].gear         = '0;
          state_dir[dir].dwell        = '0;
          state_dir[dir].lock_steps   = '0;
          state_dir[dir].lock_net     = '0;
          state_dir[dir].change_steps = '0;
          state_dir[dir].change_net   = '0;
          due_dir[dir]                = 1'b1;
        end
      end else begin
        state_dir[dir].change_steps = change_end ? '0 : change_steps_next;
        state_dir[dir].change_net   = change_end ? '0 : change_net_next;

        if (drop) begin
          state_dir[dir].drops = drops_inc;
          state_dir[dir].dwell = '0;
          if (state_q.gear != '0) begin
            state_dir[dir].gear = state_q.gear - GEAR_W'(1);
          end else begin
            state_dir[dir].state      = COEF_ACQUIRE;
            state_dir[dir].alt_run    = '0;
            state_dir[dir].lock_steps = '0;
            state_dir[dir].lock_net   = '0;
          end
        end else begin
          if (!gear_room) begin
            state_dir[dir].dwell = '0;
          end else if (dwell_done) begin
            state_dir[dir].gear  = state_q.gear + GEAR_W'(1);
            state_dir[dir].dwell = '0;
          end else begin
            state_dir[dir].dwell = dwell_next;
          end
          due_dir[dir] = lock_end;
        end
      end
    end

    assign drop_dir[dir] = drop;
  end

  // A snapshot is never due on a clamped step, which the step engine applies
  assign coef_slot_due_up    = due_dir[1];
  assign coef_slot_due_down  = due_dir[0];
  assign coef_slot_drop_up   = drop_dir[1];
  assign coef_slot_drop_down = drop_dir[0];

  // Both outcomes of the clamp are formed first, because the clamp settles last. A clamped step
  // with the clamp run armed is the runaway.
  always_comb begin
    state_free           = state_dir[slot_coef_up];
    state_free.clamp_run = '0;
    if (coef_slot_runaway_armed) begin
      state_clamped = COEF_FSM_RESET;
    end else begin
      state_clamped           = state_dir[slot_coef_up];
      state_clamped.clamp_run = clamp_run_inc;
    end
  end

  assign state_step = slot_coef_clamped ? state_clamped : state_free;

  // A clear of the loop type or a bridge write of the coefficient wins over a step
  assign state_en = step_coef_reset || slot_coef_step;
  assign state_d = step_coef_reset ? COEF_FSM_RESET : state_step;

  elb_tmr_reg #(
      .WIDTH      ($bits(coef_fsm_t)),
      .RESET_VALUE(COEF_FSM_RESET)
  ) u_state_reg (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(state_en),
      .d     (state_d),
      .q     (state_q)
  );

  elb_tmr_reg #(
      .WIDTH      (SHIFT_W),
      .RESET_VALUE(SHIFT_W'(STEP_UNIT_SHIFT - ACQ_RESET))
  ) u_shift_reg (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(1'b1),
      .d     (shift_d),
      .q     (coef_slot_shift)
  );

  assign coef_state = state_q;

endmodule
