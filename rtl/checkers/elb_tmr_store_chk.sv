// Store write port and voters, bound to every elb_tmr_store
module elb_tmr_store_chk
  import elb_pkg::*;
#(
    parameter variant_e VARIANT = VARIANT_GOS
) (
    input logic                                                            clk,
    input logic [                 2:0]                                     rst_n,
    input logic [STORE_REQUESTERS-1:0]                                     requester_store_valid,
    input logic [STORE_REQUESTERS-1:0][STORE_ADDR_W-1:0]                   requester_store_index,
    input logic [STORE_REQUESTERS-1:0][STORE_DATA_W-1:0]                   requester_store_data,
    input logic [STORE_REQUESTERS-1:0]                                     store_requester_grant,
    input logic                                                            write_valid,
    input logic [    STORE_ADDR_W-1:0]                                     write_index,
    input logic [    STORE_DATA_W-1:0]                                     write_data,
    input logic [                 1:0]                                     write_source,
    input logic [     STORE_WORDS-1:0]                                     word_write,
    input logic [     STORE_WORDS-1:0][STORE_DATA_W-1:0]                   store_word,
    input logic [     STORE_WORDS-1:0][             2:0][STORE_DATA_W-1:0] store_copies,
    input logic                                                            store_frame_cfg_written
);

  logic                    run;
  logic [STORE_DATA_W-1:0] winner_data;
  logic [STORE_DATA_W-1:0] expected;
  logic                    winner_notifies;

  assign run = reset_vote(rst_n);

  // Read-back form of a written value, with the fields of the register tables
  function automatic logic [STORE_DATA_W-1:0] read_back(input logic [STORE_ADDR_W-1:0] index,
                                                        input logic [STORE_DATA_W-1:0] data);
    int unsigned group;
    group = index / SUBADCS;
    case (index)
      24: return data & 32'hFFFF_003F;
      25: return data & ((VARIANT == VARIANT_GOS) ? 32'h0000_0707 : 32'h0000_0303);
      26, 27: return data & 32'h001F_1F1F;
      28: return data & 32'hFF00_FFFF;
      29: return data & 32'h0000_00FF;
      30: return data & 32'h00FF_0F0F;
      31: return data & 32'h00FF_07FF;
      32: return data & 32'hFFFF_00FF;
      33: return data & 32'h3FFF_FFFF;
      34: return data & 32'h0FFF_0FFF;
      35: return data;
      36: return data & 32'h00CF_CFCF;
      default: begin
        if (group % 3 == 0) return {11'd0, data[20:0]};
        else if (group % 3 == 1) return {{15{data[16]}}, data[16:0]};
        else if (VARIANT == VARIANT_GOS) return {{16{data[15]}}, data[15:0]};
        else return '0;
      end
    endcase
  endfunction

  function automatic logic [STORE_DATA_W-1:0] majority(input logic [2:0][STORE_DATA_W-1:0] copies);
    return (copies[0] & copies[1]) | (copies[0] & copies[2]) | (copies[1] & copies[2]);
  endfunction

  assign winner_data = requester_store_data[write_source];
  assign expected = read_back(write_index, winner_data);
  assign winner_notifies = write_source == 2'd0 || write_source == 2'd1;

  // Arbiter
  a_grant_lowest :
  assert property (@(posedge clk) disable iff (!run)
    store_requester_grant == (requester_store_valid & (~requester_store_valid + 1'b1)));

  a_write_valid :
  assert property (@(posedge clk) disable iff (!run) write_valid == (requester_store_valid != '0));

  a_write_winner :
  assert property (@(posedge clk) disable iff (!run)
    write_valid |-> store_requester_grant[write_source]
    && write_index == requester_store_index[write_source] && write_data == expected);

  a_one_write :
  assert property (@(posedge clk) disable iff (!run)
    (word_write & (word_write - 1'b1)) == '0
    && (word_write != '0) == (write_valid && write_index < STORE_ADDR_W'(STORE_WORDS)));

  a_index_mapped :
  assert property (@(posedge clk) disable iff (!run)
    write_valid |-> write_index < STORE_ADDR_W'(STORE_WORDS));

  // The checker package knows the clamps of the coefficients and FRAME_CFG only. A scrub
  // rewrite writes back the vote that is already seen, so it is left out.
  a_write_legal :
  assert property (@(posedge clk) disable iff (!run)
    write_valid && write_source != 2'd3 && write_index <= STORE_ADDR_W'(WORD_FRAME_CFG)
    |-> elb_chk_pkg::legal_store_value(
      write_index, write_data
  ));

  // The vote shows the write on the next edge; a copy may be upset on that edge
  a_write_lands :
  assert property (@(posedge clk) disable iff (!run) write_valid |=> store_word[$past(
      write_index
  )] == $past(
      expected
  ));

  a_frame_cfg_notify :
  assert property (@(posedge clk) disable iff (!run)
    store_frame_cfg_written
    == (write_valid && write_index == STORE_ADDR_W'(WORD_FRAME_CFG) && winner_notifies));

  // Voters and absent words
  for (genvar word = 0; word < STORE_WORDS; word++) begin : gen_word
    a_vote :
    assert property (@(posedge clk) disable iff (!run) store_word[word] == majority(
        store_copies[word]
    ));

    if (VARIANT == VARIANT_GO && (word / SUBADCS) % 3 == 2 && word < WORD_FRAME_CFG) begin : gen_absent
      a_absent_zero :
      assert property (@(posedge clk) disable iff (!run)
        store_word[word] == '0 && store_copies[word] == '0);
    end
  end

endmodule
