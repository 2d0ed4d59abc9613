// Channelizer ingress
//
// We accept every input beat once out of reset and number it. The anchor, the first tuser[0]
// after reset, enable or a realign request, is beat 0 of frame 0 of group 0. From there a
// block position counter checks tuser[0] and tlast against the programmed block length, and a
// beat-in-group counter numbers the frames. Every beat accepted while aligned asks the filter
// for one pass: the frame's first beat for branches 32 to 63, its second for branches 0 to 31.
// The enable is looked at only on the first beat of a group, where a clear enable stops us.
module elb_chan_ingress
  import elb_chan_pkg::*;
(
    input  logic                         clk,
    input  logic       [            2:0] rst_n,
    input  logic                         s_axis_tvalid,
    output logic                         s_axis_tready,
    input  logic       [     BEAT_W-1:0] s_axis_tdata,
    input  logic       [  IN_USER_W-1:0] s_axis_tuser,
    input  logic                         s_axis_tlast,
    input  logic                         regs_ingress_enable,
    input  logic       [BLOCK_LEN_W-1:0] regs_ingress_block_len,
    input  logic                         regs_ingress_realign,
    output logic                         ingress_pfb_beat_valid,
    output logic       [     BEAT_W-1:0] ingress_pfb_beat_data,
    output logic                         ingress_pfb_beat_half,
    output logic                         ingress_pfb_compute_valid,
    output frame_tag_t                   ingress_pfb_compute_tag,
    output logic                         ingress_regs_align_error,
    output logic                         ingress_regs_break,
    output logic                         ingress_regs_aligned,
    output logic                         ingress_regs_history_full,
    output logic                         ingress_disagree
);

  localparam int unsigned BEAT_COUNT_W = $clog2(BEATS_PER_GROUP);
  localparam logic [BEAT_COUNT_W-1:0] COUNT_LAST = BEAT_COUNT_W'(BEATS_PER_GROUP - 1);
  localparam logic [FRAME_W-1:0] FRAME_LAST = FRAME_W'(FRAMES_PER_GROUP - 1);
  localparam int unsigned HALF_BIT = $clog2(BEATS_PER_FRAME) - 1;

  typedef enum logic [1:0] {
    INGRESS_IDLE    = 2'd0,
    INGRESS_WAIT    = 2'd1,
    INGRESS_ALIGNED = 2'd2
  } ingress_state_e;

  typedef struct packed {
    logic align_error;
    logic break_mark;
  } ingress_events_t;

  // Voted registers
  logic            [$bits(ingress_state_e)-1:0] state_bits_q;
  ingress_state_e                               state_q;
  logic            [           BLOCK_LEN_W-1:0] position_q;
  logic            [          BEAT_COUNT_W-1:0] count_q;
  logic                                         history_q;
  logic                                         compute_valid_q;
  frame_tag_t                                   compute_tag_q;
  ingress_events_t                              events_q;

  // Next values
  ingress_state_e                               mode;
  ingress_state_e                               state_d;
  logic            [           BLOCK_LEN_W-1:0] position_d;
  logic            [          BEAT_COUNT_W-1:0] count_d;
  logic                                         history_d;
  logic                                         counters_en;
  frame_tag_t                                   compute_tag_d;
  ingress_events_t                              events_d;

  // Beat decode
  logic                                         ready;
  logic                                         accept;
  logic                                         mark_start;
  logic                                         mark_break;
  logic                                         stop;
  logic                                         in_block;
  logic                                         checking;
  logic                                         at_first;
  logic                                         at_last;
  logic            [           BLOCK_LEN_W-1:0] last_position;
  logic            [           BLOCK_LEN_W-1:0] beat_position;
  logic                                         start_early;
  logic                                         start_missing;
  logic                                         last_wrong;
  logic                                         anchor;
  logic                                         compute;
  logic            [          BEAT_COUNT_W-1:0] beat_count;
  logic            [               FRAME_W-1:0] beat_frame;

  logic            [                       6:0] disagree;

  assign state_q = ingress_state_e'(state_bits_q);

  // Input handshake
  assign ready = (rst_n[0] && rst_n[1]) || (rst_n[0] && rst_n[2]) || (rst_n[1] && rst_n[2]);
  assign s_axis_tready = ready;
  assign accept = s_axis_tvalid && ready;

  assign ingress_pfb_beat_valid = accept;
  assign ingress_pfb_beat_data = s_axis_tdata;

  assign mark_start = s_axis_tuser[USER_START];
  assign mark_break = mark_start && s_axis_tuser[USER_BREAK];

  // Mode for this cycle's beat. A realign request and a change of enable act on the beat of
  // the same cycle, which is the first cycle the new register value is in force.
  always_comb begin
    mode = state_q;
    if (regs_ingress_realign && (state_q != INGRESS_IDLE)) begin
      mode = INGRESS_WAIT;
    end
    case (mode)
      INGRESS_IDLE, INGRESS_WAIT: begin
        mode = regs_ingress_enable ? INGRESS_WAIT : INGRESS_IDLE;
      end
      INGRESS_ALIGNED: begin
        mode = INGRESS_ALIGNED;
      end
      default: begin
        mode = INGRESS_IDLE;
      end
    endcase
  end

  // A clear enable on the first beat of a group stops us there, and that beat is ignored
  assign stop = accept && (mode == INGRESS_ALIGNED) && !regs_ingress_enable && (count_q == '0);
  assign in_block = (mode == INGRESS_ALIGNED) && !stop;

  // Block checks. The position wraps where it equals the length less one, so after a shorter length is
  // written past it, it runs on to the end of its range first.
  assign last_position = regs_ingress_block_len - BLOCK_LEN_W'(1);
  assign at_first = position_q == '0;
  assign at_last = position_q == last_position;
  assign checking = in_block && (regs_ingress_block_len != '0);

  assign start_early = checking && mark_start && !mark_break && !at_first;
  assign start_missing = checking && !mark_start && at_first;
  assign last_wrong = checking && !mark_break && (s_axis_tlast != at_last);

  assign anchor = accept && (((mode == INGRESS_WAIT) && mark_start)
                          || (in_block && mark_break) || start_early);

  assign events_d.align_error = accept && (start_early || start_missing || last_wrong);
  assign events_d.break_mark = accept && mark_break && ((mode == INGRESS_WAIT) || in_block);

  // Beat and frame numbers
  assign compute = accept && (anchor || in_block);
  assign counters_en = compute;

  assign beat_count = anchor ? '0 : count_q;
  assign beat_frame = beat_count[BEAT_COUNT_W-1-:FRAME_W];

  assign count_d = beat_count + BEAT_COUNT_W'(1);

  assign beat_position = anchor ? '0 : position_q;
  assign position_d = (beat_position == last_position) ? '0 : beat_position + BLOCK_LEN_W'(1);

  // Frame tag of this beat's pass
  assign compute_tag_d.half = beat_count[HALF_BIT];
  assign compute_tag_d.frame = beat_frame;
  assign compute_tag_d.history_ok = !anchor && (history_q || (beat_frame == FRAME_LAST));

  // The filter keeps local copies of the half to drive its multiplexers
  assign ingress_pfb_beat_half = compute_tag_d.half;

  // State after this beat
  always_comb begin
    state_d = mode;
    if (stop) begin
      state_d = INGRESS_IDLE;
    end else if (anchor) begin
      state_d = INGRESS_ALIGNED;
    end
  end

  // History full once the 16 beats after the anchor are in
  always_comb begin
    history_d = history_q;
    if (anchor || (state_d == INGRESS_IDLE) || (state_d == INGRESS_WAIT)) begin
      history_d = 1'b0;
    end else if (compute && (beat_count == COUNT_LAST)) begin
      history_d = 1'b1;
    end
  end

  // Triplicated registers
  elb_tmr_reg_mon #(
      .WIDTH      ($bits(ingress_state_e)),
      .RESET_VALUE(INGRESS_IDLE)
  ) u_state_reg (
      .clk     (clk),
      .rst_n   (rst_n),
      .enable  (1'b1),
      .d       (state_d),
      .q       (state_bits_q),
      .disagree(disagree[0])
  );

  elb_tmr_reg_mon #(
      .WIDTH      (BLOCK_LEN_W),
      .RESET_VALUE('0)
  ) u_position_reg (
      .clk     (clk),
      .rst_n   (rst_n),
      .enable  (counters_en),
      .d       (position_d),
      .q       (position_q),
      .disagree(disagree[1])
  );

  elb_tmr_reg_mon #(
      .WIDTH      (BEAT_COUNT_W),
      .RESET_VALUE('0)
  ) u_count_reg (
      .clk     (clk),
      .rst_n   (rst_n),
      .enable  (counters_en),
      .d       (count_d),
      .q       (count_q),
      .disagree(disagree[2])
  );

  elb_tmr_reg_mon #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_history_reg (
      .clk     (clk),
      .rst_n   (rst_n),
      .enable  (1'b1),
      .d       (history_d),
      .q       (history_q),
      .disagree(disagree[3])
  );

  elb_tmr_reg_mon #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_compute_valid_reg (
      .clk     (clk),
      .rst_n   (rst_n),
      .enable  (1'b1),
      .d       (compute),
      .q       (compute_valid_q),
      .disagree(disagree[4])
  );

  elb_tmr_reg_mon #(
      .WIDTH      ($bits(frame_tag_t)),
      .RESET_VALUE('0)
  ) u_compute_tag_reg (
      .clk     (clk),
      .rst_n   (rst_n),
      .enable  (compute),
      .d       (compute_tag_d),
      .q       (compute_tag_q),
      .disagree(disagree[5])
  );

  elb_tmr_reg_mon #(
      .WIDTH      ($bits(ingress_events_t)),
      .RESET_VALUE('0)
  ) u_events_reg (
      .clk     (clk),
      .rst_n   (rst_n),
      .enable  (1'b1),
      .d       (events_d),
      .q       (events_q),
      .disagree(disagree[6])
  );

  // Outputs
  assign ingress_pfb_compute_valid = compute_valid_q;
  assign ingress_pfb_compute_tag = compute_tag_q;

  assign ingress_regs_align_error = events_q.align_error;
  assign ingress_regs_break = events_q.break_mark;
  assign ingress_regs_aligned = state_q == INGRESS_ALIGNED;
  assign ingress_regs_history_full = history_q;

  assign ingress_disagree = |disagree;

endmodule
