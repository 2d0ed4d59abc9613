// Single upsets in one copy of elb_tmr_reg and elb_tmr_word
//
// The copies start from any state in which at most one copy of each register differs from a
// reference register, which is the state just after an upset hit one copy. Because the
// reference then follows the same writes, the proof covers an upset at any time. The
// resets are held inactive, so the copies keep whatever they start with.
module elb_tmr_vote_fv #(
    parameter int unsigned WIDTH = 4
) (
    input logic             clk,
    input logic             enable,
    input logic [WIDTH-1:0] d
);

  localparam logic [2:0] RUN = 3'b111;

  logic             first_q = 1'b1;
  logic [WIDTH-1:0] reg_model_q;
  logic [WIDTH-1:0] word_model_q;
  logic [WIDTH-1:0] reg_q;
  logic [WIDTH-1:0] word_q;
  logic [2:0][WIDTH-1:0] word_copies;
  logic [2:0][WIDTH-1:0] reg_copies;
  logic                  word_written_q = 1'b0;

  elb_tmr_reg #(
      .WIDTH(WIDTH)
  ) u_reg (
      .clk   (clk),
      .rst_n (RUN),
      .enable(enable),
      .d     (d),
      .q     (reg_q)
  );

  elb_tmr_word #(
      .WIDTH(WIDTH)
  ) u_word (
      .clk   (clk),
      .rst_n (RUN),
      .enable(enable),
      .d     (d),
      .q     (word_q),
      .copies(word_copies)
  );

  assign reg_copies = {u_reg.copy_c, u_reg.copy_b, u_reg.copy_a};

  // Reference values, free at the start
  always_ff @(posedge clk) begin
    first_q <= 1'b0;
    if (enable) begin
      reg_model_q  <= d;
      word_model_q <= d;
      word_written_q <= 1'b1;
    end else begin
      reg_model_q <= reg_q;
    end
  end

  // One copy differs from the reference, the other two hold it
  function automatic logic one_upset(input logic [2:0][WIDTH-1:0] copies,
                                     input logic [WIDTH-1:0] model);
    int unsigned wrong;
    wrong = 0;
    for (int unsigned copy = 0; copy < 3; copy++) begin
      wrong += int'(copies[copy] != model);
    end
    return wrong <= 1;
  endfunction

  always_comb begin
    if (first_q) begin
      assume (one_upset(reg_copies, reg_model_q));
      assume (one_upset(word_copies, word_model_q));
    end
  end

  // Vote unchanged, register repaired on the next edge, word kept until written
  always_comb begin
    assert (reg_q == reg_model_q);
    assert (word_q == word_model_q);
    assert (one_upset(word_copies, word_model_q));
    if (!first_q) begin
      assert (reg_copies[0] == reg_model_q);
      assert (reg_copies[1] == reg_model_q);
      assert (reg_copies[2] == reg_model_q);
    end
    if (word_written_q) begin
      assert (word_copies[0] == word_model_q && word_copies[1] == word_model_q);
    end
  end

endmodule
