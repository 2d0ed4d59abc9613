// Triplicated register with a bitwise majority voter and a disagreement flag
//
// The same register as elb_tmr_reg, with one more output that is high while any
// copy differs from the vote. The channelizer counts those cycles for radiation
// telemetry.
module elb_tmr_reg_mon #(
    parameter int unsigned WIDTH = 1,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             clk,
    input  logic [      2:0] rst_n,
    input  logic             enable,
    input  logic [WIDTH-1:0] d,
    output logic [WIDTH-1:0] q,
    output logic             disagree
);

  logic [WIDTH-1:0] copy_a;
  logic [WIDTH-1:0] copy_b;
  logic [WIDTH-1:0] copy_c;

  elb_tmr_flop #(
      .WIDTH      (WIDTH),
      .RESET_VALUE(RESET_VALUE)
  ) u_copy_a (
      .clk   (clk),
      .rst_n (rst_n[0]),
      .enable(enable),
      .d     (d),
      .voted (q),
      .q     (copy_a)
  );

  elb_tmr_flop #(
      .WIDTH      (WIDTH),
      .RESET_VALUE(RESET_VALUE)
  ) u_copy_b (
      .clk   (clk),
      .rst_n (rst_n[1]),
      .enable(enable),
      .d     (d),
      .voted (q),
      .q     (copy_b)
  );

  elb_tmr_flop #(
      .WIDTH      (WIDTH),
      .RESET_VALUE(RESET_VALUE)
  ) u_copy_c (
      .clk   (clk),
      .rst_n (rst_n[2]),
      .enable(enable),
      .d     (d),
      .voted (q),
      .q     (copy_c)
  );

  assign q = (copy_a & copy_b) | (copy_a & copy_c) | (copy_b & copy_c);
  assign disagree = (copy_a != copy_b) || (copy_a != copy_c);

endmodule
