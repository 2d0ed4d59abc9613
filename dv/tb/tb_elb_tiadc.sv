// Top-level testbench of both variants

`timescale 1ns / 1ps

module tb_elb_tiadc
  import elb_pkg::*;
  import elb_tb_pkg::*;
#(
    parameter int VARIANT = 1
);

  // Clocks: 80 MHz converter, 96 MHz system, with a seed-dependent phase between them
  localparam realtime ADC_HALF = 6.25ns;
  localparam realtime SYS_HALF = 5.2085ns;

  logic adc_clk;
  logic sys_clk;

  initial begin
    adc_clk = 1'b0;
    forever #(ADC_HALF) adc_clk = ~adc_clk;
  end

  initial begin
    realtime phase;
    sys_clk = 1'b0;
    phase   = $urandom_range(10416) * 1ps;
    #(phase);
    forever #(SYS_HALF) sys_clk = ~sys_clk;
  end

  // Interfaces
  elb_adc_if adc_if (.clk(adc_clk));
  elb_sys_if sys_if (.clk(sys_clk));
  elb_apb_if apb_if (
      .clk  (sys_clk),
      .rst_n(sys_if.rst_n)
  );
  elb_axis_if axis_if (
      .clk  (sys_clk),
      .rst_n(sys_if.rst_n)
  );
  elb_probe_if probe_if (.clk(adc_clk));

  assign probe_if.edge_count = adc_if.edge_count;

  // Device under test
  if (VARIANT != 0) begin : g_gos
    elb_tiadc_gos u_dut (
        .adc_clk       (adc_clk),
        .adc_rst_n     (adc_if.rst_n),
        .adc_sample    (adc_if.sample),
        .adc_over_range(adc_if.over_range),
        .adc_frame_sync(adc_if.frame_sync),
        .sys_clk       (sys_clk),
        .sys_rst_n     (sys_if.rst_n),
        .apb_psel      (apb_if.psel),
        .apb_penable   (apb_if.penable),
        .apb_pwrite    (apb_if.pwrite),
        .apb_paddr     (apb_if.paddr),
        .apb_pwdata    (apb_if.pwdata),
        .apb_pstrb     (apb_if.pstrb),
        .apb_pprot     (apb_if.pprot),
        .apb_prdata    (apb_if.prdata),
        .apb_pready    (apb_if.pready),
        .apb_pslverr   (apb_if.pslverr),
        .axis_tvalid   (axis_if.tvalid),
        .axis_tready   (axis_if.tready),
        .axis_tdata    (axis_if.tdata),
        .axis_tuser    (axis_if.tuser),
        .axis_tlast    (axis_if.tlast),
        .alarm_irq     (sys_if.alarm_irq),
        .status        (sys_if.status)
    );

    assign probe_if.ram_wr_en          = u_dut.u_tiadc.u_ram.wr_en;
    assign probe_if.ram_wr_data        = u_dut.u_tiadc.u_ram.wr_data;
    assign probe_if.store_write_valid  = u_dut.u_tiadc.u_store.write_valid;
    assign probe_if.store_write_index  = u_dut.u_tiadc.u_store.write_index;
    assign probe_if.store_write_data   = u_dut.u_tiadc.u_store.write_data;
    assign probe_if.store_write_source = u_dut.u_tiadc.u_store.write_source;
    assign probe_if.mon_gate           = u_dut.u_tiadc.u_health_mon.mon_lms_gate;
    assign probe_if.mon_events         = u_dut.u_tiadc.u_health_mon.mon_events;
  end else begin : g_go
    elb_tiadc_go u_dut (
        .adc_clk       (adc_clk),
        .adc_rst_n     (adc_if.rst_n),
        .adc_sample    (adc_if.sample),
        .adc_over_range(adc_if.over_range),
        .adc_frame_sync(adc_if.frame_sync),
        .sys_clk       (sys_clk),
        .sys_rst_n     (sys_if.rst_n),
        .apb_psel      (apb_if.psel),
        .apb_penable   (apb_if.penable),
        .apb_pwrite    (apb_if.pwrite),
        .apb_paddr     (apb_if.paddr),
        .apb_pwdata    (apb_if.pwdata),
        .apb_pstrb     (apb_if.pstrb),
        .apb_pprot     (apb_if.pprot),
        .apb_prdata    (apb_if.prdata),
        .apb_pready    (apb_if.pready),
        .apb_pslverr   (apb_if.pslverr),
        .axis_tvalid   (axis_if.tvalid),
        .axis_tready   (axis_if.tready),
        .axis_tdata    (axis_if.tdata),
        .axis_tuser    (axis_if.tuser),
        .axis_tlast    (axis_if.tlast),
        .alarm_irq     (sys_if.alarm_irq),
        .status        (sys_if.status)
    );

    assign probe_if.ram_wr_en          = u_dut.u_tiadc.u_ram.wr_en;
    assign probe_if.ram_wr_data        = u_dut.u_tiadc.u_ram.wr_data;
    assign probe_if.store_write_valid  = u_dut.u_tiadc.u_store.write_valid;
    assign probe_if.store_write_index  = u_dut.u_tiadc.u_store.write_index;
    assign probe_if.store_write_data   = u_dut.u_tiadc.u_store.write_data;
    assign probe_if.store_write_source = u_dut.u_tiadc.u_store.write_source;
    assign probe_if.mon_gate           = u_dut.u_tiadc.u_health_mon.mon_lms_gate;
    assign probe_if.mon_events         = u_dut.u_tiadc.u_health_mon.mon_events;
  end

  // Test
  elb_tb_cfg cfg;
  elb_env env;

  initial begin
    bit known;
    bit any_known;
    cfg = new();
    cfg.variant = VARIANT;
    cfg.read_plusargs();
    env = new(cfg, adc_if, sys_if, apb_if, axis_if, probe_if);
    env.init();
    env.start();

    any_known = 1'b0;
    datapath_run_test(cfg.test_name, env, known);
    any_known |= known;
    if (!any_known) begin
      stream_run_test(cfg.test_name, env, known);
      any_known |= known;
    end
    if (!any_known) begin
      reset_run_test(cfg.test_name, env, known);
      any_known |= known;
    end
    if (!any_known) begin
      upset_run_test(cfg.test_name, env, known);
      any_known |= known;
    end
    if (!any_known) begin
      regs_run_test(cfg.test_name, env, known);
      any_known |= known;
    end
    if (!any_known) begin
      lms_run_test(cfg.test_name, env, known);
      any_known |= known;
    end
    if (!any_known) begin
      health_run_test(cfg.test_name, env, known);
      any_known |= known;
    end
    if (!any_known) begin
      scrub_run_test(cfg.test_name, env, known);
      any_known |= known;
    end
    if (!any_known) begin
      perf_run_test(cfg.test_name, env, known);
      any_known |= known;
    end

    if (!any_known) env.fail($sformatf("unknown test '%s'", cfg.test_name));
    if (env.failures() == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $error("%0d failures", env.failures());
    end
    $finish;
  end

  // Cycle watchdog
  initial begin
    longint unsigned cycles;
    wait (cfg != null);
    cycles = 0;
    forever begin
      @(posedge adc_clk);
      cycles++;
      if (cycles >= cfg.watchdog_cycles) begin
        $display("TEST FAILED");
        $fatal(1, "watchdog: test '%s' still running after %0d converter cycles", cfg.test_name,
               cycles);
      end
    end
  end

endmodule

// Upset taps, bound into the protected registers
`define ELB_UPSET_TAPS
`include "tests_upset.svh"
`undef ELB_UPSET_TAPS
