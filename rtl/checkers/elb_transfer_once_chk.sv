// APB transfers and their performance at the converter end of the bridge, bound to elb_tiadc
//
// We number the APB transfers on sys_clk and give every request the number of the transfer it
// was sent in. The converter end keeps the number of its last performance, so a second one for
// the same transfer is seen even when the system end was reset in between and sent the transfer
// again. The numbers are read across directly. A request's number is set on the edge that raises
// the request, which the converter end sees only through its synchronizer, and it holds until the
// converter end has answered and seen the request drop.
module elb_transfer_once_chk
  import elb_pkg::*;
(
    input logic       adc_clk,
    input logic       sys_clk,
    input logic       adc_rst_n,
    input logic       sys_rst_n,
    input logic [2:0] adc_rst_n_sync,
    input logic [2:0] sys_rst_n_sync,
    input logic       apb_psel,
    input logic       apb_penable,
    input logic       regs_payload_load,
    input logic       regs_response_load,
    input logic       regs_access_idle,
    input logic       sys_conv_tag,
    input logic       conv_sys_ack_tag,
    input logic       conv_sys_error,
    input logic       bridge_respond,
    input logic       bridge_answer_load,
    input logic       bridge_store_valid,
    input logic       store_bridge_grant,
    input logic       bridge_ingress_clear_valid,
    input logic       bridge_scrub_clear_corrections,
    input logic       bridge_scrub_clear_recoveries
);

  localparam int unsigned TRANSFER_W = 32;

  typedef logic [TRANSFER_W-1:0] transfer_t;

  logic      adc_run;
  logic      sys_run;
  logic      power_run;
  logic      setup_phase;
  logic      perform;
  logic      answer_taken;
  transfer_t transfer_q;
  transfer_t sent_q;
  transfer_t performed_q;
  logic      performed_valid_q;
  logic      answer_performed_q;
  logic      adc_reset_seen_q;

  assign adc_run = reset_vote(adc_rst_n_sync);
  assign sys_run = reset_vote(sys_rst_n_sync);
  assign power_run = adc_rst_n || sys_rst_n;

  assign setup_phase = apb_psel && !apb_penable;

  // Every converter-side effect of an access counts, not only the answer
  assign perform = bridge_respond || (bridge_store_valid && store_bridge_grant)
                || bridge_ingress_clear_valid || bridge_scrub_clear_corrections
                || bridge_scrub_clear_recoveries;

  // Answer taken after the relink without sending the transfer again
  assign answer_taken = regs_response_load && regs_access_idle;

  // The numbers keep through a system reset alone, like the APB transfer they count. They clear
  // only while both reset pins are low, which forgets every performance as well.
  always_ff @(posedge sys_clk or negedge power_run) begin
    if (!power_run) begin
      transfer_q <= '0;
    end else if (setup_phase) begin
      transfer_q <= transfer_q + TRANSFER_W'(1);
    end
  end

  always_ff @(posedge sys_clk or negedge power_run) begin
    if (!power_run) begin
      sent_q <= '0;
    end else if (regs_payload_load) begin
      sent_q <= transfer_q;
    end
  end

  // Converter reset since the setup phase of the transfer on the bus. It is set asynchronously,
  // so that a pulse shorter than a system clock cycle still counts.
  always_ff @(posedge sys_clk or negedge adc_rst_n) begin
    if (!adc_rst_n) begin
      adc_reset_seen_q <= 1'b1;
    end else if (setup_phase) begin
      adc_reset_seen_q <= 1'b0;
    end
  end

  // Last performance, and whether the converter end was reset since
  always_ff @(posedge adc_clk or negedge power_run) begin
    if (!power_run) begin
      performed_q <= '0;
    end else if (perform) begin
      performed_q <= sent_q;
    end
  end

  always_ff @(posedge adc_clk or negedge adc_run) begin
    if (!adc_run) begin
      performed_valid_q <= 1'b0;
    end else if (perform) begin
      performed_valid_q <= 1'b1;
    end
  end

  // Answer last loaded by a performance, or by the link handshake after a converter reset. The
  // answer itself keeps no reset, so the flag clears only with the numbers.
  always_ff @(posedge adc_clk or negedge power_run) begin
    if (!power_run) begin
      answer_performed_q <= 1'b0;
    end else if (bridge_answer_load) begin
      answer_performed_q <= perform;
    end
  end

  // A transfer is performed at most once between converter resets, whatever the system end
  // went through
  a_performed_once :
  assert property (@(posedge adc_clk) disable iff (!adc_run)
    perform |-> !performed_valid_q || performed_q != sent_q);

  // An answer taken without sending the transfer again is that transfer's own: it carries the
  // transfer's tag, and it was loaded either by a performance within the transfer or, after a
  // converter reset within the transfer, by the link handshake with the error set
  a_answer_own_transfer :
  assert property (@(posedge sys_clk) disable iff (!sys_run)
    answer_taken |-> conv_sys_ack_tag == sys_conv_tag
    && (answer_performed_q ? performed_q == transfer_q : conv_sys_error && adc_reset_seen_q));

endmodule
