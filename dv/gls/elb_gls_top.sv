// Gate-level shell of one variant for the top-level bench. The synthesized netlist's top is
// renamed elb_gls_gates by the gls target; this module takes the shipped top's name (given as
// ELB_GLS_TOP), so the bench instantiates it unchanged. It also gives the bench's RAM probe the
// hierarchy it reads (u_tiadc.u_ram.wr_en and wr_data), driven from the write port of the
// macros in the netlist, and checks that the control outputs are known from reset on.

`timescale 1ns / 1ps

`ifndef ELB_GLS_TOP
`error "ELB_GLS_TOP must name the shipped top"
`endif

module `ELB_GLS_TOP
  import elb_pkg::*;
(
    input  logic                      adc_clk,
    input  logic                      adc_rst_n,
    input  logic [LANES*SAMPLE_W-1:0] adc_sample,
    input  logic [         LANES-1:0] adc_over_range,
    input  logic                      adc_frame_sync,
    input  logic                      sys_clk,
    input  logic                      sys_rst_n,
    input  logic                      apb_psel,
    input  logic                      apb_penable,
    input  logic                      apb_pwrite,
    input  logic [    APB_ADDR_W-1:0] apb_paddr,
    input  logic [    APB_DATA_W-1:0] apb_pwdata,
    input  logic [               3:0] apb_pstrb,
    input  logic [               2:0] apb_pprot,
    output logic [    APB_DATA_W-1:0] apb_prdata,
    output logic                      apb_pready,
    output logic                      apb_pslverr,
    output logic                      axis_tvalid,
    input  logic                      axis_tready,
    output logic [        BEAT_W-1:0] axis_tdata,
    output logic                      axis_tuser,
    output logic                      axis_tlast,
    output logic                      alarm_irq,
    output logic [              31:0] status
);

  elb_gls_gates u_gates (.*);

  // The FIFO array is eight macros of 32 bits side by side, written together through port A
  localparam int unsigned MACRO_W = 32;
  initial begin
    if (BEAT_W != 8 * MACRO_W) $fatal(1, "gls shell: the RAM probe expects 8 macros of 32 bits");
  end

  logic              ram_wr_en;
  logic [BEAT_W-1:0] ram_wr_data;

  assign ram_wr_en = u_gates.\u_tiadc.u_ram.gen_macro[0].u_macro .A_WEN;
  assign ram_wr_data = {
    u_gates.\u_tiadc.u_ram.gen_macro[7].u_macro .A_DIN,
    u_gates.\u_tiadc.u_ram.gen_macro[6].u_macro .A_DIN,
    u_gates.\u_tiadc.u_ram.gen_macro[5].u_macro .A_DIN,
    u_gates.\u_tiadc.u_ram.gen_macro[4].u_macro .A_DIN,
    u_gates.\u_tiadc.u_ram.gen_macro[3].u_macro .A_DIN,
    u_gates.\u_tiadc.u_ram.gen_macro[2].u_macro .A_DIN,
    u_gates.\u_tiadc.u_ram.gen_macro[1].u_macro .A_DIN,
    u_gates.\u_tiadc.u_ram.gen_macro[0].u_macro .A_DIN
  };

  elb_gls_tiadc u_tiadc (
      .ram_wr_en  (ram_wr_en),
      .ram_wr_data(ram_wr_data)
  );

  elb_gls_xcheck u_xcheck (.*);

endmodule

// The names under which the bench reads the RAM's write port
module elb_gls_tiadc
  import elb_pkg::*;
(
    input logic              ram_wr_en,
    input logic [BEAT_W-1:0] ram_wr_data
);
  elb_gls_ram u_ram (
      .wr_en  (ram_wr_en),
      .wr_data(ram_wr_data)
  );
endmodule

module elb_gls_ram
  import elb_pkg::*;
(
    input logic              wr_en,
    input logic [BEAT_W-1:0] wr_data
);
endmodule
