`timescale 1ns / 1ps
/* verilator lint_off DECLFILENAME */
// The testbench classes drive and read these signals through virtual interfaces.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
`include "kd_defs.vh"

interface kd_time_if (
    input logic clk
);
  logic                   rst_n;
  logic                   tick;
  logic                   load;
  logic [`KD_TIME_W-1:0]  load_time;
  logic [`KD_TIME_W-1:0]  now;  // mirror of the block's local time
  longint unsigned        cycle;
  int unsigned            post_reset;  // clocks since the first sample of rst_n high
  logic                   irq;
endinterface

interface kd_axil_if (
    input logic clk
);
  logic                    awvalid;
  logic                    awready;
  logic [`KD_AXIL_AW-1:0]  awaddr;
  logic [             2:0] awprot;
  logic                    wvalid;
  logic                    wready;
  logic [`KD_AXIL_DW-1:0]  wdata;
  logic [             3:0] wstrb;
  logic                    bvalid;
  logic                    bready;
  logic [             1:0] bresp;
  logic                    arvalid;
  logic                    arready;
  logic [`KD_AXIL_AW-1:0]  araddr;
  logic [             2:0] arprot;
  logic                    rvalid;
  logic                    rready;
  logic [`KD_AXIL_DW-1:0]  rdata;
  logic [             1:0] rresp;
endinterface

interface kd_stream_if (
    input logic clk
);
  logic                  tvalid;
  logic                  tready;
  logic [`KD_REC_W-1:0]  tdata;
  logic                  tlast;  // m_map only
endinterface
