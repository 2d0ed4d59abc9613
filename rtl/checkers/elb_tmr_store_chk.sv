// Store write port, bound to every elb_tmr_store
module elb_tmr_store_chk
  import elb_pkg::*;
#(
    parameter variant_e    VARIANT    = VARIANT_GOS,
    parameter int unsigned REQUESTERS = 1
) (
    input logic                                      clk,
    input logic [             2:0]                   rst_n,
    input logic [  REQUESTERS-1:0]                   requester_store_valid,
    input logic [  REQUESTERS-1:0]                   store_requester_grant,
    input logic                                      write_valid,
    input logic [STORE_ADDR_W-1:0]                   write_index,
    input logic [STORE_DATA_W-1:0]                   write_data,
    input logic [ STORE_WORDS-1:0]                   word_write,
    input logic [ STORE_WORDS-1:0][STORE_DATA_W-1:0] store_word
);

  logic run;
  logic [STORE_DATA_W-1:0] expected;

  assign run = reset_vote(rst_n);


  // Read-back form of a legal value: FRAME_CFG drops bits 15:6, GO has no skew words
  always_comb begin
    expected = write_data;
    if (write_index == STORE_ADDR_W'(WORD_FRAME_CFG)) expected[15:6] = '0;
    if (VARIANT == VARIANT_GO && (write_index / SUBADCS) % 3 == 2
        && write_index < STORE_ADDR_W'(WORD_FRAME_CFG)) begin
      expected = '0;
    end
  end

  a_one_write :
  assert property (@(posedge clk) disable iff (!run) (word_write & (word_write - 1'b1)) == '0);

  a_grant_one :
  assert property (@(posedge clk) disable iff (!run)
    (store_requester_grant & (store_requester_grant - 1'b1)) == '0
    && (store_requester_grant & ~requester_store_valid) == '0
    && ((requester_store_valid != '0) == (store_requester_grant != '0)));

  a_index_mapped :
  assert property (@(posedge clk) disable iff (!run)
    write_valid |-> write_index < STORE_ADDR_W'(STORE_WORDS));

  a_write_legal :
  assert property (@(posedge clk) disable iff (!run) write_valid |-> elb_chk_pkg::legal_store_value(
      write_index, write_data
  ));

  a_write_lands :
  assert property (@(posedge clk) disable iff (!run) write_valid |=> store_word[$past(
      write_index
  )] == $past(
      expected
  ));

endmodule
