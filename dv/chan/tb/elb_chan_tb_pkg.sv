// Channelizer testbench interfaces and class package

`timescale 1ns / 1ps

interface elb_chan_sys_if (
    input logic clk
);
  logic        rst_n;
  logic        alarm_irq;
  logic [31:0] status;

  clocking cb @(posedge clk);
    default input #1step output #1;
    output rst_n;
  endclocking

  clocking mon_cb @(posedge clk);
    default input #1step;
    input rst_n, alarm_irq, status;
  endclocking
endinterface

interface elb_chan_in_if (
    input logic clk
);
  import elb_chan_pkg::*;

  logic                 tvalid;
  logic                 tready;
  logic [   BEAT_W-1:0] tdata;
  logic [IN_USER_W-1:0] tuser;
  logic                 tlast;

  clocking cb @(posedge clk);
    default input #1step output #1;
    output tvalid, tdata, tuser, tlast;
    input tready;
  endclocking

  clocking mon_cb @(posedge clk);
    default input #1step;
    input tvalid, tready, tdata, tuser, tlast;
  endclocking
endinterface

interface elb_chan_out_if (
    input logic clk
);
  import elb_chan_pkg::*;

  logic              tvalid;
  logic              tready;
  logic [BEAT_W-1:0] tdata;
  logic [DEST_W-1:0] tdest;
  logic              tuser;
  logic              tlast;

  clocking cb @(posedge clk);
    default input #1step output #1;
    output tready;
  endclocking

  clocking mon_cb @(posedge clk);
    default input #1step;
    input tvalid, tready, tdata, tdest, tuser, tlast;
  endclocking
endinterface

interface elb_chan_apb_if (
    input logic clk
);
  import elb_chan_pkg::*;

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
    input prdata, pready, pslverr;
  endclocking

  clocking mon_cb @(posedge clk);
    default input #1step;
    input psel, penable, pwrite, paddr, pwdata, pstrb, pprot, prdata, pready, pslverr;
  endclocking
endinterface

package elb_chan_tb_pkg;
  import elb_chan_pkg::*;
  import elb_chan_table_pkg::PROTO_TAPS;
  import elb_chan_table_pkg::TWIDDLE_FRAC;

  // Output beat as sent
  typedef struct packed {
    bit [BEAT_W-1:0] data;
    bit [DEST_W-1:0] dest;
    bit              user;
    bit              last;
  } elb_chan_beat_t;

  // Input beat as offered, with the idle cycles before it
  typedef struct {
    bit [BEAT_W-1:0]    data;
    bit [IN_USER_W-1:0] user;
    bit                 last;
    int unsigned        gap;
  } elb_chan_in_item_t;

  `include "elb_chan_upset.svh"
  `include "elb_chan_ref_model.svh"
  `include "elb_chan_apb_agent.svh"
  `include "elb_chan_source.svh"
  `include "elb_chan_scoreboard.svh"
  `include "elb_chan_env.svh"
  `include "elb_chan_tests.svh"

endpackage
