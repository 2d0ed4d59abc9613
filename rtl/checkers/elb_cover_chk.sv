// Cover points of the verification plan, bound to elb_tiadc
//
// Each cover names one event that the tests must reach at least once. They watch the ports of
// the units and a few decode signals of the stream, register and store units. Events of the two
// clock domains are covered on their own clock. A reset in mid-traffic is sampled on sys_clk,
// whose period is the shorter, so that a reset pulse of one cycle of either clock is seen.
module elb_cover_chk
  import elb_pkg::*;
#(
    parameter variant_e VARIANT = VARIANT_GOS
) (
    // Clocks and resets
    input logic                                                  adc_clk,
    input logic                                                  sys_clk,
    input logic                                                  adc_rst_n,
    input logic                                                  sys_rst_n,
    input logic         [                 2:0]                   adc_rst_n_sync,
    input logic         [                 2:0]                   sys_rst_n_sync,
    // APB port and its decode
    input logic                                                  apb_psel,
    input logic                                                  apb_penable,
    input logic                                                  apb_pwrite,
    input logic                                                  apb_pready,
    input logic                                                  apb_pslverr,
    input logic                                                  regs_local_access,
    input logic                                                  regs_mapped,
    input logic                                                  regs_read_only,
    input logic                                                  regs_conv_lost,
    input logic         [          ALARMS-1:0]                   regs_alarm_set,
    input logic                                                  bridge_range_error,
    // Stream and FIFO
    input logic                                                  axis_tvalid,
    input logic         [      FIFO_PTR_W-1:0]                   fifo_level,
    input logic                                                  fifo_stream_active,
    input logic                                                  fifo_release,
    input logic                                                  fifo_release_filled,
    input logic                                                  fifo_release_complete,
    input logic                                                  fifo_block_drop,
    input logic                                                  fifo_block_start,
    // Frame aligner
    input frame_state_e                                          frame_state,
    input logic                                                  frame_alarm_event,
    input logic         [                31:0]                   frame_status,
    // Health monitor
    input logic                                                  mon_gate,
    input mon_flags_t                                            mon_flags,
    // Store writers
    input logic         [     STORE_WORDS-1:0][STORE_DATA_W-1:0] store_word,
    input logic         [STORE_REQUESTERS-1:0]                   store_grant,
    input logic                                                  recovery_valid,
    input logic         [    STORE_ADDR_W-1:0]                   recovery_index,
    input logic                                                  scrub_valid,
    input logic         [    STORE_ADDR_W-1:0]                   scrub_index,
    input logic                                                  lms_valid,
    input logic         [    STORE_ADDR_W-1:0]                   lms_index,
    // Estimator
    input coef_status_t [           COEFS-1:0]                   lms_coef_status,
    input logic         [      LOOP_TYPES-1:0]                   lms_loop_lock,
    input logic                                                  lms_runaway_event
);

  localparam int unsigned EARLY_W = 6;
  localparam logic [EARLY_W-1:0] EARLY_LIMIT = 6'd32;
  localparam int unsigned AGREE_LSB = 2;
  localparam int unsigned AGREE_W = 3;

  typedef logic [AGREE_W-1:0] agree_t;

  logic         [     SUBADCS-1:0] offset_locked;
  logic         [     SUBADCS-1:0] gain_locked;
  logic         [     SUBADCS-1:0] skew_locked;
  logic         [     SUBADCS-1:0] offset_locked_q;
  logic         [     SUBADCS-1:0] gain_locked_q;
  logic         [     SUBADCS-1:0] skew_locked_q;
  logic         [     SUBADCS-1:0] offset_stepped;
  logic         [     SUBADCS-1:0] gain_stepped;
  logic         [     SUBADCS-1:0] skew_stepped;

  logic                            adc_run;
  logic                            sys_run;
  logic                            apb_done;
  logic                            conv_done;
  logic                            recovery_landed;
  logic                            correction_landed;
  logic                            lms_landed;
  frame_state_e                    frame_state_q;
  logic                            frame_lost_q;
  logic                            drop_pending_q;
  logic                            adc_reset_pending_q;
  logic         [     EARLY_W-1:0] adc_release_age_q;
  logic                            restore_pending_q;
  logic         [STORE_ADDR_W-1:0] restore_index_q;
  agree_t                          agreements;

  assign adc_run           = reset_vote(adc_rst_n_sync);
  assign sys_run           = reset_vote(sys_rst_n_sync);

  // Completed APB transfers, and those carried by the bridge
  assign apb_done          = apb_psel && apb_penable && apb_pready;
  assign conv_done         = apb_done && !regs_local_access;

  // Store writes that landed
  assign recovery_landed   = recovery_valid && store_grant[REQ_RECOVERY];
  assign correction_landed = scrub_valid && store_grant[REQ_SCRUB];
  assign lms_landed        = lms_valid && store_grant[REQ_LMS];

  assign agreements        = frame_status[AGREE_LSB+:AGREE_W];

  // Loss of frame lock since the last lock, for the realign cover
  always_ff @(posedge adc_clk or negedge adc_run) begin
    if (!adc_run) begin
      frame_state_q <= FRAME_SEARCH;
      frame_lost_q  <= 1'b0;
    end else begin
      frame_state_q <= frame_state;
      if (frame_state == FRAME_LOCKED && frame_state_q != FRAME_LOCKED) begin
        frame_lost_q <= 1'b0;
      end else if (frame_state != FRAME_LOCKED && frame_state_q == FRAME_LOCKED) begin
        frame_lost_q <= 1'b1;
      end
    end
  end

  // A dropped block not yet followed by an admitted one
  always_ff @(posedge adc_clk or negedge adc_run) begin
    if (!adc_run) begin
      drop_pending_q <= 1'b0;
    end else if (fifo_block_drop) begin
      drop_pending_q <= 1'b1;
    end else if (fifo_block_start) begin
      drop_pending_q <= 1'b0;
    end
  end

  // Coefficient written by the estimator in the cycle before a runaway event
  always_ff @(posedge adc_clk or negedge adc_run) begin
    if (!adc_run) begin
      restore_pending_q <= 1'b0;
      restore_index_q   <= '0;
    end else begin
      restore_pending_q <= lms_landed && coef_word(lms_index);
      restore_index_q   <= lms_index;
    end
  end

  // A converter reset alone, until the first converter-side access completes. The flag is set
  // asynchronously, so that a pulse shorter than a system clock cycle still counts.
  always_ff @(posedge sys_clk or negedge adc_rst_n) begin
    if (!adc_rst_n) begin
      adc_reset_pending_q <= sys_rst_n;
    end else if (!sys_rst_n || conv_done) begin
      adc_reset_pending_q <= 1'b0;
    end
  end

  // System cycles since the converter reset pin rose, saturating
  always_ff @(posedge sys_clk or negedge adc_rst_n) begin
    if (!adc_rst_n) begin
      adc_release_age_q <= '0;
    end else if (adc_release_age_q != '1) begin
      adc_release_age_q <= adc_release_age_q + EARLY_W'(1);
    end
  end

  // Estimator, per loop type. The covers are written out per type, because Verilator merges
  // the points of a generate loop's iterations into one.
  always_comb begin
    for (int unsigned sub = 0; sub < SUBADCS; sub++) begin
      offset_locked[sub]  = lms_coef_status[COEF_OFFSET0+sub].locked;
      gain_locked[sub]    = lms_coef_status[COEF_GAIN0+sub].locked;
      skew_locked[sub]    = lms_coef_status[COEF_SKEW0+sub].locked;
      offset_stepped[sub] = lms_landed && lms_index == STORE_ADDR_W'(WORD_OFFSET + sub);
      gain_stepped[sub]   = lms_landed && lms_index == STORE_ADDR_W'(WORD_GAIN + sub);
      skew_stepped[sub]   = lms_landed && lms_index == STORE_ADDR_W'(WORD_SKEW + sub);
    end
  end

  always_ff @(posedge adc_clk or negedge adc_run) begin
    if (!adc_run) begin
      offset_locked_q <= '0;
      gain_locked_q   <= '0;
      skew_locked_q   <= '0;
    end else begin
      offset_locked_q <= offset_locked;
      gain_locked_q   <= gain_locked;
      skew_locked_q   <= skew_locked;
    end
  end

  c_offset_step_acquire :
  cover property (@(posedge adc_clk) disable iff (!adc_run) |(offset_stepped & ~offset_locked));
  c_offset_step_locked :
  cover property (@(posedge adc_clk) disable iff (!adc_run) |(offset_stepped & offset_locked));
  c_offset_lock :
  cover property (@(posedge adc_clk) disable iff (!adc_run) |(offset_locked & ~offset_locked_q));
  c_offset_lock_loss :
  cover property (@(posedge adc_clk) disable iff (!adc_run) |(~offset_locked & offset_locked_q));
  c_offset_loop_lock :
  cover property (@(posedge adc_clk) disable iff (!adc_run) $rose(lms_loop_lock[LOOP_OFFSET]));

  c_gain_step_acquire :
  cover property (@(posedge adc_clk) disable iff (!adc_run) |(gain_stepped & ~gain_locked));
  c_gain_step_locked :
  cover property (@(posedge adc_clk) disable iff (!adc_run) |(gain_stepped & gain_locked));
  c_gain_lock :
  cover property (@(posedge adc_clk) disable iff (!adc_run) |(gain_locked & ~gain_locked_q));
  c_gain_lock_loss :
  cover property (@(posedge adc_clk) disable iff (!adc_run) |(~gain_locked & gain_locked_q));
  c_gain_loop_lock :
  cover property (@(posedge adc_clk) disable iff (!adc_run) $rose(lms_loop_lock[LOOP_GAIN]));

  if (VARIANT == VARIANT_GOS) begin : gen_skew
    c_skew_step_acquire :
    cover property (@(posedge adc_clk) disable iff (!adc_run) |(skew_stepped & ~skew_locked));
    c_skew_step_locked :
    cover property (@(posedge adc_clk) disable iff (!adc_run) |(skew_stepped & skew_locked));
    c_skew_lock :
    cover property (@(posedge adc_clk) disable iff (!adc_run) |(skew_locked & ~skew_locked_q));
    c_skew_lock_loss :
    cover property (@(posedge adc_clk) disable iff (!adc_run) |(~skew_locked & skew_locked_q));
    c_skew_loop_lock :
    cover property (@(posedge adc_clk) disable iff (!adc_run) $rose(lms_loop_lock[LOOP_SKEW]));
  end

  // Runaway, and the coefficient written just before it equal to its snapshot
  c_runaway :
  cover property (@(posedge adc_clk) disable iff (!adc_run) lms_runaway_event);
  c_snapshot_restore :
  cover property (@(posedge adc_clk) disable iff (!adc_run)
      lms_runaway_event && restore_pending_q
      && store_word[restore_index_q] == store_word[restore_index_q+STORE_ADDR_W'(WORD_SNAP_GAIN)]);

  // Health monitor: each gate condition, and the gate falling after its hold-off
  c_gate_dead :
  cover property (@(posedge adc_clk) disable iff (!adc_run) mon_gate && $rose(mon_flags.dead));
  c_gate_over_range :
  cover property (@(posedge adc_clk) disable iff (!adc_run) mon_gate && $rose(
      mon_flags.over_range
  ));
  c_gate_fs4 :
  cover property (@(posedge adc_clk) disable iff (!adc_run) mon_gate && $rose(mon_flags.fs4));
  c_holdoff_end :
  cover property (@(posedge adc_clk) disable iff (!adc_run) $fell(mon_gate));

  // Scrubber, per word kind
  c_correct_coef :
  cover property (@(posedge adc_clk) disable iff (!adc_run)
      correction_landed && scrub_index < STORE_ADDR_W'(WORD_SNAP_GAIN));
  c_correct_snapshot :
  cover property (@(posedge adc_clk) disable iff (!adc_run)
      correction_landed && scrub_index >= STORE_ADDR_W'(WORD_SNAP_GAIN)
      && scrub_index < STORE_ADDR_W'(WORD_FRAME_CFG));
  c_correct_config :
  cover property (@(posedge adc_clk) disable iff (!adc_run)
      correction_landed && scrub_index >= STORE_ADDR_W'(WORD_FRAME_CFG));
  c_recover_coef :
  cover property (@(posedge adc_clk) disable iff (!adc_run)
      recovery_landed && recovery_index < STORE_ADDR_W'(WORD_SNAP_GAIN));
  c_recover_snapshot :
  cover property (@(posedge adc_clk) disable iff (!adc_run)
      recovery_landed && recovery_index >= STORE_ADDR_W'(WORD_SNAP_GAIN)
      && recovery_index < STORE_ADDR_W'(WORD_FRAME_CFG));
  c_recover_config :
  cover property (@(posedge adc_clk) disable iff (!adc_run)
      recovery_landed && recovery_index >= STORE_ADDR_W'(WORD_FRAME_CFG));

  // FIFO and stream
  c_fifo_full :
  cover property (@(posedge sys_clk) disable iff (!sys_run) fifo_level == FIFO_PTR_W'(FIFO_DEPTH));
  c_release_fill :
  cover property (@(posedge sys_clk) disable iff (!sys_run) fifo_release && fifo_release_filled);
  c_release_last_beat :
  cover property (@(posedge sys_clk) disable iff (!sys_run)
      fifo_release && !fifo_release_filled && fifo_release_complete);
  c_block_drop :
  cover property (@(posedge adc_clk) disable iff (!adc_run) fifo_block_drop);
  c_block_resume :
  cover property (@(posedge adc_clk) disable iff (!adc_run) drop_pending_q && fifo_block_start);

  // Frame aligner
  c_align_anchor :
  cover property (@(posedge adc_clk) disable iff (!adc_run) frame_state == FRAME_CONFIRM && $past(
      frame_state
  ) == FRAME_SEARCH);
  c_align_confirm :
  cover property (@(posedge adc_clk) disable iff (!adc_run)
      frame_state == FRAME_CONFIRM && agreements > $past(
      agreements
  ) && $past(
      agreements
  ) != '0);
  c_align_lock :
  cover property (@(posedge adc_clk) disable iff (!adc_run) frame_state == FRAME_LOCKED && $past(
      frame_state
  ) == FRAME_CONFIRM);
  c_align_loss_alarm :
  cover property (@(posedge adc_clk) disable iff (!adc_run) frame_alarm_event);
  c_align_loss_quiet :
  cover property (@(posedge adc_clk) disable iff (!adc_run) frame_state != FRAME_LOCKED && $past(
      frame_state
  ) == FRAME_LOCKED && !frame_alarm_event);
  c_align_moved :
  cover property (@(posedge adc_clk) disable iff (!adc_run) frame_state == FRAME_CONFIRM && $past(
      frame_state
  ) == FRAME_LOCKED);
  c_align_realign :
  cover property (@(posedge adc_clk) disable iff (!adc_run)
      frame_lost_q && frame_state == FRAME_LOCKED && frame_state_q == FRAME_CONFIRM);

  // Sticky alarm bits
  c_alarm_overflow :
  cover property (@(posedge sys_clk) disable iff (!sys_run) regs_alarm_set[ALARM_OVERFLOW]);
  c_alarm_underflow :
  cover property (@(posedge sys_clk) disable iff (!sys_run) regs_alarm_set[ALARM_UNDERFLOW]);
  c_alarm_frame :
  cover property (@(posedge sys_clk) disable iff (!sys_run) regs_alarm_set[ALARM_FRAME]);
  c_alarm_over_range :
  cover property (@(posedge sys_clk) disable iff (!sys_run) regs_alarm_set[ALARM_OVER_RANGE]);
  c_alarm_dead :
  cover property (@(posedge sys_clk) disable iff (!sys_run) regs_alarm_set[ALARM_DEAD]);
  c_alarm_ovr_rate :
  cover property (@(posedge sys_clk) disable iff (!sys_run) regs_alarm_set[ALARM_OVR_RATE]);
  c_alarm_fs4 :
  cover property (@(posedge sys_clk) disable iff (!sys_run) regs_alarm_set[ALARM_FS4]);
  c_alarm_stuck :
  cover property (@(posedge sys_clk) disable iff (!sys_run) regs_alarm_set[ALARM_STUCK]);
  c_alarm_missing :
  cover property (@(posedge sys_clk) disable iff (!sys_run) regs_alarm_set[ALARM_MISSING]);
  c_alarm_runaway :
  cover property (@(posedge sys_clk) disable iff (!sys_run) regs_alarm_set[ALARM_RUNAWAY]);
  c_alarm_tmr :
  cover property (@(posedge sys_clk) disable iff (!sys_run) regs_alarm_set[ALARM_TMR]);

  // APB error kinds
  c_error_unmapped :
  cover property (@(posedge sys_clk) disable iff (!sys_run)
      apb_done && apb_pslverr && regs_local_access && !regs_mapped);
  c_error_read_only :
  cover property (@(posedge sys_clk) disable iff (!sys_run)
      apb_done && apb_pslverr && regs_local_access && regs_mapped && apb_pwrite
      && regs_read_only);
  c_error_range :
  cover property (@(posedge adc_clk) disable iff (!adc_run) bridge_range_error);
  c_error_conv_reset :
  cover property (@(posedge sys_clk) disable iff (!sys_run)
      conv_done && apb_pslverr && regs_conv_lost);

  // Each reset alone in mid-traffic, sampled on the other domain's clock
  c_adc_reset_in_traffic :
  cover property (@(posedge sys_clk) sys_run && !adc_rst_n && $past(
      adc_rst_n
  ) && (fifo_stream_active || axis_tvalid));
  c_sys_reset_in_traffic :
  cover property (@(posedge sys_clk) adc_run && !sys_rst_n && $past(
      sys_rst_n
  ) && frame_state == FRAME_LOCKED);

  // First APB access after each reset: setup phase on the first edge after the release
  c_sys_reset_first_cycle :
  cover property (@(posedge sys_clk) sys_rst_n && !$past(
      sys_rst_n
  ) && adc_rst_n && apb_psel && !apb_penable);
  c_adc_reset_first_cycle :
  cover property (@(posedge sys_clk) disable iff (!sys_run) adc_rst_n && !$past(
      adc_rst_n
  ) && apb_psel && !apb_penable);
  c_adc_reset_first_conv_error :
  cover property (@(posedge sys_clk) disable iff (!sys_run)
      adc_reset_pending_q && conv_done && apb_pslverr);
  c_adc_reset_first_conv_okay :
  cover property (@(posedge sys_clk) disable iff (!sys_run)
      adc_reset_pending_q && conv_done && !apb_pslverr && adc_release_age_q < EARLY_LIMIT);

endmodule
