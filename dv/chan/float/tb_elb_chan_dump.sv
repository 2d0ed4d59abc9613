// Stream harness of the floating-point measurements: plays input beats from a file into the
// channelizer back to back, with tuser and tlast every 16 beats, and writes every output beat
`timescale 1ns / 1ps
module tb_elb_chan_dump;
  import elb_chan_pkg::*;

  localparam realtime ClockPeriod = 10.417ns;
  localparam int unsigned DrainCycles = 400;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic s_axis_tvalid;
  logic s_axis_tready;
  logic [BEAT_W-1:0] s_axis_tdata;
  logic [IN_USER_W-1:0] s_axis_tuser;
  logic s_axis_tlast;

  logic [PORTS-1:0] out_tvalid;
  logic [PORTS-1:0][BEAT_W-1:0] out_tdata;
  logic [PORTS-1:0][DEST_W-1:0] out_tdest;
  logic [PORTS-1:0] out_tuser;
  logic [PORTS-1:0] out_tlast;

  logic [APB_DATA_W-1:0] apb_prdata;
  logic apb_pready;
  logic apb_pslverr;
  logic alarm_irq;
  logic [31:0] status;

  always #(ClockPeriod / 2) clk = ~clk;

  elb_chan u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tuser (s_axis_tuser),
      .s_axis_tlast (s_axis_tlast),
      .m0_axis_tvalid(out_tvalid[0]),
      .m0_axis_tready(1'b1),
      .m0_axis_tdata (out_tdata[0]),
      .m0_axis_tdest (out_tdest[0]),
      .m0_axis_tuser (out_tuser[0]),
      .m0_axis_tlast (out_tlast[0]),
      .m1_axis_tvalid(out_tvalid[1]),
      .m1_axis_tready(1'b1),
      .m1_axis_tdata (out_tdata[1]),
      .m1_axis_tdest (out_tdest[1]),
      .m1_axis_tuser (out_tuser[1]),
      .m1_axis_tlast (out_tlast[1]),
      .apb_psel     (1'b0),
      .apb_penable  (1'b0),
      .apb_pwrite   (1'b0),
      .apb_paddr    ('0),
      .apb_pwdata   ('0),
      .apb_pstrb    ('0),
      .apb_pprot    ('0),
      .apb_prdata   (apb_prdata),
      .apb_pready   (apb_pready),
      .apb_pslverr  (apb_pslverr),
      .alarm_irq    (alarm_irq),
      .status       (status)
  );

  // Output beats
  int dump_file;
  always @(posedge clk) begin
    for (int port = 0; port < PORTS; port++) begin
      if (rst_n && out_tvalid[port]) begin
        $fdisplay(dump_file, "%0d %0d %0d %0d %h", port, out_tdest[port], out_tuser[port],
                  out_tlast[port], out_tdata[port]);
      end
    end
  end

  initial begin
    string stimulus_name;
    string dump_name;
    int stimulus_file;
    int beats;
    logic [BEAT_W-1:0] beat;

    if (!$value$plusargs("stimulus=%s", stimulus_name) || !$value$plusargs("dump=%s", dump_name)) begin
      $fatal(1, "usage: +stimulus=FILE +dump=FILE");
    end
    stimulus_file = $fopen(stimulus_name, "r");
    dump_file = $fopen(dump_name, "w");
    if (stimulus_file == 0 || dump_file == 0) $fatal(1, "cannot open the stimulus or the dump file");

    s_axis_tvalid = 1'b0;
    s_axis_tdata  = '0;
    s_axis_tuser  = '0;
    s_axis_tlast  = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);

    // Beats back to back, a block of 16 from the first
    beats = 0;
    while ($fscanf(stimulus_file, "%h", beat) == 1) begin
      s_axis_tvalid <= 1'b1;
      s_axis_tdata  <= beat;
      s_axis_tuser  <= {1'b0, beats % 16 == 0};
      s_axis_tlast  <= beats % 16 == 15;
      @(posedge clk);
      while (!s_axis_tready) @(posedge clk);
      beats++;
    end
    s_axis_tvalid <= 1'b0;
    repeat (DrainCycles) @(posedge clk);

    $fclose(stimulus_file);
    $fclose(dump_file);
    $display("dump: %0d beats in, status 0x%08h", beats, status);
    $finish;
  end

endmodule
