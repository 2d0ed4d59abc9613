// APB4 slave and system end of the bridge and mailbox, bound to every elb_apb_regs
module elb_control_chk
  import elb_pkg::*;
(
    input logic                    clk,
    input logic [             2:0] rst_n,
    input logic                    apb_psel,
    input logic                    apb_penable,
    input logic [  APB_DATA_W-1:0] apb_prdata,
    input logic                    apb_pready,
    input logic                    apb_pslverr,
    input logic                    sys_conv_request,
    input logic                    sys_conv_tag,
    input logic                    sys_conv_write,
    input logic [  APB_ADDR_W-1:2] sys_conv_addr,
    input logic [  APB_DATA_W-1:0] sys_conv_wdata,
    input logic [APB_DATA_W/8-1:0] sys_conv_strobe,
    input logic                    conv_ack_seen,
    input logic                    conv_down_seen,
    input logic                    conv_sys_ack_tag,
    input logic                    sys_conv_mailbox_ack,
    input logic                    conv_mailbox_request_seen,
    input logic [      ALARMS-1:0] alarm_set,
    input logic [      ALARMS-1:0] alarm_q,
    input logic [      ALARMS-1:0] mask_q,
    input logic                    alarm_irq
);

  logic run;

  assign run = reset_vote(rst_n);

  // APB4 slave
  a_ready_in_access :
  assert property (@(posedge clk) apb_pready |-> apb_psel && apb_penable && run);

  a_error_with_ready :
  assert property (@(posedge clk) disable iff (!run) apb_pslverr |-> apb_pready);

  a_response_known :
  assert property (@(posedge clk) disable iff (!run) apb_pready |-> !$isunknown(
      apb_prdata
  ) && !$isunknown(
      apb_pslverr
  ));

  // Bridge request held until a matching acknowledge or the loss of the converter side
  a_request_held :
  assert property (@(posedge clk) disable iff (!run)
    sys_conv_request && !(conv_ack_seen && conv_sys_ack_tag == sys_conv_tag) && !conv_down_seen
    |=> sys_conv_request);

  a_request_dropped_on_match :
  assert property (@(posedge clk) disable iff (!run)
    sys_conv_request ##1 !sys_conv_request
    |-> $past(
      conv_ack_seen && conv_sys_ack_tag == sys_conv_tag
  ) || $past(
      conv_down_seen
  ));

  a_payload_stable :
  assert property (@(posedge clk) disable iff (!run)
    sys_conv_request ##1 sys_conv_request
    |-> $stable(
      {sys_conv_tag, sys_conv_write, sys_conv_addr, sys_conv_wdata, sys_conv_strobe}
  ));

  // A request starts from an idle acknowledge with a tag that the converter end's answer does
  // not hold, so it is always performed
  a_request_new_tag :
  assert property (@(posedge clk) disable iff (!run)
    !sys_conv_request ##1 sys_conv_request
    |-> $past(
      !conv_ack_seen
  ) && sys_conv_tag != conv_sys_ack_tag);

  // Mailbox acknowledge held until the request drops
  a_mailbox_ack_held :
  assert property (@(posedge clk) disable iff (!run)
    sys_conv_mailbox_ack && conv_mailbox_request_seen |=> sys_conv_mailbox_ack);

  // Sticky alarms: a set always lands, and the interrupt follows the masked alarms
  a_alarm_set_lands :
  assert property (@(posedge clk) disable iff (!run) alarm_set != '0 |=> (alarm_q & $past(
      alarm_set
  )) == $past(
      alarm_set
  ));

  a_irq_follows :
  assert property (@(posedge clk) disable iff (!run) run |=> alarm_irq == $past(
      (alarm_q & mask_q) != '0
  ));

endmodule
