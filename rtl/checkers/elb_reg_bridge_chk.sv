// Converter end of the bridge and mailbox, bound to every elb_reg_bridge
module elb_reg_bridge_chk
  import elb_pkg::*;
#(
    parameter int unsigned PAYLOAD_W = 1 + (APB_ADDR_W - 2) + APB_DATA_W + APB_DATA_W / 8
) (
    input logic                            clk,
    input logic         [             2:0] rst_n,
    input logic                            request_seen,
    input logic                            link_up,
    input logic                            sys_conv_tag,
    input logic                            sys_conv_write,
    input logic         [  APB_ADDR_W-1:2] sys_conv_addr,
    input logic         [  APB_DATA_W-1:0] sys_conv_wdata,
    input logic         [APB_DATA_W/8-1:0] sys_conv_strobe,
    input logic         [   PAYLOAD_W-1:0] payload_seen,
    input logic                            conv_sys_ack,
    input logic                            conv_sys_ack_tag,
    input logic                            conv_sys_mailbox_request,
    input conv_status_t                    conv_sys_mailbox_status,
    input logic         [      EVENTS-1:0] conv_sys_mailbox_toggle,
    input logic                            conv_sys_mailbox_fresh,
    input logic                            mailbox_ack_seen,
    input logic                            bridge_store_valid,
    input logic         [STORE_ADDR_W-1:0] bridge_store_index,
    input logic         [STORE_DATA_W-1:0] bridge_store_data,
    input logic                            bridge_ingress_clear_valid
);

  logic run;

  assign run = reset_vote(rst_n);


  // Acknowledge held until the request drops, and raised only for a seen request
  a_ack_held :
  assert property (@(posedge clk) disable iff (!run) conv_sys_ack && request_seen |=> conv_sys_ack);

  a_ack_for_request :
  assert property (@(posedge clk) disable iff (!run) !conv_sys_ack ##1 conv_sys_ack |-> $past(
      request_seen && link_up
  ));

  a_ack_echoes_tag :
  assert property (@(posedge clk) disable iff (!run)
    !conv_sys_ack ##1 conv_sys_ack |-> conv_sys_ack_tag == $past(
      sys_conv_tag
  ));

  // Request payload stable while the request is seen. The tag is left out: the system end
  // clears it when its transfer ends, while the dropped request may still be seen here.
  a_payload_stable :
  assert property (@(posedge clk) disable iff (!run) request_seen ##1 request_seen |-> $stable(
      {sys_conv_write, sys_conv_addr, sys_conv_wdata, sys_conv_strobe}
  ));

  // The payload register has caught up by the time the request is seen
  a_payload_register :
  assert property (@(posedge clk) disable iff (!run) request_seen |-> payload_seen == {
      sys_conv_write, sys_conv_addr, sys_conv_wdata, sys_conv_strobe
  });

  // Side effects only while performing a seen request
  a_write_in_access :
  assert property (@(posedge clk) disable iff (!run)
    bridge_store_valid || bridge_ingress_clear_valid
    |-> request_seen && link_up && !conv_sys_ack && sys_conv_write);

  a_write_legal :
  assert property (@(posedge clk) disable iff (!run) bridge_store_valid |-> elb_chk_pkg::legal_store_value(
      bridge_store_index, bridge_store_data
  ));

  // Mailbox: request held until acknowledged, copy stable while requested
  a_mailbox_request_held :
  assert property (@(posedge clk) disable iff (!run)
    conv_sys_mailbox_request && !mailbox_ack_seen |=> conv_sys_mailbox_request);

  a_mailbox_copy_stable :
  assert property (@(posedge clk) disable iff (!run)
    conv_sys_mailbox_request ##1 conv_sys_mailbox_request
    |-> $stable(
      {conv_sys_mailbox_status, conv_sys_mailbox_toggle, conv_sys_mailbox_fresh}
  ));

  a_mailbox_request_from_idle :
  assert property (@(posedge clk) disable iff (!run)
    !conv_sys_mailbox_request ##1 conv_sys_mailbox_request |-> $past(
      !mailbox_ack_seen
  ));

endmodule
