// Frame aligner
//
// We track where each beat of the corrected stream sits in the payload frame of L x M beats,
// with a beat-in-block and a block-in-frame counter. The first sync pulse becomes the anchor,
// and lock is declared when four more pulses land on the counted frame boundary. A missing or
// moved pulse drops lock with an alarm, and a FRAME_CFG write drops it quietly at the next
// block boundary. The per-beat outputs come only from the voted registers and the beat's own
// flag, so the write side can register them together with the beat.
module elb_frame_align
  import elb_pkg::*;
#(
    parameter int unsigned SETTLE_BEATS = DP_STAGES_GOS
) (
    input  logic                           clk,
    input  logic         [            2:0] rst_n,
    input  logic                           beat_frame_sync,
    input  logic         [BLOCK_LEN_W-1:0] cfg_block_len,
    input  logic         [   BLOCKS_W-1:0] cfg_blocks,
    input  logic                           cfg_written,
    output logic                           align_beat_locked,
    output logic                           align_beat_frame_start,
    output logic                           align_beat_block_start,
    output logic         [BLOCK_LEN_W-1:0] align_block_len,
    output frame_state_e                   frame_state,
    output logic                           frame_alarm_event,
    output logic         [           31:0] frame_status
);

  localparam int unsigned BEAT_POS_W = $clog2(BLOCK_LEN_MAX);
  localparam int unsigned SETTLE_W = $clog2(SETTLE_BEATS + 1);
  localparam logic [SETTLE_W-1:0] SETTLE_RESET = SETTLE_W'(SETTLE_BEATS);
  localparam int unsigned AGREE_W = $clog2(LOCK_AGREEMENTS + 1);
  localparam logic [AGREE_W-1:0] AGREE_LOCKED = AGREE_W'(LOCK_AGREEMENTS);
  localparam logic [AGREE_W-1:0] AGREE_LAST = AGREE_W'(LOCK_AGREEMENTS - 1);

  localparam logic [BLOCK_LEN_W-1:0] BLOCK_LEN_RESET =
      FRAME_CFG_RESET[FRAME_CFG_LEN_LSB+:BLOCK_LEN_W];
  localparam logic [BLOCKS_W-1:0] BLOCKS_RESET = FRAME_CFG_RESET[FRAME_CFG_BLOCKS_LSB+:BLOCKS_W];

  // Where the current beat sits, registered one beat ahead
  typedef struct packed {
    logic frame_start;
    logic block_start;
  } position_flags_t;

  localparam position_flags_t POSITION_FLAGS_RESET = '{frame_start: 1'b1, block_start: 1'b1};

  // FRAME_STATUS layout
  typedef struct packed {
    logic [BLOCKS_W-1:0]    blocks;
    logic [1:0]             reserved_hi;
    logic [BLOCK_LEN_W-1:0] block_len;
    logic [2:0]             reserved_lo;
    logic [AGREE_W-1:0]     agreements;
    frame_state_e           state;
  } frame_status_t;

  // Voted registers
  logic            [$bits(frame_state_e)-1:0] state_bits_q;
  frame_state_e                               state_q;
  logic            [             AGREE_W-1:0] agree_q;
  logic            [          BEAT_POS_W-1:0] beat_pos_q;
  logic            [            BLOCKS_W-1:0] block_pos_q;
  position_flags_t                            position_q;
  logic            [         BLOCK_LEN_W-1:0] block_len_q;
  logic            [            BLOCKS_W-1:0] blocks_q;
  logic                                       cfg_pending_q;
  logic                                       cfg_write_q;
  logic                                       alarm_q;
  logic            [            SETTLE_W-1:0] settle_q;

  // Next values and enables
  frame_state_e                               state_d;
  frame_state_e                               state_after_pulse;
  logic            [             AGREE_W-1:0] agree_d;
  logic                                       agree_en;
  logic            [          BEAT_POS_W-1:0] beat_pos_d;
  logic            [            BLOCKS_W-1:0] block_pos_d;
  position_flags_t                            position_d;
  logic                                       position_en;
  logic                                       cfg_pending_d;
  logic                                       alarm_d;

  // Per-beat decode
  logic                                       pulse;
  logic                                       in_search;
  logic                                       in_confirm;
  logic                                       in_locked;
  logic                                       pulse_on_boundary;
  logic                                       pulse_missing;
  logic                                       pulse_moved;
  logic                                       confirm_agree;
  logic                                       lock_declared;
  logic                                       cfg_drop;
  logic                                       lock_lost;
  logic                                       beat_locked;
  logic                                       take_anchor;

  // Counter wrap
  logic            [            BEAT_POS_W:0] beat_pos_inc;
  logic            [              BLOCKS_W:0] block_pos_inc;
  logic                                       beat_wrap;
  logic                                       block_wrap;
  logic                                       anchor_len_one;
  logic                                       anchor_blocks_one;

  frame_status_t                              status;

  assign state_q = frame_state_e'(state_bits_q);

  // Beat classification
  assign in_search = state_q == FRAME_SEARCH;
  assign in_confirm = state_q == FRAME_CONFIRM;
  assign in_locked = state_q == FRAME_LOCKED;

  // The datapath still holds beats sampled before the reset ended, so their pulses are ignored
  assign pulse = beat_frame_sync && (settle_q == '0);

  assign pulse_on_boundary = pulse && position_q.frame_start;
  assign pulse_missing = !pulse && position_q.frame_start;
  assign pulse_moved = pulse && !position_q.frame_start;

  assign confirm_agree = in_confirm && pulse_on_boundary;
  assign lock_declared = confirm_agree && (agree_q == AGREE_LAST);

  // A pending FRAME_CFG write ends lock at a block boundary and hides that beat's pulse
  assign cfg_drop = in_locked && cfg_pending_q && position_q.block_start;
  assign lock_lost = in_locked && (cfg_drop || pulse_missing || pulse_moved);
  assign beat_locked = (in_locked && !lock_lost) || (lock_declared && !cfg_write_q);

  assign take_anchor = (in_search && pulse)
                     || ((in_confirm || (in_locked && !cfg_drop)) && pulse_moved);

  // Beat outputs
  assign align_beat_locked = beat_locked;
  assign align_beat_frame_start = beat_locked && position_q.frame_start;
  assign align_beat_block_start = beat_locked && position_q.block_start;
  assign align_block_len = block_len_q;

  // State after this beat's pulse
  always_comb begin
    state_after_pulse = state_q;
    case (state_q)
      FRAME_SEARCH: begin
        if (take_anchor) begin
          state_after_pulse = FRAME_CONFIRM;
        end
      end
      FRAME_CONFIRM: begin
        if (lock_declared) begin
          state_after_pulse = FRAME_LOCKED;
        end else if (pulse_missing) begin
          state_after_pulse = FRAME_SEARCH;
        end
      end
      FRAME_LOCKED: begin
        if (cfg_drop || pulse_missing) begin
          state_after_pulse = FRAME_SEARCH;
        end else if (pulse_moved) begin
          state_after_pulse = FRAME_CONFIRM;
        end
      end
      default: begin
        state_after_pulse = FRAME_SEARCH;
      end
    endcase
  end

  // A FRAME_CFG write acts on the beat after the store write, the first one whose config
  // inputs show the new word, so an anchor taken from then on latches the new L and M. Outside
  // LOCKED it restarts the search after this beat, even one that would have declared lock.
  always_comb begin
    state_d = state_after_pulse;
    if (cfg_write_q && !in_locked) begin
      state_d = FRAME_SEARCH;
    end
  end

  assign cfg_pending_d = (state_d == FRAME_LOCKED) && (cfg_pending_q || cfg_write_q);

  // Agreement count
  always_comb begin
    agree_en = 1'b1;
    agree_d  = agree_q;
    if (state_d == FRAME_SEARCH || take_anchor) begin
      agree_d = '0;
    end else if (lock_declared) begin
      agree_d = AGREE_LOCKED;
    end else if (confirm_agree) begin
      agree_d = agree_q + AGREE_W'(1);
    end else begin
      agree_en = 1'b0;
    end
  end

  // Position counters
  assign beat_pos_inc = {1'b0, beat_pos_q} + (BEAT_POS_W + 1)'(1);
  assign block_pos_inc = {1'b0, block_pos_q} + (BLOCKS_W + 1)'(1);
  assign beat_wrap = beat_pos_inc == block_len_q;
  assign block_wrap = block_pos_inc == {1'b0, blocks_q};

  assign anchor_len_one = cfg_block_len == BLOCK_LEN_W'(1);
  assign anchor_blocks_one = cfg_blocks == BLOCKS_W'(1);

  assign position_en = take_anchor || !in_search;

  always_comb begin
    if (take_anchor) begin
      beat_pos_d = anchor_len_one ? '0 : BEAT_POS_W'(1);
      block_pos_d = (anchor_len_one && !anchor_blocks_one) ? BLOCKS_W'(1) : '0;
      position_d.block_start = anchor_len_one;
      position_d.frame_start = anchor_len_one && anchor_blocks_one;
    end else begin
      beat_pos_d  = beat_wrap ? '0 : beat_pos_inc[BEAT_POS_W-1:0];
      block_pos_d = block_pos_q;
      if (beat_wrap) begin
        block_pos_d = block_wrap ? '0 : block_pos_inc[BLOCKS_W-1:0];
      end
      position_d.block_start = beat_wrap;
      position_d.frame_start = beat_wrap && block_wrap;
    end
  end

  // Frame alarm, one cycle after the beat that lost lock
  assign alarm_d = in_locked && !cfg_drop && (pulse_missing || pulse_moved);

  // Triplicated registers
  elb_tmr_reg #(
      .WIDTH      ($bits(frame_state_e)),
      .RESET_VALUE(FRAME_SEARCH)
  ) u_state_reg (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(1'b1),
      .d     (state_d),
      .q     (state_bits_q)
  );

  elb_tmr_reg #(
      .WIDTH      (AGREE_W),
      .RESET_VALUE('0)
  ) u_agree_reg (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(agree_en),
      .d     (agree_d),
      .q     (agree_q)
  );

  elb_tmr_reg #(
      .WIDTH      (BEAT_POS_W),
      .RESET_VALUE('0)
  ) u_beat_pos_reg (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(position_en),
      .d     (beat_pos_d),
      .q     (beat_pos_q)
  );

  elb_tmr_reg #(
      .WIDTH      (BLOCKS_W),
      .RESET_VALUE('0)
  ) u_block_pos_reg (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(position_en),
      .d     (block_pos_d),
      .q     (block_pos_q)
  );

  elb_tmr_reg #(
      .WIDTH      ($bits(position_flags_t)),
      .RESET_VALUE(POSITION_FLAGS_RESET)
  ) u_position_reg (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(position_en),
      .d     (position_d),
      .q     (position_q)
  );

  elb_tmr_reg #(
      .WIDTH      (BLOCK_LEN_W),
      .RESET_VALUE(BLOCK_LEN_RESET)
  ) u_block_len_reg (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(take_anchor),
      .d     (cfg_block_len),
      .q     (block_len_q)
  );

  elb_tmr_reg #(
      .WIDTH      (BLOCKS_W),
      .RESET_VALUE(BLOCKS_RESET)
  ) u_blocks_reg (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(take_anchor),
      .d     (cfg_blocks),
      .q     (blocks_q)
  );

  elb_tmr_reg #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_cfg_pending_reg (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(1'b1),
      .d     (cfg_pending_d),
      .q     (cfg_pending_q)
  );

  elb_tmr_reg #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_cfg_write_reg (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(1'b1),
      .d     (cfg_written),
      .q     (cfg_write_q)
  );

  elb_tmr_reg #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_alarm_reg (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(1'b1),
      .d     (alarm_d),
      .q     (alarm_q)
  );

  // Settling after reset
  elb_tmr_reg #(
      .WIDTH      (SETTLE_W),
      .RESET_VALUE(SETTLE_RESET)
  ) u_settle_reg (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(settle_q != '0),
      .d     (settle_q - SETTLE_W'(1)),
      .q     (settle_q)
  );

  // Status
  assign frame_state = state_q;
  assign frame_alarm_event = alarm_q;

  always_comb begin
    status = '0;
    status.blocks = blocks_q;
    status.block_len = block_len_q;
    status.agreements = agree_q;
    status.state = state_q;
  end

  assign frame_status = status;

endmodule
