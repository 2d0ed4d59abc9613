// Output FIFO pointer and release invariants, bound to every elb_fifo_wr and elb_fifo_rd
module elb_fifo_chk
  import elb_pkg::*;
#(
    parameter bit WRITE_SIDE = 1'b1
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   link_up,
    input logic                   access,
    input logic [ FIFO_PTR_W-1:0] own_ptr_gray,
    input logic [ FIFO_PTR_W-1:0] own_count_gray,
    // Peer counters at the synchronizer vote, one cycle before a side acts on them
    input logic [ FIFO_PTR_W-1:0] sync_ptr_gray,
    // Each side uses only its own group of the ports below
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [ FIFO_PTR_W-1:0] sync_count_gray,
    input logic                   stream_active,
    input logic                   block_start,
    input logic [BLOCK_LEN_W-1:0] block_len
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam logic [FIFO_PTR_W-1:0] DEPTH = FIFO_PTR_W'(FIFO_DEPTH);
  localparam logic [FIFO_PTR_W-1:0] FILL_LEVEL = FIFO_PTR_W'(FIFO_FILL_LEVEL);
  localparam logic [BLOCK_LEN_W-1:0] LEN_MAX = BLOCK_LEN_W'(BLOCK_LEN_MAX);

  function automatic logic [FIFO_PTR_W-1:0] gray_to_bin(input logic [FIFO_PTR_W-1:0] gray);
    logic [FIFO_PTR_W-1:0] bin;
    bin[FIFO_PTR_W-1] = gray[FIFO_PTR_W-1];
    for (int bit_index = FIFO_PTR_W - 2; bit_index >= 0; bit_index--) begin
      bin[bit_index] = bin[bit_index+1] ^ gray[bit_index];
    end
    return bin;
  endfunction

  logic                  active;
  logic                  enabled;
  logic [FIFO_PTR_W-1:0] seen_ptr_gray;
  logic [FIFO_PTR_W-1:0] seen_count_gray;
  logic [FIFO_PTR_W-1:0] own_bin;
  logic [FIFO_PTR_W-1:0] seen_bin;
  logic [FIFO_PTR_W-1:0] level;

  // Checks start one cycle after reset, and stop as soon as it asserts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active <= 1'b0;
    end else begin
      active <= 1'b1;
    end
  end

  // The reset level counts as well. A reset that is already low at time 0 has no falling
  // edge, so until the first clock edge active still holds its initial value.
  assign enabled = rst_n && active;

  // Peer counters as seen by the side
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_ptr_gray   <= '0;
      seen_count_gray <= '0;
    end else begin
      seen_ptr_gray   <= sync_ptr_gray;
      seen_count_gray <= sync_count_gray;
    end
  end

  assign own_bin = gray_to_bin(own_ptr_gray);
  assign seen_bin = gray_to_bin(seen_ptr_gray);
  assign level = WRITE_SIDE ? own_bin - seen_bin : seen_bin - own_bin;

  // Gray counters move by one bit while the link is up
  a_ptr_one_bit :
  assert property (@(posedge clk) disable iff (!enabled) link_up && $past(
      link_up
  ) |-> $onehot0(
      own_ptr_gray ^ $past(own_ptr_gray)
  ));

  a_count_one_bit :
  assert property (@(posedge clk) disable iff (!enabled) link_up && $past(
      link_up
  ) |-> $onehot0(
      own_count_gray ^ $past(own_count_gray)
  ));

  a_level_in_range :
  assert property (@(posedge clk) disable iff (!enabled) link_up |-> level <= DEPTH);

  if (WRITE_SIDE) begin : gen_write
    a_no_write_when_full :
    assert property (@(posedge clk) disable iff (!enabled) access && link_up |-> level < DEPTH);

    a_block_len_legal :
    assert property (@(posedge clk) disable iff (!enabled)
        block_start |-> (block_len != '0) && (block_len <= LEN_MAX));
  end else begin : gen_read
    a_no_read_when_empty :
    assert property (@(posedge clk) disable iff (!enabled) access |-> level != '0);

    // A block leaves only once released, and is released as soon as the rule allows
    a_release_rule :
    assert property (@(posedge clk) disable iff (!enabled)
        access && !stream_active
        |-> (level >= FILL_LEVEL) || (seen_count_gray != own_count_gray));

    a_release_taken :
    assert property (@(posedge clk) disable iff (!enabled)
        link_up && !stream_active && (level != '0)
        && ((level >= FILL_LEVEL) || (seen_count_gray != own_count_gray))
        |=> !link_up || stream_active || $past(
        access
    ));
  end

endmodule
