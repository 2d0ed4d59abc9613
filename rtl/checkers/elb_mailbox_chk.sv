// Mailbox event toggles, bound to every elb_reg_bridge
module elb_mailbox_chk
  import elb_pkg::*;
(
    input logic              clk,
    input logic [       2:0] rst_n,
    input logic [EVENTS-1:0] conv_bridge_event,
    input logic              mailbox_load,
    input logic              mailbox_answer,
    input logic              mailbox_baseline,
    input logic [EVENTS-1:0] toggle_before,
    input logic [EVENTS-1:0] toggle_after
);

  logic              run;
  logic [EVENTS-1:0] owed_q;
  logic [EVENTS-1:0] carried_q;

  assign run = reset_vote(rst_n);

  // Events not yet carried by a copy, and the events of the copy on its way. A copy that the
  // system end answers as its baseline raised no alarm, so its events are owed again.
  always_ff @(posedge clk or negedge run) begin
    if (!run) begin
      owed_q    <= '0;
      carried_q <= '0;
    end else if (mailbox_load) begin
      owed_q    <= '0;
      carried_q <= owed_q | conv_bridge_event;
    end else if (mailbox_answer && mailbox_baseline) begin
      owed_q    <= owed_q | conv_bridge_event | carried_q;
      carried_q <= '0;
    end else if (mailbox_answer) begin
      owed_q    <= owed_q | conv_bridge_event;
      carried_q <= '0;
    end else begin
      owed_q <= owed_q | conv_bridge_event;
    end
  end

  // Every copy toggles exactly the events still owed, this cycle's included, so no event is
  // lost or made up, and one that went out in a baseline copy comes again in the next copy
  a_copy_toggles :
  assert property (@(posedge clk) disable iff (!run)
    mailbox_load |-> (toggle_after ^ toggle_before) == (owed_q | conv_bridge_event));

endmodule
