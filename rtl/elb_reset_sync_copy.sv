// One reset synchronizer chain, kept as its own instance through synthesis
(* keep_hierarchy = "yes" *)
module elb_reset_sync_copy (
    input  logic clk,
    input  logic rst_n_async,
    output logic rst_n_sync
);

  (* keep = "true", async_reg = "true" *)logic meta_q;
  (* keep = "true", async_reg = "true" *)logic sync_q;

  always_ff @(posedge clk or negedge rst_n_async) begin
    if (!rst_n_async) begin
      meta_q <= 1'b0;
      sync_q <= 1'b0;
    end else begin
      meta_q <= 1'b1;
      sync_q <= meta_q;
    end
  end

  assign rst_n_sync = sync_q;

endmodule
