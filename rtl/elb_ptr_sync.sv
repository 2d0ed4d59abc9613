// Triplicated crossing of a Gray pointer or a flag into this clock domain
//
// Each reset copy of the destination has its own synchronizer, and the three results are
// voted bit by bit. A pointer that changes by one bit at a time arrives as its old or its
// new value.
module elb_ptr_sync #(
    parameter int unsigned WIDTH = 1
) (
    input  logic             clk,
    input  logic [      2:0] rst_n,
    input  logic [WIDTH-1:0] async_in,
    output logic [WIDTH-1:0] sync_out
);

  localparam int unsigned COPIES = 3;

  logic [COPIES-1:0][WIDTH-1:0] copy_sync;

  // One synchronizer per reset copy
  for (genvar copy = 0; copy < COPIES; copy++) begin : gen_copy
    elb_sync #(
        .WIDTH      (WIDTH),
        .RESET_VALUE('0)
    ) u_sync (
        .clk     (clk),
        .rst_n   (rst_n[copy]),
        .async_in(async_in),
        .sync_out(copy_sync[copy])
    );
  end

  // Majority vote
  assign sync_out = (copy_sync[0] & copy_sync[1])
                  | (copy_sync[0] & copy_sync[2])
                  | (copy_sync[1] & copy_sync[2]);

endmodule
