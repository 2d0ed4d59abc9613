// AXI4-Stream rules and group framing of one channelizer output port
module elb_chan_axis_chk
  import elb_chan_pkg::*;
#(
    parameter int unsigned PORT = 0
) (
    input logic              clk,
    input logic              rst_n,
    input logic              tvalid,
    input logic              tready,
    input logic [BEAT_W-1:0] tdata,
    input logic [DEST_W-1:0] tdest,
    input logic              tuser,
    input logic              tlast
);

  logic              active;
  logic              clocked;
  logic              enabled;
  logic              transfer;
  logic              in_group_q;
  logic [DEST_W-1:0] last_dest_q;

  // A reset that is low from time 0 has no falling edge, so the reset checks start at the first
  // clock edge, where the flops take it
  initial clocked = 1'b0;
  always @(posedge clk) clocked <= 1'b1;

  // Checks start one cycle after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active <= 1'b0;
    end else begin
      active <= 1'b1;
    end
  end

  assign enabled  = rst_n && active;
  assign transfer = tvalid && tready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_group_q  <= 1'b0;
      last_dest_q <= '0;
    end else if (transfer) begin
      in_group_q  <= !tlast;
      last_dest_q <= tdest;
    end
  end

  // Reset
  a_no_valid_in_reset :
  assert property (@(posedge clk) clocked && !rst_n |-> !tvalid);

  // Handshake
  a_valid_held :
  assert property (@(posedge clk) disable iff (!enabled) tvalid && !tready |=> tvalid);

  a_payload_stable :
  assert property (@(posedge clk) disable iff (!enabled) tvalid && !tready |=> $stable(
      tdata
  ) && $stable(
      tdest
  ) && $stable(
      tuser
  ) && $stable(
      tlast
  ));

  a_data_known :
  assert property (@(posedge clk) disable iff (!enabled) tvalid |-> !$isunknown(
      {tdata, tdest, tuser, tlast}
  ));

  // Groups: tuser opens, tlast closes, channels of the port in increasing order
  a_dest_on_port :
  assert property (@(posedge clk) disable iff (!enabled) tvalid |-> tdest / PORT_CHANNELS == PORT);

  a_group_starts_with_user :
  assert property (@(posedge clk) disable iff (!enabled) transfer && !in_group_q |-> tuser);

  a_user_only_at_start :
  assert property (@(posedge clk) disable iff (!enabled) transfer && in_group_q |-> !tuser);

  a_channel_order :
  assert property (@(posedge clk) disable iff (!enabled)
      transfer && in_group_q |-> tdest > last_dest_q);

  // Coverage
  c_back_to_back_groups :
  cover property (@(posedge clk) disable iff (!enabled) transfer && tlast ##1 transfer && tuser);

  c_held_off :
  cover property (@(posedge clk) disable iff (!enabled) tvalid && !tready [* 8] ##1 transfer);

endmodule
