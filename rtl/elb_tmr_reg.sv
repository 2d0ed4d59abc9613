// Triplicated register with a bitwise majority voter
//
// Each copy has its own reset and reloads from the vote on every clock, so a single
// upset in one copy is outvoted at once and repaired on the next edge. The copies
// compute their own next value so that synthesis cannot merge them.
module elb_tmr_reg #(
    parameter int unsigned WIDTH = 1,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             clk,
    input  logic [      2:0] rst_n,
    input  logic             enable,
    input  logic [WIDTH-1:0] d,
    output logic [WIDTH-1:0] q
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

endmodule
