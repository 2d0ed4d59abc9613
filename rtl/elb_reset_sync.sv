// Reset synchronizer wrapper with one synchronizer per TMR copy
//
// Asserts asynchronously and releases on the second clock edge. We keep three
// independent synchronizers so that an upset in one of them clears only one copy
// of each protected register, which the other two copies outvote.
module elb_reset_sync #(
    parameter int unsigned COPIES = 3
) (
    input  logic              clk,
    input  logic              rst_n_async,
    output logic [COPIES-1:0] rst_n_sync
);

  for (genvar copy = 0; copy < COPIES; copy++) begin : gen_copy
    elb_reset_sync_copy u_sync (
        .clk        (clk),
        .rst_n_async(rst_n_async),
        .rst_n_sync (rst_n_sync[copy])
    );
  end

endmodule
