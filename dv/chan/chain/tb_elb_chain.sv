// Chained testbench: Elbeuf-TIADC's stream feeding the channelizer

`timescale 1ns / 1ps

module tb_elb_chain
  import elb_chain_tb_pkg::*;
#(
    // The runner's variant number; the chain is built with the GOS variant only
    parameter int VARIANT = 1
);

  // Clocks: 80 MHz converter, 96 MHz system shared by both blocks, with a seed-dependent phase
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

  // Elbeuf-TIADC side
  elb_adc_if adc_if (.clk(adc_clk));
  elb_sys_if sys_if (.clk(sys_clk));
  elb_apb_if apb_if (
      .clk  (sys_clk),
      .rst_n(sys_if.rst_n)
  );
  elb_axis_if link_view_if (
      .clk  (sys_clk),
      .rst_n(sys_if.rst_n)
  );
  elb_probe_if probe_if (.clk(adc_clk));

  // The link between the two blocks
  elb_chain_link_if link_if (.clk(sys_clk));

  // Channelizer side
  elb_chan_sys_if chan_sys_if (.clk(sys_clk));
  elb_chan_in_if chan_in_if (.clk(sys_clk));
  elb_chan_out_if out0_if (.clk(sys_clk));
  elb_chan_out_if out1_if (.clk(sys_clk));
  elb_chan_apb_if chan_apb_if (.clk(sys_clk));

  assign probe_if.edge_count = adc_if.edge_count;

  // Devices under test
  elb_tiadc_gos u_tiadc (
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
      .axis_tvalid   (link_if.tvalid),
      .axis_tready   (link_if.tready),
      .axis_tdata    (link_if.tdata),
      .axis_tuser    (link_if.tuser),
      .axis_tlast    (link_if.tlast),
      .alarm_irq     (sys_if.alarm_irq),
      .status        (sys_if.status)
  );

  elb_chan u_chan (
      .clk           (sys_clk),
      .rst_n         (chan_sys_if.rst_n),
      .s_axis_tvalid (link_if.tvalid),
      .s_axis_tready (link_if.tready),
      .s_axis_tdata  (link_if.tdata),
      .s_axis_tuser  (link_if.tuser),
      .s_axis_tlast  (link_if.tlast),
      .m0_axis_tvalid(out0_if.tvalid),
      .m0_axis_tready(out0_if.tready),
      .m0_axis_tdata (out0_if.tdata),
      .m0_axis_tdest (out0_if.tdest),
      .m0_axis_tuser (out0_if.tuser),
      .m0_axis_tlast (out0_if.tlast),
      .m1_axis_tvalid(out1_if.tvalid),
      .m1_axis_tready(out1_if.tready),
      .m1_axis_tdata (out1_if.tdata),
      .m1_axis_tdest (out1_if.tdest),
      .m1_axis_tuser (out1_if.tuser),
      .m1_axis_tlast (out1_if.tlast),
      .apb_psel      (chan_apb_if.psel),
      .apb_penable   (chan_apb_if.penable),
      .apb_pwrite    (chan_apb_if.pwrite),
      .apb_paddr     (chan_apb_if.paddr),
      .apb_pwdata    (chan_apb_if.pwdata),
      .apb_pstrb     (chan_apb_if.pstrb),
      .apb_pprot     (chan_apb_if.pprot),
      .apb_prdata    (chan_apb_if.prdata),
      .apb_pready    (chan_apb_if.pready),
      .apb_pslverr   (chan_apb_if.pslverr),
      .alarm_irq     (chan_sys_if.alarm_irq),
      .status        (chan_sys_if.status)
  );

  // Elbeuf-TIADC's monitor sees a beat only in a cycle in which the channelizer takes it. The
  // tready that the monitor drives goes nowhere.
  assign link_view_if.tvalid         = link_if.tvalid & link_if.tready;
  assign link_view_if.tdata          = link_if.tdata;
  assign link_view_if.tuser          = link_if.tuser;
  assign link_view_if.tlast          = link_if.tlast;

  // The channelizer environment's input driver stays idle on a port of its own, and its monitor
  // checks the real tready
  assign chan_in_if.tready           = link_if.tready;

  assign probe_if.ram_wr_en          = u_tiadc.u_tiadc.u_ram.wr_en;
  assign probe_if.ram_wr_data        = u_tiadc.u_tiadc.u_ram.wr_data;
  assign probe_if.store_write_valid  = u_tiadc.u_tiadc.u_store.write_valid;
  assign probe_if.store_write_index  = u_tiadc.u_tiadc.u_store.write_index;
  assign probe_if.store_write_data   = u_tiadc.u_tiadc.u_store.write_data;
  assign probe_if.store_write_source = u_tiadc.u_tiadc.u_store.write_source;
  assign probe_if.mon_gate           = u_tiadc.u_tiadc.u_health_mon.mon_lms_gate;
  assign probe_if.mon_events         = u_tiadc.u_tiadc.u_health_mon.mon_events;

  // Test
  elb_tb_pkg::elb_tb_cfg cfg;
  elb_tb_pkg::elb_env tiadc;
  elb_chan_tb_pkg::elb_chan_env chan;
  elb_chain_link link;
  elb_chain_check check;

  initial begin
    bit known;
    int unsigned failures;
    cfg = new();
    cfg.variant = VARIANT;
    cfg.read_plusargs();
    tiadc = new(cfg, adc_if, sys_if, apb_if, link_view_if, probe_if);
    chan = new(chan_sys_if, chan_in_if, out0_if, out1_if, chan_apb_if);
    chan.test_name = cfg.test_name;
    link = new(link_if, chan);
    check = new();
    tiadc.init();
    chan.init();
    tiadc.start();
    chan.start();
    link.run();

    if (VARIANT != 1)
      check.fail($sformatf("bench built for variant %0d, the chain runs GOS", VARIANT));
    chain_run_test(cfg.test_name, tiadc, chan, link, check, known);
    if (!known) check.fail($sformatf("unknown test '%s'", cfg.test_name));

    chan.report();
    failures = tiadc.failures() + chan.failures() + check.errors + link.protocol_errors;
    if (failures == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $error("%0d failures (Elbeuf-TIADC %0d, channelizer %0d, chain %0d)", failures,
             tiadc.failures(), chan.failures(), check.errors + link.protocol_errors);
    end
    $finish;
  end

endmodule
