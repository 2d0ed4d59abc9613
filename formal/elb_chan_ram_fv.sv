// Formal model of the 64 x 32 two-port SRAM macro for the channelizer's corner-turn proof
//
// Only bit 0 of a word is stored, because the proof follows one sample bit through the banks and
// the corner turn never looks inside the data. Read data appears one clock after the read
// enable and holds otherwise, as in the macro.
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

  logic [WORDS-1:0] memory;
  logic             read_q;

  always_ff @(posedge A_CLK) begin
    for (int unsigned word = 0; word < WORDS; word++) begin
      if (A_MEN && A_WEN && A_ADDR == 6'(word)) memory[word] <= A_DIN[0];
    end
  end

  always_ff @(posedge B_CLK) begin
    if (B_MEN && B_REN) read_q <= memory[B_ADDR];
  end

  assign A_DOUT = '0;
  assign B_DOUT = {31'b0, read_q};

endmodule
