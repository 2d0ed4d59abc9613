// Two-port RAM, 64 words of WIDTH bits, written on one clock and read on the other
//
// WIDTH / 32 of the 64 x 32 two-port SRAM macros sit side by side. Port A only writes and port B
// only reads, and the macro has no conflict handling, so the user never reads a word that is
// being written. Read data appears one read clock after the read enable.
module elb_ram_2p
  import elb_pkg::*;
#(
    parameter int unsigned WIDTH = BEAT_W
) (
    input  logic                   wr_clk,
    input  logic                   wr_en,
    input  logic [FIFO_ADDR_W-1:0] wr_addr,
    input  logic [      WIDTH-1:0] wr_data,
    input  logic                   rd_clk,
    input  logic                   rd_en,
    input  logic [FIFO_ADDR_W-1:0] rd_addr,
    output logic [      WIDTH-1:0] rd_data
);

  localparam int unsigned MACRO_W = 32;
  localparam int unsigned MACROS = WIDTH / MACRO_W;

  // Port A never reads, so its read data is left open
  /* verilator lint_off PINCONNECTEMPTY */
  for (genvar macro = 0; macro < MACROS; macro++) begin : gen_macro
    RM_IHPSG13_2P_64x32_c2 u_macro (
        .A_CLK (wr_clk),
        .A_MEN (wr_en),
        .A_WEN (wr_en),
        .A_REN (1'b0),
        .A_ADDR(wr_addr),
        .A_DIN (wr_data[macro*MACRO_W+:MACRO_W]),
        .A_DLY (1'b1),
        .A_DOUT(),
        .B_CLK (rd_clk),
        .B_MEN (rd_en),
        .B_WEN (1'b0),
        .B_REN (rd_en),
        .B_ADDR(rd_addr),
        .B_DIN ('0),
        .B_DLY (1'b1),
        .B_DOUT(rd_data[macro*MACRO_W+:MACRO_W])
    );
  end
  /* verilator lint_on PINCONNECTEMPTY */

endmodule
