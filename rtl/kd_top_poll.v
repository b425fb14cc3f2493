// Kaltern-DBA polling build: REPORT intake to interleaved GATE records for one 10G-EPON port.
`include "kd_defs.vh"

module kd_top_poll #(
    parameter NLINK = `KD_NLINK,
    parameter NONU = `KD_NONU,
    parameter GQ_DEPTH = 32
) (
    input wire clk,
    input wire rst_n,

    // MPCP TIMEBASE
    input wire                  mpcp_tick,
    input wire                  mpcp_load,
    input wire [`KD_TIME_W-1:0] mpcp_load_time,

    // AXI4-LITE
    input  wire                   s_axil_awvalid,
    output wire                   s_axil_awready,
    input  wire [`KD_AXIL_AW-1:0] s_axil_awaddr,
    input  wire [            2:0] s_axil_awprot,
    input  wire                   s_axil_wvalid,
    output wire                   s_axil_wready,
    input  wire [`KD_AXIL_DW-1:0] s_axil_wdata,
    input  wire [            3:0] s_axil_wstrb,
    output wire                   s_axil_bvalid,
    input  wire                   s_axil_bready,
    output wire [            1:0] s_axil_bresp,
    input  wire                   s_axil_arvalid,
    output wire                   s_axil_arready,
    input  wire [`KD_AXIL_AW-1:0] s_axil_araddr,
    input  wire [            2:0] s_axil_arprot,
    output wire                   s_axil_rvalid,
    input  wire                   s_axil_rready,
    output wire [`KD_AXIL_DW-1:0] s_axil_rdata,
    output wire [            1:0] s_axil_rresp,

    // REPORT RECORDS
    input  wire                 s_rpt_tvalid,
    output wire                 s_rpt_tready,
    input  wire [`KD_REC_W-1:0] s_rpt_tdata,

    // BURST EVENTS
    input  wire                 s_burst_tvalid,
    output wire                 s_burst_tready,
    input  wire [`KD_REC_W-1:0] s_burst_tdata,

    // GATE RECORDS
    output wire                 m_gate_tvalid,
    input  wire                 m_gate_tready,
    output wire [`KD_REC_W-1:0] m_gate_tdata,

    output wire irq
);

  // LAST-STAGE CONTEXT
  wire [ `KD_TIME_W-1:0] now;
  wire [       NONU-1:0] blocked_vec;
  wire                   tl_restart;

  // GATE QUEUE
  wire                   qg_valid;
  wire                   qg_ready;
  wire [   `KD_QG_W-1:0] qg_data;
  wire                   cx_valid;
  wire [   `KD_CX_W-1:0] cx_data;
  wire                   pr_valid;
  wire [   `KD_PR_W-1:0] pr_data;
  wire [   `KD_NCNT-1:0] cnt_inc_gq;
  wire                   irq_deadline;

  // FRAMED-BUILD OUTPUTS
  // The core drives these in both builds, and only the framed build reads them.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`KD_EPOCH_W-1:0] epoch;
  wire                   ctrl_enable;
  wire [  `KD_GP_VW-1:0] gp_bank0;
  wire [  `KD_GP_VW-1:0] gp_bank1;
  wire [  `KD_GP_VW-1:0] gp_shadow;
  wire                   commit_swap;
  wire                   mq_valid;
  wire [   `KD_MQ_W-1:0] mq_data;
  wire                   close_hold;
  wire [ `KD_TIME_W-1:0] wr_frame;
  /* verilator lint_on UNUSEDSIGNAL */

  // SHARED UNITS
  kd_core #(
      .NLINK (NLINK),
      .NONU  (NONU),
      .FRAMED(0)
  ) u_core (
      .clk           (clk),
      .rst_n         (rst_n),
      .mpcp_tick     (mpcp_tick),
      .mpcp_load     (mpcp_load),
      .mpcp_load_time(mpcp_load_time),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (s_axil_arprot),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_rpt_tvalid  (s_rpt_tvalid),
      .s_rpt_tready  (s_rpt_tready),
      .s_rpt_tdata   (s_rpt_tdata),
      .s_burst_tvalid(s_burst_tvalid),
      .s_burst_tready(s_burst_tready),
      .s_burst_tdata (s_burst_tdata),
      .irq           (irq),
      .now           (now),
      .epoch         (epoch),
      .ctrl_enable   (ctrl_enable),
      .gp_bank0      (gp_bank0),
      .gp_bank1      (gp_bank1),
      .gp_shadow     (gp_shadow),
      .commit_swap   (commit_swap),
      .blocked_vec   (blocked_vec),
      .tl_restart    (tl_restart),
      .m_gq_valid    (qg_valid),
      .m_gq_ready    (qg_ready),
      .m_gq_data     (qg_data),
      .cx_valid      (cx_valid),
      .cx_data       (cx_data),
      .m_mq_valid    (mq_valid),
      .m_mq_ready    (1'b0),
      .m_mq_data     (mq_data),
      .msg_room      (1'b1),
      .ft_run        (1'b0),
      .ft            ({`KD_FT_W{1'b0}}),
      .close_hold    (close_hold),
      .wr_frame      (wr_frame),
      .pr_valid      (pr_valid),
      .pr_data       (pr_data),
      .cnt_inc_last  (cnt_inc_gq),
      .irq_deadline  (irq_deadline)
  );

  // GATE QUEUE
  kd_gq #(
      .DEPTH(GQ_DEPTH),
      .NONU (NONU)
  ) u_gq (
      .clk          (clk),
      .rst_n        (rst_n),
      .now          (now),
      .flush        (tl_restart),
      .blocked_vec  (blocked_vec),
      .s_gq_valid   (qg_valid),
      .s_gq_ready   (qg_ready),
      .s_gq_data    (qg_data),
      .m_gate_tvalid(m_gate_tvalid),
      .m_gate_tready(m_gate_tready),
      .m_gate_tdata (m_gate_tdata),
      .cx_valid     (cx_valid),
      .cx_data      (cx_data),
      .pr_valid     (pr_valid),
      .pr_data      (pr_data),
      .irq_deadline (irq_deadline),
      .cnt_inc      (cnt_inc_gq)
  );

endmodule
