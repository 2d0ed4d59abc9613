// Reset behaviour of the channelizer's input and APB ports, and the APB4 slave rules
module elb_chan_top_chk
  import elb_chan_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic                        run,
    input logic                        s_axis_tready,
    input logic                        apb_psel,
    input logic                        apb_penable,
    input logic                        apb_pwrite,
    input logic       [APB_ADDR_W-1:0] apb_paddr,
    input logic                        apb_pready,
    input logic                        apb_pslverr,
    input logic                        compute_valid,
    input frame_tag_t                  compute_tag,
    input logic                        post_valid,
    input set_tag_t                    post_tag
);

  logic clocked;

  // A reset that is low from time 0 has no falling edge, so the reset checks start at the first
  // clock edge, where the flops take it
  initial clocked = 1'b0;
  always @(posedge clk) clocked <= 1'b1;

  // Reset: no port takes a transfer
  a_no_input_ready_in_reset :
  assert property (@(posedge clk) clocked && !rst_n |-> !s_axis_tready);

  a_no_apb_ready_in_reset :
  assert property (@(posedge clk) clocked && !rst_n |-> !apb_pready);

  // Out of reset the input is never held off and APB has no wait states
  a_input_ready :
  assert property (@(posedge clk) run |-> s_axis_tready);

  a_apb_ready :
  assert property (@(posedge clk) run |-> apb_pready);

  a_error_only_in_access :
  assert property (@(posedge clk) disable iff (!run) apb_pslverr |-> apb_psel && apb_penable);

  // Read-only registers refuse writes
  a_read_only_refused :
  assert property (@(posedge clk) disable iff (!run)
      apb_psel && apb_penable && apb_pwrite
      && apb_paddr[APB_ADDR_W-1:2] inside {REG_ID[APB_ADDR_W-1:2], REG_VERSION[APB_ADDR_W-1:2],
                                            REG_STATUS[APB_ADDR_W-1:2]}
      |-> apb_pslverr);

  a_response_known :
  assert property (@(posedge clk) disable iff (!run) apb_psel && apb_penable |-> !$isunknown(
      {apb_pready, apb_pslverr}
  ));

  // The package's fixed cycle counts: the filter's request for a frame's second half comes one
  // cycle after the frame's second beat, and set 0 of that frame reaches the corner turns
  // ADMIT_CYCLES after the beat, set 1 one cycle later
  property p_admit_cycles;
    logic [FRAME_W-1:0] frame;
    @(posedge clk) disable iff (!run) (compute_valid && compute_tag.half,
    frame = compute_tag.frame
    ) |-> ##(ADMIT_CYCLES-1) post_valid && !post_tag.set &&
        post_tag.frame == frame ##1 post_valid && post_tag.set && post_tag.frame == frame;
  endproperty

  a_admit_cycles :
  assert property (p_admit_cycles);

endmodule
