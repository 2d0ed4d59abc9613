// Reset handshake between the two sides of the output FIFO
//
// A side in reset raises its request and holds its pointers at zero. The other side clears
// its own pointers when it sees the request and answers with an acknowledge. The request
// drops only once the acknowledge has been seen after reset, and the link is up only when
// both flags in both directions read low again, so the pointers restart together even
// after a reset pulse shorter than a synchronizer delay.
module elb_fifo_link (
    input  logic       clk,
    input  logic [2:0] rst_n,
    input  logic       peer_reset_req,
    input  logic       peer_reset_ack,
    output logic       reset_req,
    output logic       reset_ack,
    output logic       link_up
);

  typedef struct packed {
    logic req;
    logic ack;
  } link_flags_t;

  link_flags_t peer_seen;
  logic        req_q;
  logic        ack_q;

  // Peer flags, one synchronizer per reset copy
  elb_ptr_sync #(
      .WIDTH($bits(link_flags_t))
  ) u_peer_sync (
      .clk     (clk),
      .rst_n   (rst_n),
      .async_in({peer_reset_req, peer_reset_ack}),
      .sync_out(peer_seen)
  );

  // Own request, set by reset
  elb_tmr_reg #(
      .WIDTH      (1),
      .RESET_VALUE(1'b1)
  ) u_req (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(1'b1),
      .d     (req_q && !peer_seen.ack),
      .q     (req_q)
  );

  // Acknowledge of the peer request
  elb_tmr_reg #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_ack (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(1'b1),
      .d     (peer_seen.req),
      .q     (ack_q)
  );

  assign reset_req = req_q;
  assign reset_ack = ack_q;
  assign link_up   = !req_q && !ack_q && !peer_seen.req && !peer_seen.ack;

endmodule
