// Channelizer ingress invariants, bound to every elb_chan_ingress
//
// The checker keeps its own block position from the anchors it sees in the compute tags and,
// while the block length holds still, predicts each alignment error and each new anchor.
module elb_chan_ingress_chk
  import elb_chan_pkg::*;
(
    input logic                         clk,
    input logic       [            2:0] rst_n,
    input logic                         s_axis_tvalid,
    input logic                         s_axis_tready,
    input logic       [     BEAT_W-1:0] s_axis_tdata,
    input logic       [  IN_USER_W-1:0] s_axis_tuser,
    input logic                         s_axis_tlast,
    input logic                         regs_ingress_enable,
    input logic       [BLOCK_LEN_W-1:0] regs_ingress_block_len,
    input logic                         regs_ingress_realign,
    input logic                         ingress_pfb_beat_valid,
    input logic       [     BEAT_W-1:0] ingress_pfb_beat_data,
    input logic                         ingress_pfb_beat_half,
    input logic                         ingress_pfb_compute_valid,
    input frame_tag_t                   ingress_pfb_compute_tag,
    input logic                         ingress_regs_align_error,
    input logic                         ingress_regs_break,
    input logic                         ingress_regs_aligned,
    input logic                         ingress_regs_history_full,
    input logic                         ingress_disagree
);

  localparam frame_tag_t ANCHOR_TAG = '{half: 1'b0, frame: '0, history_ok: 1'b0};
  localparam logic [FRAME_W-1:0] FRAME_LAST = FRAME_W'(FRAMES_PER_GROUP - 1);

  logic                         active;
  logic                         accept;

  // The beat of the previous cycle and what the ingress saw with it
  logic                         seen_accept_q;
  logic                         seen_start_q;
  logic                         seen_break_q;
  logic                         seen_last_q;
  logic       [BLOCK_LEN_W-1:0] seen_len_q;
  logic                         seen_aligned_q;
  logic                         seen_enable_q;
  logic                         seen_realign_q;
  logic                         seen_in_block;
  logic                         seen_idle;

  // Own block position and the last pass
  logic       [BLOCK_LEN_W-1:0] position_q;
  logic                         tracking_q;
  logic                         last_valid_q;
  frame_tag_t                   last_tag_q;

  logic                         anchor_tag;
  logic                         at_first;
  logic                         at_last;
  logic                         expect_error;
  logic                         expect_anchor;
  logic                         checked_beat;

  assign active = (rst_n[0] && rst_n[1]) || (rst_n[0] && rst_n[2]) || (rst_n[1] && rst_n[2]);
  assign accept = s_axis_tvalid && s_axis_tready;

  assign seen_in_block = seen_aligned_q && seen_enable_q && !seen_realign_q;
  assign seen_idle = !seen_aligned_q && !seen_enable_q;

  assign anchor_tag = ingress_pfb_compute_valid && (ingress_pfb_compute_tag == ANCHOR_TAG);

  always_ff @(posedge clk) begin
    if (!active) begin
      seen_accept_q  <= 1'b0;
      seen_start_q   <= 1'b0;
      seen_break_q   <= 1'b0;
      seen_last_q    <= 1'b0;
      seen_len_q     <= '0;
      seen_aligned_q <= 1'b0;
      seen_enable_q  <= 1'b0;
      seen_realign_q <= 1'b0;
    end else begin
      seen_accept_q  <= accept;
      seen_start_q   <= s_axis_tuser[USER_START];
      seen_break_q   <= s_axis_tuser[USER_START] && s_axis_tuser[USER_BREAK];
      seen_last_q    <= s_axis_tlast;
      seen_len_q     <= regs_ingress_block_len;
      seen_aligned_q <= ingress_regs_aligned;
      seen_enable_q  <= regs_ingress_enable;
      seen_realign_q <= regs_ingress_realign;
    end
  end

  // Position of the next beat, valid while the block length has held since the last anchor
  always_ff @(posedge clk) begin
    if (!active) begin
      position_q <= '0;
      tracking_q <= 1'b0;
    end else begin
      if (anchor_tag) begin
        position_q <= (seen_len_q == BLOCK_LEN_W'(1)) ? '0 : BLOCK_LEN_W'(1);
      end else if (ingress_pfb_compute_valid) begin
        position_q <= at_last ? '0 : position_q + BLOCK_LEN_W'(1);
      end
      if (!ingress_regs_aligned || (regs_ingress_block_len != seen_len_q)) begin
        tracking_q <= 1'b0;
      end else if (anchor_tag) begin
        tracking_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!active) begin
      last_valid_q <= 1'b0;
      last_tag_q   <= '0;
    end else if (ingress_pfb_compute_valid) begin
      last_valid_q <= 1'b1;
      last_tag_q   <= ingress_pfb_compute_tag;
    end
  end

  assign at_first = position_q == '0;
  assign at_last = position_q == seen_len_q - BLOCK_LEN_W'(1);

  assign checked_beat = seen_accept_q && seen_in_block && tracking_q && (seen_len_q != '0);
  assign expect_error = !seen_break_q && ((seen_start_q != at_first) || (seen_last_q != at_last));
  assign expect_anchor = seen_break_q || (seen_start_q && !at_first);

  // Input handshake
  a_ready_out_of_reset :
  assert property (@(posedge clk) s_axis_tready == active);

  a_beat_is_handshake :
  assert property (@(posedge clk) ingress_pfb_beat_valid == accept);

  // Only an accepted beat is used, and tdata may be unknown while tvalid is low
  a_beat_data_passes :
  assert property (@(posedge clk) accept |-> ingress_pfb_beat_data == s_axis_tdata);

  a_known_control :
  assert property (@(posedge clk) disable iff (!active) !$isunknown(
      {
        ingress_pfb_compute_valid,
        ingress_regs_align_error,
        ingress_regs_break,
        ingress_regs_aligned,
        ingress_regs_history_full,
        ingress_disagree
      }
  ));

  a_half_announced :
  assert property (@(posedge clk) disable iff (!active)
      ingress_pfb_compute_valid |-> ingress_pfb_compute_tag.half == $past(
      ingress_pfb_beat_half
  ));

  a_known_tag :
  assert property (@(posedge clk) disable iff (!active) ingress_pfb_compute_valid |-> !$isunknown(
      ingress_pfb_compute_tag
  ));

  // Passes and events follow an accepted beat
  a_pass_after_beat :
  assert property (@(posedge clk) disable iff (!active)
      ingress_pfb_compute_valid |-> seen_accept_q);

  a_event_after_beat :
  assert property (@(posedge clk) disable iff (!active)
      ingress_regs_align_error || ingress_regs_break |-> seen_accept_q);

  a_break_is_no_error :
  assert property (@(posedge clk) disable iff (!active)
      !(ingress_regs_align_error && ingress_regs_break));

  a_break_is_anchor :
  assert property (@(posedge clk) disable iff (!active) ingress_regs_break |-> anchor_tag);

  a_no_pass_when_idle :
  assert property (@(posedge clk) disable iff (!active) seen_idle |-> !ingress_pfb_compute_valid);

  a_ignored_beat_stops :
  assert property (@(posedge clk) disable iff (!active)
      seen_accept_q && seen_aligned_q && !seen_realign_q && !ingress_pfb_compute_valid
      |-> !seen_enable_q && !ingress_regs_aligned && !ingress_regs_align_error
          && !ingress_regs_break);

  a_aligned_beat_passes :
  assert property (@(posedge clk) disable iff (!active)
      seen_accept_q && seen_in_block |-> ingress_pfb_compute_valid);

  // Frame numbering: half 0 then half 1 of the same frame, frames in order from the anchor
  a_second_half_follows_first :
  assert property (@(posedge clk) disable iff (!active)
      ingress_pfb_compute_valid && ingress_pfb_compute_tag.half
      |-> last_valid_q && !last_tag_q.half
          && (last_tag_q.frame == ingress_pfb_compute_tag.frame)
          && (last_tag_q.history_ok == ingress_pfb_compute_tag.history_ok));

  a_next_frame_in_order :
  assert property (@(posedge clk) disable iff (!active)
      ingress_pfb_compute_valid && !ingress_pfb_compute_tag.half && !anchor_tag
      |-> last_valid_q && last_tag_q.half
          && (ingress_pfb_compute_tag.frame == last_tag_q.frame + FRAME_W'(1)));

  a_history_holds :
  assert property (@(posedge clk) disable iff (!active)
      ingress_pfb_compute_valid && !anchor_tag && last_tag_q.history_ok
      |-> ingress_pfb_compute_tag.history_ok);

  a_history_from_frame_seven :
  assert property (@(posedge clk) disable iff (!active)
      ingress_pfb_compute_valid && ingress_pfb_compute_tag.history_ok && !last_tag_q.history_ok
      |-> (ingress_pfb_compute_tag.frame == FRAME_LAST) && !ingress_pfb_compute_tag.half);

  a_history_full_aligned :
  assert property (@(posedge clk) disable iff (!active)
      ingress_regs_history_full |-> ingress_regs_aligned);

  // An aligned beat re-anchors only on a break or a misplaced start
  a_anchor_in_block_has_cause :
  assert property (@(posedge clk) disable iff (!active)
      anchor_tag && seen_in_block |-> ingress_regs_break || ingress_regs_align_error);

  // Block checks against the own position
  a_error_as_predicted :
  assert property (@(posedge clk) disable iff (!active)
      checked_beat |-> ingress_regs_align_error == expect_error);

  a_anchor_as_predicted :
  assert property (@(posedge clk) disable iff (!active)
      checked_beat |-> anchor_tag == expect_anchor);

  a_no_checks_without_length :
  assert property (@(posedge clk) disable iff (!active)
      seen_accept_q && (seen_len_q == '0) |-> !ingress_regs_align_error);

  // Cover points
  c_break :
  cover property (@(posedge clk) disable iff (!active) ingress_regs_break);
  c_align_error :
  cover property (@(posedge clk) disable iff (!active) ingress_regs_align_error);
  c_history_full :
  cover property (@(posedge clk) disable iff (!active) $rose(ingress_regs_history_full));
  c_drain_to_idle :
  cover property (@(posedge clk) disable iff (!active) $fell(
      ingress_regs_aligned
  ) && !regs_ingress_enable);
  c_checked_beat :
  cover property (@(posedge clk) disable iff (!active) checked_beat);

endmodule
