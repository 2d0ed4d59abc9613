// Frame aligner invariants, bound to every elb_frame_align
module elb_frame_align_chk
  import elb_pkg::*;
(
    input logic                           clk,
    input logic         [            2:0] rst_n,
    input logic                           beat_frame_sync,
    input logic         [BLOCK_LEN_W-1:0] cfg_block_len,
    input logic         [   BLOCKS_W-1:0] cfg_blocks,
    input logic                           cfg_written,
    input logic                           align_beat_locked,
    input logic                           align_beat_frame_start,
    input logic                           align_beat_block_start,
    input logic         [BLOCK_LEN_W-1:0] align_block_len,
    input frame_state_e                   frame_state,
    input logic                           frame_alarm_event,
    input logic         [           31:0] frame_status
);

  localparam int unsigned GAP_W = 32;
  localparam logic [GAP_W-1:0] GAP_ONE = 1;
  localparam int unsigned RUN_W = 3;
  localparam int unsigned STATUS_LEN_LSB = 8;
  localparam int unsigned STATUS_BLOCKS_LSB = 16;

  logic                   active;
  logic [      GAP_W-1:0] period;
  logic                   pulse_seen_q;
  logic [      GAP_W-1:0] pulse_gap_q;
  logic [      RUN_W-1:0] pulse_run_q;
  logic                   gap_matches;
  logic                   locked_prev_q;
  logic [BLOCK_LEN_W-1:0] block_gap_q;
  logic [      GAP_W-1:0] frame_gap_q;
  logic                   write_in_lock_q;
  logic                   cfg_write_q;
  logic                   lock_lost;

  assign active = reset_vote(rst_n);

  // Frame period latched by the aligner, as reported in FRAME_STATUS
  assign period = GAP_W'(frame_status[STATUS_LEN_LSB+:BLOCK_LEN_W])
                * GAP_W'(frame_status[STATUS_BLOCKS_LSB+:BLOCKS_W]);

  // Pulse spacing seen at the input
  assign gap_matches = pulse_seen_q && (pulse_gap_q == period);

  always_ff @(posedge clk or negedge active) begin
    if (!active) begin
      pulse_seen_q <= 1'b0;
      pulse_gap_q  <= '0;
      pulse_run_q  <= '0;
    end else if (beat_frame_sync) begin
      pulse_seen_q <= 1'b1;
      pulse_gap_q  <= GAP_ONE;
      if (!gap_matches) begin
        pulse_run_q <= '0;
      end else if (pulse_run_q != '1) begin
        pulse_run_q <= pulse_run_q + RUN_W'(1);
      end
    end else if (pulse_gap_q != '1) begin
      pulse_gap_q <= pulse_gap_q + GAP_ONE;
    end
  end

  // Beats since the last locked block and frame start
  always_ff @(posedge clk or negedge active) begin
    if (!active) begin
      locked_prev_q <= 1'b0;
      block_gap_q   <= '0;
      frame_gap_q   <= '0;
    end else begin
      locked_prev_q <= align_beat_locked;
      if (align_beat_block_start) begin
        block_gap_q <= BLOCK_LEN_W'(1);
      end else if (align_beat_locked && (block_gap_q != '1)) begin
        block_gap_q <= block_gap_q + BLOCK_LEN_W'(1);
      end
      if (align_beat_frame_start) begin
        frame_gap_q <= GAP_ONE;
      end else if (align_beat_locked && (frame_gap_q != '1)) begin
        frame_gap_q <= frame_gap_q + GAP_ONE;
      end
    end
  end

  // A FRAME_CFG write acts one beat after the store write
  always_ff @(posedge clk or negedge active) begin
    if (!active) begin
      cfg_write_q <= 1'b0;
    end else begin
      cfg_write_q <= cfg_written;
    end
  end

  // FRAME_CFG written during the current lock
  always_ff @(posedge clk or negedge active) begin
    if (!active) begin
      write_in_lock_q <= 1'b0;
    end else if (!align_beat_locked) begin
      write_in_lock_q <= 1'b0;
    end else if (cfg_write_q) begin
      write_in_lock_q <= 1'b1;
    end
  end

  assign lock_lost = (frame_state == FRAME_LOCKED) && !align_beat_locked;

  // Lock needs four agreeing pulses after the anchor
  a_lock_after_four_agreements :
  assert property (@(posedge clk) disable iff (!active)
      (frame_state == FRAME_CONFIRM) && align_beat_locked
      |-> beat_frame_sync && gap_matches && (pulse_run_q >= RUN_W'(LOCK_AGREEMENTS - 1)));

  a_lock_only_from_confirm_or_locked :
  assert property (@(posedge clk) disable iff (!active)
      align_beat_locked |-> (frame_state == FRAME_CONFIRM) || (frame_state == FRAME_LOCKED));

  // Start flags
  a_block_start_locked :
  assert property (@(posedge clk) disable iff (!active)
      align_beat_block_start |-> align_beat_locked);

  a_frame_start_block_start :
  assert property (@(posedge clk) disable iff (!active)
      align_beat_frame_start |-> align_beat_block_start);

  a_frame_start_has_pulse :
  assert property (@(posedge clk) disable iff (!active) align_beat_frame_start |-> beat_frame_sync);

  a_locked_pulse_is_frame_start :
  assert property (@(posedge clk) disable iff (!active)
      align_beat_locked && beat_frame_sync |-> align_beat_frame_start);

  a_lock_begins_at_frame_start :
  assert property (@(posedge clk) disable iff (!active)
      align_beat_locked && !locked_prev_q |-> align_beat_frame_start);

  // Blocks of exactly the latched length while locked
  a_block_start_on_length :
  assert property (@(posedge clk) disable iff (!active)
      align_beat_locked && locked_prev_q && (block_gap_q == align_block_len)
      |-> align_beat_block_start);

  a_block_start_not_early :
  assert property (@(posedge clk) disable iff (!active)
      align_beat_block_start && locked_prev_q |-> block_gap_q == align_block_len);

  a_frame_start_on_period :
  assert property (@(posedge clk) disable iff (!active)
      align_beat_locked && locked_prev_q && (frame_gap_q == period) |-> align_beat_frame_start);

  a_frame_start_not_early :
  assert property (@(posedge clk) disable iff (!active)
      align_beat_frame_start && locked_prev_q |-> frame_gap_q == period);

  a_block_len_stable_in_lock :
  assert property (@(posedge clk) disable iff (!active)
      align_beat_locked && locked_prev_q |-> $stable(
      align_block_len
  ));

  // State after a beat
  a_locked_beat_keeps_lock :
  assert property (@(posedge clk) disable iff (!active)
      align_beat_locked |=> frame_state == FRAME_LOCKED);

  a_unlocked_beat_leaves_lock :
  assert property (@(posedge clk) disable iff (!active)
      (frame_state == FRAME_LOCKED) && !align_beat_locked |=> frame_state != FRAME_LOCKED);

  a_write_restarts_search :
  assert property (@(posedge clk) disable iff (!active)
      cfg_write_q && (frame_state != FRAME_LOCKED) |=> frame_state == FRAME_SEARCH);

  a_write_blocks_lock :
  assert property (@(posedge clk) disable iff (!active)
      cfg_write_q && (frame_state != FRAME_LOCKED) |-> !align_beat_locked);

  // Alarm for a pulse fault in lock, never for a FRAME_CFG drop
  a_alarm_after_lost_lock :
  assert property (@(posedge clk) disable iff (!active) !lock_lost |=> !frame_alarm_event);

  a_alarm_on_pulse_fault :
  assert property (@(posedge clk) disable iff (!active)
      lock_lost && !write_in_lock_q |=> frame_alarm_event);

  a_alarm_off_block_boundary :
  assert property (@(posedge clk) disable iff (!active)
      lock_lost && (block_gap_q != align_block_len) |=> frame_alarm_event);

  a_no_alarm_on_cfg_drop :
  assert property (@(posedge clk) disable iff (!active)
      lock_lost && write_in_lock_q && (block_gap_q == align_block_len) |=> !frame_alarm_event);

  a_cfg_drop_at_block_boundary :
  assert property (@(posedge clk) disable iff (!active)
      !(align_beat_locked && locked_prev_q && write_in_lock_q
        && (block_gap_q == align_block_len)));

  // Legal values
  a_cfg_legal :
  assert property (@(posedge clk) disable iff (!active)
      (cfg_block_len != '0) && (cfg_block_len <= BLOCK_LEN_W'(BLOCK_LEN_MAX))
      && (cfg_blocks != '0));

  a_state_legal :
  assert property (@(posedge clk) disable iff (!active)
      (frame_state == FRAME_SEARCH) || (frame_state == FRAME_CONFIRM)
      || (frame_state == FRAME_LOCKED));

  a_block_len_legal :
  assert property (@(posedge clk) disable iff (!active)
      (align_block_len != '0) && (align_block_len <= BLOCK_LEN_W'(BLOCK_LEN_MAX)));

  a_status_state :
  assert property (@(posedge clk) disable iff (!active) frame_status[1:0] == frame_state);

  a_no_x :
  assert property (@(posedge clk) disable iff (!active) !$isunknown(
      {
        align_beat_locked,
        align_beat_frame_start,
        align_beat_block_start,
        align_block_len,
        frame_state,
        frame_alarm_event,
        frame_status
      }
  ));

endmodule
