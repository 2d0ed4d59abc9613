// Two-entry output buffer of one port: occupancy and the read credit
module elb_chan_out_chk (
    input logic clk,
    input logic rst_n,
    input logic head_valid,
    input logic skid_valid,
    input logic push,
    input logic pop,
    input logic ready
);

  // The second entry fills only behind the head
  a_skid_behind_head :
  assert property (@(posedge clk) disable iff (!rst_n) skid_valid |-> head_valid);

  // A beat never arrives at a full buffer that does not send
  a_room_for_push :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !(skid_valid && !pop));

  // Full throughput: with the head leaving and nothing in flight, a read may always be issued
  a_ready_when_draining :
  assert property (@(posedge clk) disable iff (!rst_n) pop && !push |-> ready);

  c_buffer_full :
  cover property (@(posedge clk) disable iff (!rst_n) skid_valid && !pop);

endmodule
