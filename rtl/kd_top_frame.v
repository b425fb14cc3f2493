// Kaltern-DBA framed build: REPORT intake to one bandwidth map per frame for one 10G-EPON port.
`include "kd_defs.vh"

module kd_top_frame #(
    parameter NLINK = `KD_NLINK,
    parameter NONU  = `KD_NONU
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

    // BANDWIDTH MAPS
    output wire                 m_map_tvalid,
    input  wire                 m_map_tready,
    output wire [`KD_REC_W-1:0] m_map_tdata,
    output wire                 m_map_tlast,

    output wire irq
);

  // LAST-STAGE CONTEXT
  wire [ `KD_TIME_W-1:0] now;
  wire [`KD_EPOCH_W-1:0] epoch;
  wire                   ctrl_enable;
  wire [  `KD_GP_VW-1:0] gp_bank0;
  wire [  `KD_GP_VW-1:0] gp_bank1;
  wire [  `KD_GP_VW-1:0] gp_shadow;
  wire                   commit_swap;
  wire                   tl_restart;

  // MAP QUEUE
  wire                   mq_valid;
  wire                   mq_ready;
  wire [   `KD_MQ_W-1:0] mq_data;
  wire                   msg_room;
  wire                   pr_valid;
  wire [   `KD_PR_W-1:0] pr_data;
  wire [   `KD_NCNT-1:0] cnt_inc_map;
  wire                   irq_deadline;

  // FRAMES
  wire                   ft_run;
  wire [   `KD_FT_W-1:0] ft;
  wire                   close_hold;
  wire                   close_valid;
  wire                   close_ready;
  wire [   `KD_FT_W-1:0] close_data;
  wire [ `KD_TIME_W-1:0] wr_frame;

  // POLLING-BUILD OUTPUTS
  // This build has no GATE queue, so the outputs that feed one go unread. The checker of this
  // top asserts that the queue output stays idle.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [       NONU-1:0] blocked_vec;
  wire                   qg_valid;
  wire [   `KD_QG_W-1:0] qg_data;
  /* verilator lint_on UNUSEDSIGNAL */

  // SHARED UNITS
  kd_core #(
      .NLINK (NLINK),
      .NONU  (NONU),
      .FRAMED(1)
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
      .m_gq_ready    (1'b0),
      .m_gq_data     (qg_data),
      .cx_valid      (1'b0),
      .cx_data       ({`KD_CX_W{1'b0}}),
      .m_mq_valid    (mq_valid),
      .m_mq_ready    (mq_ready),
      .m_mq_data     (mq_data),
      .msg_room      (msg_room),
      .ft_run        (ft_run),
      .ft            (ft),
      .close_hold    (close_hold),
      .wr_frame      (wr_frame),
      .pr_valid      (pr_valid),
      .pr_data       (pr_data),
      .cnt_inc_last  (cnt_inc_map),
      .irq_deadline  (irq_deadline)
  );

  // FRAME TIMER
  kd_frame u_frame (
      .clk        (clk),
      .rst_n      (rst_n),
      .now        (now),
      .ctrl_enable(ctrl_enable),
      .restart    (tl_restart),
      .epoch      (epoch),
      .gp_bank0   (gp_bank0),
      .gp_bank1   (gp_bank1),
      .gp_shadow  (gp_shadow),
      .commit_swap(commit_swap),
      .close_hold (close_hold),
      .close_ready(close_ready),
      .wr_frame   (wr_frame),
      .ft_run     (ft_run),
      .ft         (ft),
      .close_valid(close_valid),
      .close_data (close_data)
  );

  // MAP BUILDER
  kd_map #(
      .STORE    (`KD_MAP_STORE),
      .MSG_DEPTH(`KD_MAP_MSG_DEPTH),
      .CLOSE_Q  (`KD_MAP_CLOSE_Q)
  ) u_map (
      .clk         (clk),
      .rst_n       (rst_n),
      .now         (now),
      .flush       (tl_restart),
      .epoch       (epoch),
      .gp_bank0    (gp_bank0),
      .gp_bank1    (gp_bank1),
      .close_valid (close_valid),
      .close_data  (close_data),
      .close_ready (close_ready),
      .s_mq_valid  (mq_valid),
      .s_mq_ready  (mq_ready),
      .s_mq_data   (mq_data),
      .msg_room    (msg_room),
      .m_map_tvalid(m_map_tvalid),
      .m_map_tready(m_map_tready),
      .m_map_tdata (m_map_tdata),
      .m_map_tlast (m_map_tlast),
      .pr_valid    (pr_valid),
      .pr_data     (pr_data),
      .irq_deadline(irq_deadline),
      .cnt_inc     (cnt_inc_map)
  );

endmodule
