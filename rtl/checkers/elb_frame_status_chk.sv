// Aligner state and agreement count as FRAME_STATUS shows them, bound to every
// elb_frame_align
module elb_frame_status_chk
  import elb_pkg::*;
(
    input logic        clk,
    input logic [ 2:0] rst_n,
    input logic [31:0] frame_status
);

  localparam int unsigned STATE_LSB = 0;
  localparam int unsigned COUNT_LSB = 2;
  localparam int unsigned COUNT_W = 3;

  logic               run;
  frame_state_e       state;
  logic [COUNT_W-1:0] agreements;

  assign run = reset_vote(rst_n);
  assign state = frame_state_e'(frame_status[STATE_LSB+:2]);
  assign agreements = frame_status[COUNT_LSB+:COUNT_W];

  // The count is 0 while searching, below the lock count while confirming, and the lock
  // count while locked, from the first edge after reset on
  a_count_search :
  assert property (@(posedge clk) disable iff (!run) state == FRAME_SEARCH |-> agreements == '0);

  a_count_confirm :
  assert property (@(posedge clk) disable iff (!run)
    state == FRAME_CONFIRM |-> agreements < COUNT_W'(LOCK_AGREEMENTS));

  a_count_locked :
  assert property (@(posedge clk) disable iff (!run)
    state == FRAME_LOCKED |-> agreements == COUNT_W'(LOCK_AGREEMENTS));

  a_state_legal :
  assert property (@(posedge clk) disable iff (!run) frame_status[STATE_LSB+:2] != 2'd3);

endmodule
