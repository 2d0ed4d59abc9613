// AXI4-Stream handshake and block framing, bound to every elb_fifo_rd
module elb_axis_chk
  import elb_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   tvalid,
    input logic                   tready,
    input logic [     BEAT_W-1:0] tdata,
    input logic [AXIS_USER_W-1:0] tuser,
    input logic                   tlast,
    input logic                   stream_abort
);

  logic active;
  logic enabled;
  logic transfer;
  logic abort_start;
  logic in_block_q;
  logic in_block_d;
  logic abort_q;
  logic tail_q;
  logic tail_d;
  logic first_beat;
  logic fresh_start;
  logic break_due_q;

  // Checks start one cycle after reset, and stop as soon as it asserts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active <= 1'b0;
    end else begin
      active <= 1'b1;
    end
  end

  // The reset level counts as well. A reset that is already low at time 0 has no falling
  // edge, so until the first clock edge active still holds its initial value.
  assign enabled = rst_n && active;
  assign transfer = tvalid && tready;
  assign abort_start = stream_abort && !abort_q;

  // Block tracking. An abort lets the beat being presented go out, then closes the block.
  always_comb begin
    in_block_d = transfer ? !tlast : in_block_q;
    tail_d = tail_q;
    if (tail_q && transfer) begin
      in_block_d = 1'b0;
      tail_d = 1'b0;
    end
    if (abort_start) begin
      if (tvalid && !tready) begin
        tail_d = 1'b1;
      end else begin
        in_block_d = 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_block_q <= 1'b0;
      abort_q    <= 1'b0;
      tail_q     <= 1'b0;
    end else begin
      in_block_q <= in_block_d;
      abort_q    <= stream_abort;
      tail_q     <= tail_d;
    end
  end

  // A reset or an abort is a break, so the first block start that was not already presented
  // when it came must carry the mark
  assign first_beat  = transfer && tuser[0];
  assign fresh_start = first_beat && !tail_q && !abort_start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      break_due_q <= 1'b1;
    end else if (abort_start) begin
      break_due_q <= 1'b1;
    end else if (fresh_start) begin
      break_due_q <= 1'b0;
    end
  end

  // Handshake
  a_valid_held :
  assert property (@(posedge clk) disable iff (!enabled) tvalid && !tready |=> tvalid);

  a_payload_stable :
  assert property (@(posedge clk) disable iff (!enabled) tvalid && !tready |=> $stable(
      tdata
  ) && $stable(
      tuser
  ) && $stable(
      tlast
  ));

  // Framing
  a_start_has_user :
  assert property (@(posedge clk) disable iff (!enabled) transfer && !in_block_q |-> tuser[0]);

  a_user_outside_block :
  assert property (@(posedge clk) disable iff (!enabled) transfer && tuser[0] |-> !in_block_q);

  a_last_inside_block :
  assert property (@(posedge clk) disable iff (!enabled)
    transfer && tlast |-> in_block_q || tuser[0]);

  // Break mark
  a_break_with_start :
  assert property (@(posedge clk) disable iff (!enabled) tvalid && tuser[1] |-> tuser[0]);

  a_break_after_abort :
  assert property (@(posedge clk) disable iff (!enabled) fresh_start && break_due_q |-> tuser[1]);

endmodule
