// Gate-level shell of one variant for the top-level bench. The synthesized netlist's top is
// renamed elb_gls_gates by the gls target; this module takes the shipped top's name (given as
// ELB_GLS_TOP), so the bench instantiates it unchanged. It also gives the bench's probes the
// hierarchy they read: the RAM write port from the macros' pins, and the store's write port and
// the monitor's gate and events from nets that the gate-level build keeps by name
// (GLS_KEEP_NETS). It checks that the control outputs are known from reset on.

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
    output logic [   AXIS_USER_W-1:0] axis_tuser,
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

  // Store write port and monitor outputs, one kept net per bit
  initial begin
    if (STORE_ADDR_W != 6 || STORE_DATA_W != 32 || MON_EVENTS != 5) begin
      $fatal(1, "gls shell: the store and monitor probes list 6 index, 32 data and 5 event bits");
    end
  end

  logic                    store_write_valid;
  logic [STORE_ADDR_W-1:0] store_write_index;
  logic [STORE_DATA_W-1:0] store_write_data;
  logic [             1:0] store_write_source;
  logic                    mon_lms_gate;
  logic [  MON_EVENTS-1:0] mon_events;

  assign store_write_valid = u_gates.\u_tiadc.u_store.write_valid ;
  assign store_write_index = {
    u_gates.\u_tiadc.u_store.write_index[5] ,
    u_gates.\u_tiadc.u_store.write_index[4] ,
    u_gates.\u_tiadc.u_store.write_index[3] ,
    u_gates.\u_tiadc.u_store.write_index[2] ,
    u_gates.\u_tiadc.u_store.write_index[1] ,
    u_gates.\u_tiadc.u_store.write_index[0] 
  };
  assign store_write_data = {
    u_gates.\u_tiadc.u_store.write_data[31] ,
    u_gates.\u_tiadc.u_store.write_data[30] ,
    u_gates.\u_tiadc.u_store.write_data[29] ,
    u_gates.\u_tiadc.u_store.write_data[28] ,
    u_gates.\u_tiadc.u_store.write_data[27] ,
    u_gates.\u_tiadc.u_store.write_data[26] ,
    u_gates.\u_tiadc.u_store.write_data[25] ,
    u_gates.\u_tiadc.u_store.write_data[24] ,
    u_gates.\u_tiadc.u_store.write_data[23] ,
    u_gates.\u_tiadc.u_store.write_data[22] ,
    u_gates.\u_tiadc.u_store.write_data[21] ,
    u_gates.\u_tiadc.u_store.write_data[20] ,
    u_gates.\u_tiadc.u_store.write_data[19] ,
    u_gates.\u_tiadc.u_store.write_data[18] ,
    u_gates.\u_tiadc.u_store.write_data[17] ,
    u_gates.\u_tiadc.u_store.write_data[16] ,
    u_gates.\u_tiadc.u_store.write_data[15] ,
    u_gates.\u_tiadc.u_store.write_data[14] ,
    u_gates.\u_tiadc.u_store.write_data[13] ,
    u_gates.\u_tiadc.u_store.write_data[12] ,
    u_gates.\u_tiadc.u_store.write_data[11] ,
    u_gates.\u_tiadc.u_store.write_data[10] ,
    u_gates.\u_tiadc.u_store.write_data[9] ,
    u_gates.\u_tiadc.u_store.write_data[8] ,
    u_gates.\u_tiadc.u_store.write_data[7] ,
    u_gates.\u_tiadc.u_store.write_data[6] ,
    u_gates.\u_tiadc.u_store.write_data[5] ,
    u_gates.\u_tiadc.u_store.write_data[4] ,
    u_gates.\u_tiadc.u_store.write_data[3] ,
    u_gates.\u_tiadc.u_store.write_data[2] ,
    u_gates.\u_tiadc.u_store.write_data[1] ,
    u_gates.\u_tiadc.u_store.write_data[0] 
  };
  assign store_write_source = {
    u_gates.\u_tiadc.u_store.write_source[1] ,
    u_gates.\u_tiadc.u_store.write_source[0] 
  };
  assign mon_lms_gate = u_gates.\u_tiadc.u_health_mon.mon_lms_gate ;
  assign mon_events = {
    u_gates.\u_tiadc.u_health_mon.mon_events[4] ,
    u_gates.\u_tiadc.u_health_mon.mon_events[3] ,
    u_gates.\u_tiadc.u_health_mon.mon_events[2] ,
    u_gates.\u_tiadc.u_health_mon.mon_events[1] ,
    u_gates.\u_tiadc.u_health_mon.mon_events[0] 
  };

  elb_gls_tiadc u_tiadc (
      .ram_wr_en         (ram_wr_en),
      .ram_wr_data       (ram_wr_data),
      .store_write_valid (store_write_valid),
      .store_write_index (store_write_index),
      .store_write_data  (store_write_data),
      .store_write_source(store_write_source),
      .mon_lms_gate      (mon_lms_gate),
      .mon_events        (mon_events)
  );

  elb_gls_xcheck u_xcheck (.*);

endmodule

// The names under which the bench reads its probes
module elb_gls_tiadc
  import elb_pkg::*;
(
    input logic                    ram_wr_en,
    input logic [      BEAT_W-1:0] ram_wr_data,
    input logic                    store_write_valid,
    input logic [STORE_ADDR_W-1:0] store_write_index,
    input logic [STORE_DATA_W-1:0] store_write_data,
    input logic [             1:0] store_write_source,
    input logic                    mon_lms_gate,
    input logic [  MON_EVENTS-1:0] mon_events
);
  elb_gls_ram u_ram (
      .wr_en  (ram_wr_en),
      .wr_data(ram_wr_data)
  );

  elb_gls_store u_store (
      .write_valid (store_write_valid),
      .write_index (store_write_index),
      .write_data  (store_write_data),
      .write_source(store_write_source)
  );

  elb_gls_health_mon u_health_mon (
      .mon_lms_gate(mon_lms_gate),
      .mon_events  (mon_events)
  );
endmodule

module elb_gls_ram
  import elb_pkg::*;
(
    input logic              wr_en,
    input logic [BEAT_W-1:0] wr_data
);
endmodule

module elb_gls_store
  import elb_pkg::*;
(
    input logic                    write_valid,
    input logic [STORE_ADDR_W-1:0] write_index,
    input logic [STORE_DATA_W-1:0] write_data,
    input logic [             1:0] write_source
);
endmodule

module elb_gls_health_mon
  import elb_pkg::*;
(
    input logic                  mon_lms_gate,
    input logic [MON_EVENTS-1:0] mon_events
);
endmodule
