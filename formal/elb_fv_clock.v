// Clock of one domain in a two-clock proof: it toggles on the steps that tick
module elb_fv_clock (
    input  wire tick,
    output reg  clk
);

  initial clk = 1'b0;

  always @($global_clock) begin
    if (tick) clk <= !clk;
  end

endmodule
