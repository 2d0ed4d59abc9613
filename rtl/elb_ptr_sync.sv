// Triplicated crossing of a Gray pointer or a flag into this clock domain
//
// Each reset copy of the destination has its own synchronizer, and the three results are
// voted bit by bit. A pointer that changes by one bit at a time arrives as its old or its
// new value. With RETIME set, the vote goes through one more triplicated register: a reset
// on the source side can change many bits at once, and the extra cycle makes sure the
// link flags announce that reset before the garbled value reaches the consumer.
module elb_ptr_sync #(
    parameter int unsigned WIDTH  = 1,
    parameter bit          RETIME = 1'b0
) (
    input  logic             clk,
    input  logic [      2:0] rst_n,
    input  logic [WIDTH-1:0] async_in,
    output logic [WIDTH-1:0] sync_out
);

  localparam int unsigned COPIES = 3;

  logic [COPIES-1:0][WIDTH-1:0] copy_sync;
  logic [ WIDTH-1:0]            voted;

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
  assign voted = (copy_sync[0] & copy_sync[1])
               | (copy_sync[0] & copy_sync[2])
               | (copy_sync[1] & copy_sync[2]);

  if (RETIME) begin : gen_retime
    elb_tmr_reg #(
        .WIDTH      (WIDTH),
        .RESET_VALUE('0)
    ) u_retime (
        .clk   (clk),
        .rst_n (rst_n),
        .enable(1'b1),
        .d     (voted),
        .q     (sync_out)
    );
  end else begin : gen_direct
    assign sync_out = voted;
  end

endmodule
