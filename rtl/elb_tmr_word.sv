// Store word in three copies that hold their own value between writes
//
// Unlike elb_tmr_reg, a copy never reloads from the vote, so an upset stays in its copy until
// the scrubber rewrites the word. Each copy feeds its own output back as the held value.
module elb_tmr_word #(
    parameter int unsigned             WIDTH       = 1,
    parameter logic        [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic                        clk,
    input  logic [      2:0]            rst_n,
    input  logic                        enable,
    input  logic [WIDTH-1:0]            d,
    output logic [WIDTH-1:0]            q,
    output logic [      2:0][WIDTH-1:0] copies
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
      .voted (copy_a),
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
      .voted (copy_b),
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
      .voted (copy_c),
      .q     (copy_c)
  );

  assign q = (copy_a & copy_b) | (copy_a & copy_c) | (copy_b & copy_c);
  assign copies = {copy_c, copy_b, copy_a};

endmodule
