// System end of the bridge and mailbox, bound to every elb_apb_regs
module elb_bridge_answer_chk
  import elb_pkg::*;
(
    input logic              clk,
    input logic [       2:0] rst_n,
    input logic              response_load,
    input logic              payload_load,
    input logic              access_idle,
    input logic              conv_sys_ack_tag,
    input logic              sys_conv_tag,
    input logic              mailbox_capture,
    input logic              mailbox_primed,
    input logic              conv_sys_mailbox_fresh,
    input logic [EVENTS-1:0] conv_sys_mailbox_toggle,
    input logic [EVENTS-1:0] mailbox_toggle,
    input logic [EVENTS-1:0] mailbox_event
);

  logic run;

  assign run = reset_vote(rst_n);

  // An answer is taken only with the tag of the access that waits for it, and a new access
  // starts only when no other is outstanding
  a_answer_tag :
  assert property (@(posedge clk) disable iff (!run)
    response_load |-> conv_sys_ack_tag == sys_conv_tag);

  a_one_outstanding :
  assert property (@(posedge clk) disable iff (!run) payload_load |-> access_idle);

  // Every copy after the first raises the alarm of each event it toggles, and only those
  a_copy_raises :
  assert property (@(posedge clk) disable iff (!run)
    mailbox_capture && mailbox_primed && !conv_sys_mailbox_fresh
    |-> mailbox_event == (conv_sys_mailbox_toggle ^ mailbox_toggle));

  a_first_copy_quiet :
  assert property (@(posedge clk) disable iff (!run)
    !(mailbox_capture && mailbox_primed && !conv_sys_mailbox_fresh) |-> mailbox_event == '0);

endmodule
