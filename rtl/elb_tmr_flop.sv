// One copy of a triplicated register, kept as its own instance through synthesis
(* keep_hierarchy = "yes" *)
module elb_tmr_flop #(
    parameter int unsigned WIDTH = 1,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             enable,
    input  logic [WIDTH-1:0] d,
    input  logic [WIDTH-1:0] voted,
    output logic [WIDTH-1:0] q
);

  (* keep = "true" *) logic [WIDTH-1:0] value_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      value_q <= RESET_VALUE;
    end else begin
      value_q <= enable ? d : voted;
    end
  end

  assign q = value_q;

endmodule
