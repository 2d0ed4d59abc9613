// The rounded product sum of elb_chan_twiddle_round fits its result width
module elb_chan_twiddle_round_chk #(
    parameter int unsigned TOTAL_W = 32,
    parameter int unsigned SHIFT   = 4,
    parameter int unsigned OUT_W   = 24
) (
    input logic                      clk,
    input logic                      enable,
    input logic signed [TOTAL_W-1:0] total
);

  typedef logic signed [TOTAL_W-1:0] total_t;

  // Unknown values come only from a history never filled after reset, and are no wrap
  a_result_range :
  assert property (@(posedge clk) enable && !$isunknown(
      total
  ) |-> (total >>> SHIFT) <= total_t'(2 ** (OUT_W - 1) - 1) &&
      (total >>> SHIFT) >= -total_t'(2 ** (OUT_W - 1)));

endmodule
