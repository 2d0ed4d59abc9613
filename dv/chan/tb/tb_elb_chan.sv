// Top-level testbench of the channelizer

`timescale 1ns / 1ps

module tb_elb_chan
  import elb_chan_pkg::*;
  import elb_chan_tb_pkg::*;
#(
    // The runner's variant number of the channelizer bench
    parameter int VARIANT = 2
);

  localparam realtime CLK_HALF = 5.2085ns;

  logic clk;

  initial begin
    clk = 1'b0;
    forever #(CLK_HALF) clk = ~clk;
  end

  elb_chan_sys_if sys_if (.clk(clk));
  elb_chan_in_if in_if (.clk(clk));
  elb_chan_out_if out0_if (.clk(clk));
  elb_chan_out_if out1_if (.clk(clk));
  elb_chan_apb_if apb_if (.clk(clk));

  elb_chan u_dut (
      .clk           (clk),
      .rst_n         (sys_if.rst_n),
      .s_axis_tvalid (in_if.tvalid),
      .s_axis_tready (in_if.tready),
      .s_axis_tdata  (in_if.tdata),
      .s_axis_tuser  (in_if.tuser),
      .s_axis_tlast  (in_if.tlast),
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
      .alarm_irq     (sys_if.alarm_irq),
      .status        (sys_if.status)
  );

  // Datapath registers that the design notes name for upset tests, one copy each. A flipped
  // bit stays until the register loads again, as an upset would.
  int data_site_history;
  int data_site_fft;
  int data_site_post;

  initial begin
    data_site_history = chan_upset_register("u_dut.u_pfb.history_q", (HISTORY_BEATS - 2) * BEAT_W,
                                            CHAN_UPSET_DATA);
    data_site_fft  = chan_upset_register("u_dut.u_fft.u_butterfly2.point_q", $bits(cdata_t) *
                                         POINTS_PER_CYCLE, CHAN_UPSET_DATA);
    data_site_post = chan_upset_register("u_dut.u_post.sample_s10", $bits(out_sample_t) *
                                         PORT_CHANNELS, CHAN_UPSET_DATA);
  end

  always begin
    logic [(HISTORY_BEATS-2)*BEAT_W-1:0] flipped_history;
    cdata_t [POINTS_PER_CYCLE-1:0] flipped_points;
    out_sample_t [PORT_CHANNELS-1:0] flipped_samples;
    @(chan_upset_go);
    if (chan_upset_target == data_site_history) begin
      // Just after an edge that took a beat, so the flip does not look like a history that
      // moved without one to the filter's bound checker
      @(posedge clk iff (in_if.tvalid === 1'b1 && in_if.tready === 1'b1));
      #1;
      flipped_history = u_dut.u_pfb.history_q ^ ($bits(flipped_history))'(1) << chan_upset_bit;
      force u_dut.u_pfb.history_q = flipped_history;
      @(negedge clk);
      release u_dut.u_pfb.history_q;
      chan_upset_done++;
    end else if (chan_upset_target == data_site_fft) begin
      @(posedge clk);
      #1;
      flipped_points = u_dut.u_fft.u_butterfly2.point_q ^ ($bits(flipped_points))'(1) << chan_upset_bit;
      force u_dut.u_fft.u_butterfly2.point_q = flipped_points;
      @(negedge clk);
      release u_dut.u_fft.u_butterfly2.point_q;
      chan_upset_done++;
    end else if (chan_upset_target == data_site_post) begin
      @(posedge clk);
      #1;
      flipped_samples = u_dut.u_post.sample_s10 ^ ($bits(flipped_samples))'(1) << chan_upset_bit;
      force u_dut.u_post.sample_s10 = flipped_samples;
      @(negedge clk);
      release u_dut.u_post.sample_s10;
      chan_upset_done++;
    end
  end

  elb_chan_env env;

  initial begin
    string test_name;
    bit known;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "chan_smoke";
    env = new(sys_if, in_if, out0_if, out1_if, apb_if);
    env.test_name = test_name;
    env.init();
    if (VARIANT != 2) env.fail($sformatf("bench built for variant %0d, not the channelizer", VARIANT));
    env.start();

    chan_run_test(test_name, env, known);
    if (!known) env.fail($sformatf("unknown test '%s'", test_name));
    env.report();
    if (env.failures() == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $error("%0d failures", env.failures());
    end
    $finish;
  end

endmodule

`define ELB_CHAN_UPSET_TAPS
`include "elb_chan_upset.svh"
`undef ELB_CHAN_UPSET_TAPS
