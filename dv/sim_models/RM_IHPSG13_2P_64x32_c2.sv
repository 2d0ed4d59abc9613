// Simulation model of the SG13G2 64 x 32 two-port SRAM macro, from its datasheet pin list
//
// Each port acts on its own rising clock edge when its memory enable is high: a write
// stores DIN, a read puts the addressed word on DOUT, and a write with read enable also
// passes DIN through to DOUT. DOUT holds otherwise. Accesses of the two ports to one word
// are not arbitrated, as in the macro.
module RM_IHPSG13_2P_64x32_c2 (
    input  logic        A_CLK,
    input  logic        A_MEN,
    input  logic        A_WEN,
    input  logic        A_REN,
    input  logic [ 5:0] A_ADDR,
    input  logic [31:0] A_DIN,
    input  logic        A_DLY,
    output logic [31:0] A_DOUT,
    input  logic        B_CLK,
    input  logic        B_MEN,
    input  logic        B_WEN,
    input  logic        B_REN,
    input  logic [ 5:0] B_ADDR,
    input  logic [31:0] B_DIN,
    input  logic        B_DLY,
    output logic [31:0] B_DOUT
);

  localparam int unsigned WORDS = 64;

  logic [31:0] memory[WORDS];

  // Both ports may write the array, as in the macro
  /* verilator lint_off MULTIDRIVEN */
  always @(posedge A_CLK) begin
    if (A_MEN) begin
      if (A_DLY !== 1'b1) begin
        $error("A_DLY must be tied to 1");
      end
      if (A_WEN) begin
        memory[A_ADDR] <= A_DIN;
      end
      if (A_REN) begin
        A_DOUT <= A_WEN ? A_DIN : memory[A_ADDR];
      end
    end
  end

  always @(posedge B_CLK) begin
    if (B_MEN) begin
      if (B_DLY !== 1'b1) begin
        $error("B_DLY must be tied to 1");
      end
      if (B_WEN) begin
        memory[B_ADDR] <= B_DIN;
      end
      if (B_REN) begin
        B_DOUT <= B_WEN ? B_DIN : memory[B_ADDR];
      end
    end
  end
  /* verilator lint_on MULTIDRIVEN */

endmodule
