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
  localparam int unsigned LOCK_STEPS_W = LOCK_COUNT_W + 1;
  localparam int unsigned CHANGE_STEPS_W = CHANGE_COUNT_W + 1;
  localparam int unsigned DWELL_NEXT_W = DWELL_W + 1;
  localparam int unsigned GEAR_SHIFT_W = $clog2(GEAR_MAX);
  localparam int unsigned DIRECTIONS = 2;
  localparam logic [LOCK_COUNT_W-1:0] COUNT_ONE = LOCK_COUNT_W'(1);
  localparam logic [LOCK_COUNT_W-1:0] COUNT_MAX = '1;
  localparam logic [DROP_COUNT_FIELD_W-1:0] DROPS_MAX = '1;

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
  logic      [      LOCK_STEPS_W-1:0] lock_steps_next;
  logic                               lock_end;
  logic      [    CHANGE_STEPS_W-1:0] change_steps_next;
  logic                               change_end;
  logic      [             SUM_W-1:0] acq_plus_gear;
  logic                               gear_room;
  logic      [      DWELL_NEXT_W-1:0] dwell_next;
  logic      [      DWELL_NEXT_W-1:0] dwell_limit;
  logic                               dwell_done;
  logic      [DROP_COUNT_FIELD_W-1:0] drops_inc;

  // n = max(a, min(a + gear, t))
  function automatic logic [EXPONENT_W-1:0] exponent_of(input logic [EXPONENT_W-1:0] acq,
                                                        input logic [EXPONENT_W-1:0] track,
                                                        input logic [SUM_W-1:0] acq_gear);
    logic [EXPONENT_W-1:0] capped;
    capped = (acq_gear < SUM_W'(track)) ? acq_gear[EXPONENT_W-1:0] : track;
    return (capped > acq) ? capped : acq;
  endfunction

  function automatic logic [CHANGE_NET_W-1:0] magnitude(input logic signed [CHANGE_NET_W-1:0] net);
    return $unsigned(net[CHANGE_NET_W-1] ? -net : net);
  endfunction

  // Exponent in use, and the step shift for the next cycle's slot
  assign acq_plus_gear = SUM_W'(cfg_acq) + SUM_W'(state_q.gear);
  assign coef_exponent = exponent_of(cfg_acq, cfg_track, acq_plus_gear);
  assign shift_d = SHIFT_W'(EXPONENT_W'(STEP_UNIT_SHIFT) - coef_exponent);

  // Runs
  assign alt_run_inc = (state_q.alt_run == COUNT_MAX) ? COUNT_MAX : state_q.alt_run + COUNT_ONE;
  assign clamp_run_inc = (state_q.clamp_run == COUNT_MAX) ? COUNT_MAX
                                                          : state_q.clamp_run + COUNT_ONE;
  assign coef_slot_runaway_armed = clamp_run_inc >= cfg_runaway;

  // Block ends, the same for both directions
  assign lock_steps_next = LOCK_STEPS_W'(state_q.lock_steps) + LOCK_STEPS_W'(1);
  assign lock_end = lock_steps_next >= LOCK_STEPS_W'(cfg_block_steps);
  assign change_steps_next = CHANGE_STEPS_W'(state_q.change_steps) + CHANGE_STEPS_W'(1);
  assign change_end = change_steps_next >= CHANGE_STEPS_W'(cfg_change_length);

  // Dwell of the current gear, D * 2^gear. While the gear has room it is below GEAR_MAX, so its
  // low bits are the whole shift.
  assign gear_room = acq_plus_gear < SUM_W'(cfg_track);
  assign dwell_next = DWELL_NEXT_W'(state_q.dwell) + DWELL_NEXT_W'(1);
  assign dwell_limit = DWELL_NEXT_W'(cfg_dwell) << state_q.gear[GEAR_SHIFT_W-1:0];
  assign dwell_done = dwell_next >= dwell_limit;

  assign drops_inc = (state_q.drops == DROPS_MAX) ? DROPS_MAX
                                                  : state_q.drops + DROP_COUNT_FIELD_W'(1);

  // Next state after an unclamped step down (0) or up (1)
  for (genvar dir = 0; dir < DIRECTIONS; dir++) begin : gen_dir
    localparam logic UP = dir != 0;

    logic        [LOCK_COUNT_W-1:0] alt_run_next;
    logic signed [       NET_W-1:0] lock_net_next;
    logic        [       NET_W-1:0] lock_net_abs;
    logic signed [CHANGE_NET_W-1:0] change_net_next;
    logic                           lock_pass;
    logic                           lock_declared;
    logic                           drop;

    assign alt_run_next = ((state_q.alt_run == '0) || (state_q.last_up == UP)) ? COUNT_ONE
                                                                              : alt_run_inc;

    assign lock_net_next = UP ? state_q.lock_net + NET_W'(1) : state_q.lock_net - NET_W'(1);
    assign lock_net_abs = $unsigned(lock_net_next[NET_W-1] ? -lock_net_next : lock_net_next);
    assign lock_pass = lock_end && (lock_net_abs <= NET_W'(cfg_balance));
    assign lock_declared = (alt_run_next >= cfg_alternations) || lock_pass;

    assign change_net_next = UP ? state_q.change_net + CHANGE_NET_W'(1)
                                : state_q.change_net - CHANGE_NET_W'(1);
    assign drop = (state_q.state == COEF_LOCKED) && change_end && (magnitude(
        change_net_next
    ) > CHANGE_NET_W'(cfg_change_bound));

    always_comb begin
      state_dir[dir]            = state_q;
      state_dir[dir].last_up    = UP;
      state_dir[dir].alt_run    = alt_run_next;
      state_dir[dir].lock_steps = lock_end ? '0 : lock_steps_next[LOCK_COUNT_W-1:0];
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
        state_dir[dir].change_steps = change_end ? '0 : change_steps_next[CHANGE_COUNT_W-1:0];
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
            state_dir[dir].dwell = dwell_next[DWELL_W-1:0];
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
