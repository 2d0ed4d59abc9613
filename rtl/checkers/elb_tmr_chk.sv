// Vote of a triplicated register or store word against a copy of its own, bound to every
// elb_tmr_reg and elb_tmr_word
module elb_tmr_chk #(
    parameter int unsigned             WIDTH       = 1,
    parameter logic        [WIDTH-1:0] RESET_VALUE = '0
) (
    input logic                       clk,
    input logic [      2:0]           rst_n,
    input logic                       enable,
    input logic [WIDTH-1:0]           d,
    input logic [WIDTH-1:0]           q,
    input logic [      2:0][WIDTH-1:0] copies
);

  logic             run;
  logic [WIDTH-1:0] model_q;
  logic             one_off;

  assign run = elb_pkg::reset_vote(rst_n);

  // At most one copy away from the model: a single upset
  always_comb begin
    int unsigned off;
    off = 0;
    for (int unsigned copy = 0; copy < 3; copy++) begin
      off += int'(copies[copy] !== model_q);
    end
    one_off = off <= 1;
  end

  // The model takes every write. Where a test hits two or more copies of a word on purpose,
  // it follows the vote from then on.
  always_ff @(posedge clk or negedge run) begin
    if (!run) begin
      model_q <= RESET_VALUE;
    end else if (enable) begin
      model_q <= d;
    end else if (!one_off) begin
      model_q <= q;
    end
  end

  a_vote_kept :
  assert property (@(posedge clk) disable iff (!run) one_off |-> q === model_q);

endmodule
