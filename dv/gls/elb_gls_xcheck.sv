// Known control outputs from reset on. The netlist starts from unknown values. Once both resets
// have been asserted (low), every control output must be 0 or 1 at each falling edge of either
// clock, while the resets are held and after they are released, to the end of the run. The
// run ends with one summary line; a run that never saw a sample in reset or after it fails too.
// So does a run in which no output was unknown at 0.5 ps, before the bench asserts the resets
// at 1 ps: that run did not start from unknown values.

`timescale 1ns / 100fs

module elb_gls_xcheck
  import elb_pkg::*;
(
    input logic        adc_clk,
    input logic        adc_rst_n,
    input logic        sys_clk,
    input logic        sys_rst_n,
    input logic        axis_tvalid,
    input logic [AXIS_USER_W-1:0] axis_tuser,
    input logic        axis_tlast,
    input logic        apb_pready,
    input logic        apb_pslverr,
    input logic        alarm_irq,
    input logic [31:0] status,
    input logic [APB_DATA_W-1:0] apb_prdata,
    input logic [BEAT_W-1:0] axis_tdata
);

  localparam int unsigned REPORT_MAX = 20;

  bit armed = 1'b0;
  bit released = 1'b0;
  int unsigned samples_in_reset = 0;
  int unsigned samples_after = 0;
  int unsigned unknown = 0;
  int unsigned unknown_at_start = 0;
  bit start_sampled = 1'b0;

  initial begin
    #0.0005;
    unknown_at_start = $countbits({axis_tvalid, axis_tuser, axis_tlast, apb_pready, apb_pslverr,
                                   alarm_irq, status, apb_prdata, axis_tdata}, 1'bx, 1'bz);
    start_sampled = 1'b1;
  end

  // Armed at the first time both resets are low
  always @(adc_rst_n or sys_rst_n) begin
    if (adc_rst_n === 1'b0 && sys_rst_n === 1'b0) armed = 1'b1;
    if (armed && adc_rst_n === 1'b1 && sys_rst_n === 1'b1) released = 1'b1;
  end

  task automatic sample(string clock_name);
    string bad;
    if (!armed) return;
    bad = "";
    if ($isunknown(axis_tvalid)) bad = {bad, " axis_tvalid"};
    if ($isunknown(axis_tuser)) bad = {bad, " axis_tuser"};
    if ($isunknown(axis_tlast)) bad = {bad, " axis_tlast"};
    if ($isunknown(apb_pready)) bad = {bad, " apb_pready"};
    if ($isunknown(apb_pslverr)) bad = {bad, " apb_pslverr"};
    if ($isunknown(alarm_irq)) bad = {bad, " alarm_irq"};
    if ($isunknown(status)) bad = {bad, $sformatf(" status=%b", status)};
    if (released) samples_after++;
    else samples_in_reset++;
    if (bad != "") begin
      unknown++;
      if (unknown <= REPORT_MAX) begin
        $error("gls x-check: unknown at %s falling edge %s reset:%s", clock_name,
               released ? "after" : "in", bad);
      end
    end
  endtask

  always @(negedge sys_clk) sample("sys_clk");
  always @(negedge adc_clk) sample("adc_clk");

  final begin
    $display("gls x-check: %0d output bits unknown at the start", unknown_at_start);
    $display("gls x-check: %0d samples in reset, %0d after, %0d with an unknown control output",
             samples_in_reset, samples_after, unknown);
    if (!start_sampled || unknown_at_start == 0) begin
      $error("gls x-check: the run did not start from unknown values");
    end else if (samples_in_reset == 0 || samples_after == 0) begin
      $error("gls x-check: no sample %s reset", samples_in_reset == 0 ? "in" : "after");
    end else if (unknown == 0) begin
      $display("gls x-check: passed");
    end
  end

endmodule
