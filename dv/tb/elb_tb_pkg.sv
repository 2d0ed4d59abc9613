// Testbench interfaces and class package

`timescale 1ns / 1ps

interface elb_adc_if (
    input logic clk
);
  import elb_pkg::*;

  logic                                 rst_n;
  logic            [LANES*SAMPLE_W-1:0] sample;
  logic            [         LANES-1:0] over_range;
  logic                                 frame_sync;

  // Beat numbering: the beat sampled on rising edge n has number n, counted from 0
  longint unsigned                      edge_count = 0;

  always @(posedge clk) edge_count <= edge_count + 1;

  clocking mon_cb @(posedge clk);
    default input #1step;
    input rst_n, sample, over_range, frame_sync, edge_count;
  endclocking
endinterface

interface elb_sys_if (
    input logic clk
);
  logic        rst_n;
  logic        alarm_irq;
  logic [31:0] status;

  clocking mon_cb @(posedge clk);
    default input #1step;
    input rst_n, alarm_irq, status;
  endclocking
endinterface

interface elb_apb_if (
    input logic clk,
    input logic rst_n
);
  import elb_pkg::*;

  logic                  psel;
  logic                  penable;
  logic                  pwrite;
  logic [APB_ADDR_W-1:0] paddr;
  logic [APB_DATA_W-1:0] pwdata;
  logic [           3:0] pstrb;
  logic [           2:0] pprot;
  logic [APB_DATA_W-1:0] prdata;
  logic                  pready;
  logic                  pslverr;

  clocking cb @(posedge clk);
    default input #1step output #1;
    output psel, penable, pwrite, paddr, pwdata, pstrb, pprot;
    input prdata, pready, pslverr, rst_n;
  endclocking

  clocking mon_cb @(posedge clk);
    default input #1step;
    input psel, penable, pwrite, paddr, pwdata, pstrb, pprot, prdata, pready, pslverr, rst_n;
  endclocking
endinterface

interface elb_axis_if (
    input logic clk,
    input logic rst_n
);
  import elb_pkg::*;

  logic                   tvalid;
  logic                   tready;
  logic [     BEAT_W-1:0] tdata;
  logic [AXIS_USER_W-1:0] tuser;
  logic                   tlast;

  clocking mon_cb @(posedge clk);
    default input #1step;
    input tvalid, tready, tdata, tuser, tlast, rst_n;
  endclocking
endinterface

// RAM write port seen from the testbench, for the latency check
interface elb_probe_if (
    input logic clk
);
  import elb_pkg::*;

  logic                               ram_wr_en;
  logic            [      BEAT_W-1:0] ram_wr_data;
  longint unsigned                    edge_count;
  // Granted store write of each edge: valid, word index, 32-bit value, writer
  logic                               store_write_valid;
  logic            [STORE_ADDR_W-1:0] store_write_index;
  logic            [STORE_DATA_W-1:0] store_write_data;
  logic            [             1:0] store_write_source;
  // Monitor gate and events
  logic                               mon_gate;
  logic            [  MON_EVENTS-1:0] mon_events;

  clocking mon_cb @(posedge clk);
    default input #1step;
    input ram_wr_en, ram_wr_data, edge_count;
    input store_write_valid, store_write_index, store_write_data, store_write_source;
    input mon_gate, mon_events;
  endclocking
endinterface

package elb_tb_pkg;
  import elb_pkg::*;

  // tuser[0] starts a block, tuser[1] marks the first block after a break in the sample sequence
  localparam int unsigned TB_TUSER_W = AXIS_USER_W;
  localparam int unsigned TB_TUSER_START = 0;
  localparam int unsigned TB_TUSER_BREAK = 1;

  // Converter beat as presented at the port
  typedef struct packed {
    bit [LANES-1:0][SAMPLE_W-1:0] sample;
    bit [LANES-1:0]                       over_range;
    bit                                   frame_sync;
    bit                                   in_reset;
  } tb_beat_t;

  // Full-precision coefficient words of one set
  typedef struct packed {
    bit [SUBADCS-1:0][GAIN_W-1:0]   gain;
    bit [SUBADCS-1:0][OFFSET_W-1:0] offset;
    bit [SUBADCS-1:0][SKEW_W-1:0]   skew;
  } tb_coef_t;

  typedef bit [BEAT_W-1:0] tb_out_beat_t;

  // One block the framing rules expect on the stream
  typedef struct {
    longint unsigned first_beat;
    int unsigned     length;
    bit              may_drop;
    bit              may_truncate;
  } tb_block_expect_t;

  // Landing delay of a converter-side write, by phase of the two clocks. They run at 5:6, so a
  // write started just after converter edge n lands a number of edges later that depends on
  // n mod 5, and the tests update the table as the phase drifts.
  typedef int lms_tb_delays_t[5];

  // Two's complement field of the given width as a signed number
  function automatic longint sign_extend(longint unsigned value, int unsigned width);
    longint unsigned mask;
    mask = (longint'(1) << width) - 1;
    value &= mask;
    return value[width-1] ? longint'(value) - longint'(mask) - 1 : longint'(value);
  endfunction

  `include "elb_tb_cfg.svh"
  `include "elb_conv_model.svh"
  `include "elb_ref_model.svh"
  `include "elb_frame_model.svh"
  `include "elb_axis_monitor.svh"
  `include "elb_scoreboard.svh"
  `include "elb_apb_agent.svh"
  `include "elb_reg_model.svh"
  `include "elb_mon_model.svh"
  `include "elb_lms_model.svh"
  `include "elb_env.svh"
  `include "tests_datapath.svh"
  `include "tests_stream.svh"
  `include "tests_reset.svh"
  `include "tests_upset.svh"
  `include "tests_regs.svh"
  `include "tests_lms.svh"
  `include "tests_health.svh"
  `include "tests_scrub.svh"
  `include "tests_perf.svh"

endpackage
