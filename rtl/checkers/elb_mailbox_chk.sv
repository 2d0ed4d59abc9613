// Mailbox event toggles, bound to every elb_reg_bridge
module elb_mailbox_chk
  import elb_pkg::*;
(
    input logic              clk,
    input logic [       2:0] rst_n,
    input logic [EVENTS-1:0] conv_bridge_event,
    input logic              mailbox_load,
    input logic [EVENTS-1:0] toggle_before,
    input logic [EVENTS-1:0] toggle_after
);

  logic              run;
  logic [EVENTS-1:0] since_load_q;

  assign run = reset_vote(rst_n);

  // Events seen since the last copy was loaded
  always_ff @(posedge clk or negedge run) begin
    if (!run) begin
      since_load_q <= '0;
    end else if (mailbox_load) begin
      since_load_q <= '0;
    end else begin
      since_load_q <= since_load_q | conv_bridge_event;
    end
  end

  // Every copy toggles exactly the events that came since the copy before it, this cycle's
  // included, so no event is lost and none is made up
  a_copy_toggles :
  assert property (@(posedge clk) disable iff (!run)
    mailbox_load |-> (toggle_after ^ toggle_before) == (since_load_q | conv_bridge_event));

endmodule
