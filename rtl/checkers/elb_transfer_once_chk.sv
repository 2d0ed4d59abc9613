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
    input logic [2:0] adc_rst_n_sync,
    input logic [2:0] sys_rst_n_sync,
    input logic       apb_psel,
    input logic       apb_penable,
    input logic       regs_payload_load,
    input logic       regs_response_load,
    input logic       regs_ack_seen,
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
  logic      setup_phase;
  logic      perform;
  logic      answer_taken;
  // The numbers start from power-up and no reset clears them, so a performance is remembered
  // through resets of either end or both. The first transfer is number 1, so a performed
  // number of 0 stands for none yet.
  transfer_t transfer_q = '0;
  transfer_t sent_q = '0;
  transfer_t performed_q = '0;
  logic      answer_performed_q = 1'b0;
  logic      adc_reset_seen_q;

  assign adc_run = reset_vote(adc_rst_n_sync);
  assign sys_run = reset_vote(sys_rst_n_sync);

  assign setup_phase = apb_psel && !apb_penable;

  // Every converter-side effect of an access counts, not only the answer
  assign perform = bridge_respond || (bridge_store_valid && store_bridge_grant)
                || bridge_ingress_clear_valid || bridge_scrub_clear_corrections
                || bridge_scrub_clear_recoveries;

  // Answer taken with no acknowledge, as only a transfer held through a system reset is
  assign answer_taken = regs_response_load && !regs_ack_seen;

  // Transfer numbers
  always_ff @(posedge sys_clk) begin
    if (setup_phase) transfer_q <= transfer_q + TRANSFER_W'(1);
    if (regs_payload_load) sent_q <= transfer_q;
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

  // Last performance, and whether the answer was last loaded by one or by the link handshake
  // after a converter reset
  always_ff @(posedge adc_clk) begin
    if (perform) performed_q <= sent_q;
    if (bridge_answer_load) answer_performed_q <= perform;
  end

  // A transfer is performed at most once, whatever either end went through. One held through a
  // converter reset is answered with the error of the link handshake, not performed again.
  a_performed_once :
  assert property (@(posedge adc_clk) disable iff (!adc_run)
    perform |-> performed_q != sent_q);

  // An answer taken without sending the transfer again is that transfer's own: it was loaded
  // either by a performance within the transfer or, after a converter reset within the
  // transfer, by the link handshake with the error set. Its tag is checked with every other
  // answer's by a_answer_tag.
  a_answer_own_transfer :
  assert property (@(posedge sys_clk) disable iff (!sys_run)
    answer_taken |-> (answer_performed_q ? performed_q == transfer_q
                                         : conv_sys_error && adc_reset_seen_q));

endmodule
