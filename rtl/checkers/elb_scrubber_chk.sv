// Scrubber visits, requests, counters and repair time, bound to every elb_scrubber
module elb_scrubber_chk
  import elb_pkg::*;
#(
    parameter variant_e VARIANT = VARIANT_GOS
) (
    input logic clk,
    input logic [2:0] rst_n,
    input logic [STORE_ADDR_W-1:0] address,
    input logic [STORE_WORDS-1:0][2:0][STORE_DATA_W-1:0] store_copies,
    input logic [STORE_WORDS-1:0][STORE_DATA_W-1:0] store_word,
    input logic store_write_valid,
    input logic [STORE_ADDR_W-1:0] store_write_index,
    input logic recovery_store_valid,
    input logic [STORE_ADDR_W-1:0] recovery_store_index,
    input logic [STORE_DATA_W-1:0] recovery_store_data,
    input logic store_recovery_grant,
    input logic scrub_store_valid,
    input logic [STORE_ADDR_W-1:0] scrub_store_index,
    input logic [STORE_DATA_W-1:0] scrub_store_data,
    input logic store_scrub_grant,
    input logic bridge_scrub_clear_corrections,
    input logic bridge_scrub_clear_recoveries,
    input logic [15:0] scrub_corrections,
    input logic [15:0] scrub_recoveries,
    input logic scrub_tmr_event
);

  // Every word is scrubbed within this many cycles
  localparam int unsigned SCRUB_BOUND = 256;
  localparam logic [STORE_ADDR_W-1:0] ADDRESS_LAST = STORE_ADDR_W'(STORE_WORDS - 1);

  logic                                                        run;
  logic                                                        all_reset_copies_up;
  logic [ STORE_WORDS-1:0]                                     agree;
  logic [ STORE_WORDS-1:0][             2:0][STORE_DATA_W-1:0] copies_q;
  logic [STORE_ADDR_W-1:0]                                     visited_q;
  logic                                                        written_q;
  logic [             2:0][STORE_DATA_W-1:0]                   visited_copies;
  logic                                                        visited_three_way;
  logic                                                        visited_two_to_one;
  logic [STORE_DATA_W-1:0]                                     expected_recovery;
  logic [            15:0]                                     corrections_next;
  logic [            15:0]                                     recoveries_next;

  assign run = reset_vote(rst_n);
  assign all_reset_copies_up = rst_n == 3'b111;

  function automatic logic [STORE_DATA_W-1:0] majority(input logic [2:0][STORE_DATA_W-1:0] copies);
    return (copies[0] & copies[1]) | (copies[0] & copies[2]) | (copies[1] & copies[2]);
  endfunction

  // Reset values of the register tables
  function automatic logic [STORE_DATA_W-1:0] table_reset(input logic [STORE_ADDR_W-1:0] index);
    case (index)
      24: return 32'h0001_0010;
      25: return 32'h0000_0000;
      26: return 32'h000D_0C0C;
      27: return 32'h0014_1414;
      28: return 32'h1000_0410;
      29: return 32'h0000_0008;
      30: return 32'h0008_0C06;
      31: return 32'h0080_0010;
      32: return 32'hFFFF_0003;
      33: return 32'h2004_0010;
      34: return 32'h00B0_0400;
      35: return 32'h0800_0800;
      36: return 32'h00C4_8281;
      default: return ((index / SUBADCS) % 3 == 0) ? 32'd1048576 : 32'd0;
    endcase
  endfunction

  // Snapshot limited to its coefficient's clamp
  function automatic logic [STORE_DATA_W-1:0] limited(input logic [STORE_ADDR_W-1:0] index,
                                                      input logic [STORE_DATA_W-1:0] value);
    int signed low;
    int signed high;
    case ((index / SUBADCS) % 3)
      0: begin
        if (value > 32'd1111490) return 32'd1111490;
        else if (value < 32'd985662) return 32'd985662;
        else return value;
      end
      1: begin
        low  = -32768;
        high = 32768;
      end
      default: begin
        low  = -20971;
        high = 20971;
      end
    endcase
    if ($signed(value) > high) return high;
    else if ($signed(value) < low) return low;
    else return value;
  endfunction

  // Own view of each visit
  always_ff @(posedge clk) begin
    copies_q  <= store_copies;
    visited_q <= address;
    written_q <= store_write_valid && store_write_index == address;
  end

  always_comb begin
    visited_copies = copies_q[visited_q];
    visited_three_way = visited_copies[0] != visited_copies[1]
        && visited_copies[0] != visited_copies[2] && visited_copies[1] != visited_copies[2];
    visited_two_to_one = !visited_three_way
        && !(visited_copies[0] == visited_copies[1] && visited_copies[1] == visited_copies[2]);
    if (visited_q < 12) begin
      expected_recovery = limited(visited_q, store_word[visited_q+12]);
    end else begin
      expected_recovery = table_reset(visited_q);
    end
  end

  // Counters one edge ahead
  always_comb begin
    corrections_next = scrub_corrections;
    if (bridge_scrub_clear_corrections) begin
      corrections_next = '0;
    end else if (scrub_store_valid && store_scrub_grant && scrub_corrections != 16'hFFFF) begin
      corrections_next = scrub_corrections + 16'd1;
    end
    recoveries_next = scrub_recoveries;
    if (bridge_scrub_clear_recoveries) begin
      recoveries_next = '0;
    end else if (recovery_store_valid && store_recovery_grant && scrub_recoveries != 16'hFFFF) begin
      recoveries_next = scrub_recoveries + 16'd1;
    end
  end

  // Visit order and pass time
  a_address_step :
  assert property (@(posedge clk) disable iff (!run) $past(
      run
  ) |-> address == (($past(
      address
  ) == ADDRESS_LAST) ? '0 : $past(
      address
  ) + 1'b1));

  a_pass_time :
  assert property (@(posedge clk) disable iff (!run) $past(
      run
  ) && address == '0 |=> (address != '0) [* STORE_WORDS - 1] ##1 address == '0);

  // Requests. The act stage's copies clear with reset copy 0 alone, so these wait for all three.
  a_one_request :
  assert property (@(posedge clk) disable iff (!run) !(recovery_store_valid && scrub_store_valid));

  a_recovery_granted :
  assert property (@(posedge clk) disable iff (!run) recovery_store_valid |-> store_recovery_grant);

  a_recovery_on_three_way :
  assert property (@(posedge clk) disable iff (!run) all_reset_copies_up && $past(
      all_reset_copies_up
  ) |-> recovery_store_valid == (visited_three_way && !written_q) &&
      (!recovery_store_valid || recovery_store_index == visited_q));

  a_recovery_value :
  assert property (@(posedge clk) disable iff (!run)
    recovery_store_valid |-> recovery_store_data == expected_recovery);

  a_rewrite_on_two_to_one :
  assert property (@(posedge clk) disable iff (!run) all_reset_copies_up && $past(
      all_reset_copies_up
  ) |-> scrub_store_valid == (visited_two_to_one && !written_q) &&
      (!scrub_store_valid || (scrub_store_index == visited_q && scrub_store_data == majority(
      visited_copies
  ))));

  a_tmr_event :
  assert property (@(posedge clk) disable iff (!run)
    scrub_tmr_event == (recovery_store_valid && store_recovery_grant));

  a_corrections :
  assert property (@(posedge clk) disable iff (!run) 1'b1 |=> scrub_corrections == $past(
      corrections_next
  ));

  a_recoveries :
  assert property (@(posedge clk) disable iff (!run) 1'b1 |=> scrub_recoveries == $past(
      recoveries_next
  ));

  // The GO variant's skew words are never written
  if (VARIANT == VARIANT_GO) begin : gen_go
    a_absent_quiet :
    assert property (@(posedge clk) disable iff (!run)
      recovery_store_valid || scrub_store_valid
      |-> !((visited_q / SUBADCS) % 3 == 2 && visited_q < 24));
  end

  // Repair time of every word
  for (genvar word = 0; word < STORE_WORDS; word++) begin : gen_word
    assign agree[word] = store_copies[word][0] == store_copies[word][1]
        && store_copies[word][1] == store_copies[word][2];

    a_copies_agree :
    assert property (@(posedge clk) disable iff (!run) $fell(
        agree[word]
    ) |-> ##[1:SCRUB_BOUND] agree[word]);
  end

endmodule
