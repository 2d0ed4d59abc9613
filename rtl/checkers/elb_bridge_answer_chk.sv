// System end of the bridge and mailbox, bound to every elb_apb_regs
module elb_bridge_answer_chk
  import elb_pkg::*;
(
    input logic                          clk,
    input logic         [           2:0] rst_n,
    input logic                          response_load,
    input logic                          payload_load,
    input logic                          access_idle,
    input logic         [           2:0] ack_held,
    input logic                          conv_sys_ack_tag,
    input logic                          conv_sys_error,
    input logic         [APB_DATA_W-1:0] conv_sys_rdata,
    input logic                          sys_conv_tag,
    input logic         [           2:0] mailbox_request_held,
    input logic                          mailbox_capture,
    input logic                          mailbox_primed,
    input logic                          mailbox_ack,
    input logic                          mailbox_baseline,
    input conv_status_t                  conv_sys_mailbox_status,
    input logic                          conv_sys_mailbox_fresh,
    input logic         [    EVENTS-1:0] conv_sys_mailbox_toggle,
    input logic         [    EVENTS-1:0] mailbox_toggle,
    input logic         [    EVENTS-1:0] mailbox_event
);

  logic run;
  logic ack_visible;
  logic mailbox_request_visible;
  logic mailbox_compare;

  assign run = reset_vote(rst_n);

  // A flag is still visible while a majority of its synchronizer copies hold it in either
  // stage. A single copy is left out, because an upset there never reaches the vote.
  assign ack_visible = reset_vote(ack_held);
  assign mailbox_request_visible = reset_vote(mailbox_request_held);
  assign mailbox_compare = mailbox_primed && !conv_sys_mailbox_fresh;

  // An answer is taken only with the tag of the access that waits for it, and a new access
  // starts only when no other is outstanding
  a_answer_tag :
  assert property (@(posedge clk) disable iff (!run)
    response_load |-> conv_sys_ack_tag == sys_conv_tag);

  a_one_outstanding :
  assert property (@(posedge clk) disable iff (!run) payload_load |-> access_idle);

  // Words read directly under a handshake hold still from the edge before our synchronizer
  // first holds its flag until the edge after it last does, through a converter reset included
  a_answer_still :
  assert property (@(posedge clk) disable iff (!run) ack_visible |-> $stable(
      {conv_sys_ack_tag, conv_sys_error, conv_sys_rdata}
  ) ##1 $stable(
      {conv_sys_ack_tag, conv_sys_error, conv_sys_rdata}
  ));

  a_copy_still :
  assert property (@(posedge clk) disable iff (!run) mailbox_request_visible |-> $stable(
      {conv_sys_mailbox_status, conv_sys_mailbox_toggle, conv_sys_mailbox_fresh}
  ) ##1 $stable(
      {conv_sys_mailbox_status, conv_sys_mailbox_toggle, conv_sys_mailbox_fresh}
  ));

  // A copy after the baseline raises the alarm of each event it toggles, and only those
  a_copy_raises :
  assert property (@(posedge clk) disable iff (!run)
    mailbox_capture && mailbox_compare |-> mailbox_event == (conv_sys_mailbox_toggle ^ mailbox_toggle));

  a_first_copy_quiet :
  assert property (@(posedge clk) disable iff (!run)
    !(mailbox_capture && mailbox_compare) |-> mailbox_event == '0);

  // A copy taken as the baseline is answered as such, so that its events come again
  a_answer_kind :
  assert property (@(posedge clk) disable iff (!run) mailbox_capture |=> mailbox_ack == $past(
      mailbox_compare
  ) && mailbox_baseline == !$past(
      mailbox_compare
  ));

  a_answer_one_hot :
  assert property (@(posedge clk) disable iff (!run) !(mailbox_ack && mailbox_baseline));

endmodule
