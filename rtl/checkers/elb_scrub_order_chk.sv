// Scrub rewrites and recoveries against writes to their word, bound to every elb_scrubber
module elb_scrub_order_chk
  import elb_pkg::*;
(
    input logic                    clk,
    input logic [             2:0] rst_n,
    input logic                    store_write_valid,
    input logic [STORE_ADDR_W-1:0] store_write_index,
    input logic                    recovery_store_valid,
    input logic [STORE_ADDR_W-1:0] recovery_store_index,
    input logic                    scrub_store_valid,
    input logic [STORE_ADDR_W-1:0] scrub_store_index
);

  logic run;

  assign run = reset_vote(rst_n);

  // The copies that a request acts on were read on the edge before it. A write that landed on
  // that edge is newer, so the request must not be made.
  a_rewrite_not_stale :
  assert property (@(posedge clk) disable iff (!run) $past(run) && scrub_store_valid
    |-> !($past(store_write_valid) && $past(store_write_index) == scrub_store_index));

  a_recovery_not_stale :
  assert property (@(posedge clk) disable iff (!run) $past(run) && recovery_store_valid
    |-> !($past(store_write_valid) && $past(store_write_index) == recovery_store_index));

endmodule
