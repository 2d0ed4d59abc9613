// A step slot that loses the store port to a write of its own word ends, bound to every
// elb_lms_step
module elb_step_drop_chk
  import elb_pkg::*;
#(
    parameter int unsigned SLOTS = 1
) (
    input logic                    clk,
    input logic [             2:0] rst_n,
    input logic                    step_store_valid,
    input logic [STORE_ADDR_W-1:0] step_store_index,
    input logic                    store_step_grant,
    input logic                    store_write_valid,
    input logic [STORE_ADDR_W-1:0] store_write_index,
    input logic [       SLOTS-1:0] close_slots,
    input logic [       SLOTS-1:0] pending,
    input logic [       SLOTS-1:0] select
);

  logic run;
  logic lost;

  assign run  = reset_vote(rst_n);
  assign lost = step_store_valid && !store_step_grant && store_write_valid
             && store_write_index == step_store_index;

  // The slot is neither pending nor offered on the next cycle, unless a window close asked
  // for it again in the same cycle
  a_lost_slot_ends :
  assert property (@(posedge clk) disable iff (!run)
    lost && (close_slots & select) == '0 |=> (pending & $past(select)) == '0);

endmodule
