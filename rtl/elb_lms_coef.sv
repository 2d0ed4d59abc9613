// Loop state of one estimator coefficient
//
// We keep the ACQUIRE or LOCKED state, the alternation and clamp runs, the balance block and
// the gear of one coefficient, and apply the lock rules when the step engine reports a granted
// step. The step size in use is registered one cycle ahead, so the slot adds a ready-made step
// to the voted value. The next state of a step is formed whatever the slot does, and only a
// granted step or a clear of the loop type loads it.
module elb_lms_coef
  import elb_pkg::*;
#(
    parameter int unsigned SHIFT_W = 4
) (
    input  logic                            clk,
    input  logic         [             2:0] rst_n,
    input  logic                            slot_coef_step,
    input  logic                            slot_coef_up,
    input  logic                            slot_coef_clamped,
    input  logic                            vote_coef_clear,
    input  logic         [  EXPONENT_W-1:0] cfg_acq,
    input  logic         [  EXPONENT_W-1:0] cfg_track,
    input  logic         [LOCK_COUNT_W-1:0] cfg_block_steps,
    input  logic         [LOCK_COUNT_W-1:0] cfg_balance,
    input  logic         [LOCK_COUNT_W-1:0] cfg_drop,
    input  logic         [LOCK_COUNT_W-1:0] cfg_alternations,
    input  logic         [LOCK_COUNT_W-1:0] cfg_runaway,
    output logic         [     SHIFT_W-1:0] coef_slot_shift,
    output logic                            coef_slot_runaway_armed,
    output logic                            coef_slot_due_up,
    output logic                            coef_slot_due_down,
    output coef_status_t                    coef_status,
    output logic                            coef_locked
);

  localparam int unsigned SUM_W = EXPONENT_W + 1;
  localparam int unsigned STEPS_W = LOCK_COUNT_W + 1;
  localparam logic [LOCK_COUNT_W-1:0] COUNT_ONE = LOCK_COUNT_W'(1);
  localparam logic [LOCK_COUNT_W-1:0] COUNT_MAX = '1;
  localparam logic signed [NET_W-1:0] NET_ONE = NET_W'(1);

  coef_fsm_t               state_q;
  coef_fsm_t               state_free;
  coef_fsm_t               state_clamped;
  coef_fsm_t               state_step;
  coef_fsm_t               state_d;
  logic                    state_en;
  logic      [SHIFT_W-1:0] shift_d;

  // Step outcome for either direction, chosen once the direction has settled
  localparam int unsigned DIRECTIONS = 2;

  coef_fsm_t [  DIRECTIONS-1:0] state_dir;
  logic      [  DIRECTIONS-1:0] due_dir;
  logic      [LOCK_COUNT_W-1:0] alt_run_inc;
  logic      [LOCK_COUNT_W-1:0] clamp_run_inc;
  logic      [     STEPS_W-1:0] block_steps_next;
  logic                         block_end;
  logic                         gear_room;

  // Exponent in use
  logic      [       SUM_W-1:0] acq_plus_gear;
  logic      [  EXPONENT_W-1:0] exponent;
  logic      [  EXPONENT_W-1:0] exponent_reset;

  // Exponent n = max(a, min(a + gear, t))
  function automatic logic [EXPONENT_W-1:0] exponent_of(input logic [EXPONENT_W-1:0] acq,
                                                        input logic [EXPONENT_W-1:0] track,
                                                        input logic [SUM_W-1:0] acq_gear);
    logic [EXPONENT_W-1:0] capped;
    capped = (acq_gear < SUM_W'(track)) ? acq_gear[EXPONENT_W-1:0] : track;
    return (capped > acq) ? capped : acq;
  endfunction

  assign acq_plus_gear = SUM_W'(cfg_acq) + SUM_W'(state_q.gear);
  assign exponent = exponent_of(cfg_acq, cfg_track, acq_plus_gear);
  assign exponent_reset = exponent_of(cfg_acq, cfg_track, SUM_W'(cfg_acq));

  // The shift is registered to keep the exponent arithmetic off the slot's path, so a slot uses
  // LOOP_ACQ and LOOP_TRACK as they were one cycle earlier. A clear reloads the gear, and the
  // shift follows it on the same edge.
  assign shift_d = vote_coef_clear ? SHIFT_W'(EXPONENT_W'(STEP_UNIT_SHIFT) - exponent_reset)
                                   : SHIFT_W'(EXPONENT_W'(STEP_UNIT_SHIFT) - exponent);

  // Runs and block count
  assign alt_run_inc = (state_q.alt_run == COUNT_MAX) ? COUNT_MAX : state_q.alt_run + COUNT_ONE;
  assign clamp_run_inc = (state_q.clamp_run == COUNT_MAX) ? COUNT_MAX
                                                          : state_q.clamp_run + COUNT_ONE;
  assign coef_slot_runaway_armed = clamp_run_inc >= cfg_runaway;

  assign block_steps_next = STEPS_W'(state_q.block_steps) + STEPS_W'(1);
  assign block_end = block_steps_next >= STEPS_W'(cfg_block_steps);
  assign gear_room = acq_plus_gear < SUM_W'(cfg_track);

  // Next state after an unclamped step down (0) or up (1)
  for (genvar dir = 0; dir < DIRECTIONS; dir++) begin : gen_dir
    localparam logic UP = dir != 0;

    logic        [LOCK_COUNT_W-1:0] alt_run_next;
    logic signed [       NET_W-1:0] net_next;
    logic        [       NET_W-1:0] net_abs;
    logic                           block_pass;
    logic                           block_excessive;
    logic                           lock_declared;

    assign alt_run_next = ((state_q.alt_run == '0) || (state_q.last_up == UP)) ? COUNT_ONE
                                                                              : alt_run_inc;
    assign net_next = UP ? state_q.net + NET_ONE : state_q.net - NET_ONE;
    assign net_abs = $unsigned(net_next[NET_W-1] ? -net_next : net_next);

    assign block_pass = block_end && (net_abs <= NET_W'(cfg_balance));
    assign block_excessive = block_end && (net_abs > NET_W'(cfg_drop));
    assign lock_declared = (alt_run_next >= cfg_alternations) || block_pass;

    always_comb begin
      state_dir[dir]             = state_q;
      state_dir[dir].last_up     = UP;
      state_dir[dir].alt_run     = alt_run_next;
      state_dir[dir].block_steps = block_end ? '0 : block_steps_next[LOCK_COUNT_W-1:0];
      state_dir[dir].net         = block_end ? '0 : net_next;
      due_dir[dir]               = 1'b0;

      if (state_q.state == COEF_ACQUIRE) begin
        if (lock_declared) begin
          state_dir[dir].state       = COEF_LOCKED;
          state_dir[dir].gear        = '0;
          state_dir[dir].block_steps = '0;
          state_dir[dir].net         = '0;
          due_dir[dir]               = 1'b1;
        end
      end else begin
        if (block_pass) begin
          if (gear_room) begin
            state_dir[dir].gear = state_q.gear + GEAR_W'(1);
          end
          due_dir[dir] = 1'b1;
        end else if (block_excessive) begin
          state_dir[dir].state   = COEF_ACQUIRE;
          state_dir[dir].gear    = '0;
          state_dir[dir].alt_run = '0;
        end
      end
    end
  end

  // A snapshot is never due on a clamped step, which the step engine applies
  assign coef_slot_due_up   = due_dir[1];
  assign coef_slot_due_down = due_dir[0];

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

  // A clear of the loop type wins over a step landing on the same edge
  assign state_en = vote_coef_clear || slot_coef_step;
  assign state_d = vote_coef_clear ? COEF_FSM_RESET : state_step;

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
      .RESET_VALUE(SHIFT_W'(STEP_UNIT_SHIFT - LOOP_ACQ_RESET[EXPONENT_W-1:0]))
  ) u_shift_reg (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(1'b1),
      .d     (shift_d),
      .q     (coef_slot_shift)
  );

  // Status
  assign coef_locked = state_q.state == COEF_LOCKED;

  always_comb begin
    coef_status           = '0;
    coef_status.clamp_run = state_q.clamp_run;
    coef_status.alt_run   = state_q.alt_run;
    coef_status.exponent  = exponent;
    coef_status.locked    = coef_locked;
  end

endmodule
