// Whole blocks into the FIFO RAM, bound to every elb_fifo_wr
module elb_fifo_block_chk
  import elb_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   link_up,
    input out_beat_t              corr_fifo_beat,
    input logic                   align_beat_locked,
    input logic                   align_beat_block_start,
    input logic [BLOCK_LEN_W-1:0] align_block_len,
    input logic                   wr_ram_en,
    input logic [     BEAT_W-1:0] wr_ram_data,
    input logic                   drop,
    input fifo_tag_t              tag
);

  logic                   active;
  logic                   enabled;
  logic                   offered_start_q;
  logic [BLOCK_LEN_W-1:0] offered_len_q;
  out_beat_t              offered_beat_q;
  logic [BLOCK_LEN_W-1:0] remaining_q;
  logic                   last_beat;
  logic                   break_due_q;
  logic                   written_q;
  logic                   start_written;

  // Checks start one cycle after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active <= 1'b0;
    end else begin
      active <= 1'b1;
    end
  end

  assign enabled = rst_n && active && link_up;

  // The beat offered one cycle before the write, and the beats its block still owes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offered_start_q <= 1'b0;
      offered_len_q   <= '0;
      remaining_q     <= '0;
    end else begin
      offered_start_q <= align_beat_locked && align_beat_block_start;
      offered_len_q   <= align_block_len;
      if (!link_up) begin
        remaining_q <= '0;
      end else if (wr_ram_en) begin
        remaining_q <= (remaining_q == '0) ? offered_len_q - 1'b1 : remaining_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    offered_beat_q <= corr_fifo_beat;
  end

  assign last_beat = (remaining_q == '0) ? offered_len_q == BLOCK_LEN_W'(1)
                                         : remaining_q == BLOCK_LEN_W'(1);

  // Whether the beat before the one at the RAM port was written
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q <= 1'b0;
    end else begin
      written_q <= wr_ram_en;
    end
  end

  // Causes of a break since the last block start written: reset, link loss, a beat offered
  // unlocked and a dropped block. The write of a block start clears it, and a cause in the
  // same cycle belongs to a later beat, so it wins.
  assign start_written = wr_ram_en && tag.block_start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      break_due_q <= 1'b1;
    end else if (!link_up || !align_beat_locked || drop) begin
      break_due_q <= 1'b1;
    end else if (start_written) begin
      break_due_q <= 1'b0;
    end
  end

  // A started block is written on every cycle to its end
  a_block_whole :
  assert property (@(posedge clk) disable iff (!enabled)
    remaining_q != '0 |-> wr_ram_en && !tag.block_start);

  // A block starts only on a block start that the aligner offered while locked
  a_block_on_offer :
  assert property (@(posedge clk) disable iff (!enabled)
    wr_ram_en && remaining_q == '0 |-> tag.block_start && offered_start_q);

  a_block_end :
  assert property (@(posedge clk) disable iff (!enabled)
    wr_ram_en |-> tag.block_end == last_beat);

  // Break mark on block starts only, exactly when the beat before was not written. A cause
  // does not need a mark, since lock can be lost and regained inside a block whose end the
  // next block then follows without a gap, but a gap needs a cause.
  a_break_on_start :
  assert property (@(posedge clk) disable iff (!enabled)
    wr_ram_en && tag.after_break |-> tag.block_start);

  a_break_after_gap :
  assert property (@(posedge clk) disable iff (!enabled)
    start_written && !written_q |-> tag.after_break);

  a_break_only_after_gap :
  assert property (@(posedge clk) disable iff (!enabled)
    start_written && written_q |-> !tag.after_break);

  a_gap_has_cause :
  assert property (@(posedge clk) disable iff (!enabled)
    start_written && !written_q |-> break_due_q);

  // Each beat written is the beat offered one cycle before
  a_beat_kept :
  assert property (@(posedge clk) disable iff (!enabled)
    wr_ram_en |-> wr_ram_data === offered_beat_q);

endmodule
