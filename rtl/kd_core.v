// Every unit of both builds up to the last stage, with the last-stage buses as ports.
`include "kd_defs.vh"

module kd_core #(
    parameter NLINK  = `KD_NLINK,
    parameter NONU   = `KD_NONU,
    parameter FRAMED = 0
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

    output wire irq,

    // LAST-STAGE CONTEXT
    output wire [ `KD_TIME_W-1:0] now,
    output wire [`KD_EPOCH_W-1:0] epoch,
    output wire                   ctrl_enable,
    output wire [  `KD_GP_VW-1:0] gp_bank0,
    output wire [  `KD_GP_VW-1:0] gp_bank1,
    output wire [  `KD_GP_VW-1:0] gp_shadow,
    output wire                   commit_swap,
    output wire [       NONU-1:0] blocked_vec,
    output wire                   tl_restart,

    // GATE QUEUE
    output wire                m_gq_valid,
    input  wire                m_gq_ready,
    output wire [`KD_QG_W-1:0] m_gq_data,
    input  wire                cx_valid,
    input  wire [`KD_CX_W-1:0] cx_data,

    // MAP QUEUE AND FRAMES
    output wire                  m_mq_valid,
    input  wire                  m_mq_ready,
    output wire [  `KD_MQ_W-1:0] m_mq_data,
    input  wire                  msg_room,
    input  wire                  ft_run,
    input  wire [  `KD_FT_W-1:0] ft,
    output wire                  close_hold,
    output wire [`KD_TIME_W-1:0] wr_frame,

    // LAST-STAGE OUTPUTS
    input wire                pr_valid,
    input wire [`KD_PR_W-1:0] pr_data,
    input wire [`KD_NCNT-1:0] cnt_inc_last,
    input wire                irq_deadline
);

  // SHARED STATE
  wire [    NLINK*`KD_ST_W-1:0] st_vec;
  wire [             NLINK-1:0] active_vec;
  wire [             NLINK-1:0] await_vec;
  wire [             NLINK-1:0] busy_vec;
  wire [NLINK*`KD_SERIAL_W-1:0] serial_vec;
  wire [             NLINK-1:0] lc_dirty_vec;
  wire [             NLINK-1:0] lc_bank_vec;
  wire [             NLINK-1:0] en_shadow_vec;
  wire [             NLINK-1:0] pending_vec;
  wire [   NLINK*`KD_ONU_W-1:0] onu_vec;

  wire [          `KD_NCNT-1:0] cnt_inc_rpt;
  wire [          `KD_NCNT-1:0] cnt_inc_tl;
  wire [          `KD_NCNT-1:0] cnt_inc_cfg;
  wire [          `KD_NCNT-1:0] cnt_inc_disc;
  wire [          `KD_NCNT-1:0] cnt_inc_bmon;
  wire [          `KD_NCNT-1:0] cnt_inc;
  wire [         `KD_IRQ_W-1:0] irq_set;

  // EVENTS
  wire [       `KD_EV_NSRC-1:0] evt_valid;
  wire [       `KD_EV_NSRC-1:0] evt_ready;
  wire [    `KD_EV_NSRC*32-1:0] evt_data;

  // COMMIT
  wire                          commit_sw;
  wire                          commit_req;
  wire                          commit_hold;
  wire                          rederive_busy;
  wire [             NLINK-1:0] rekey_vec;
  wire [         `KD_GP_VW-1:0] gp_active = epoch[0] ? gp_bank1 : gp_bank0;
  wire                          commit_release;
  wire                          cfg_pending;
  wire                          cfg_busy;
  wire                          cfg_error;
  wire [          `KD_CE_W-1:0] cfg_cause;
  wire                          cfg_done;
  wire                          cfg_fail;
  wire                          old_inflight;
  wire                          dsc_swap_defer;
  wire                          rq_start_valid;
  wire [       `KD_EPOCH_W-1:0] rq_start_epoch;
  wire                          rq_end_valid;
  wire [       `KD_EPOCH_W-1:0] rq_end_epoch;
  wire                          sync_end_valid;
  wire [       `KD_EPOCH_W-1:0] sync_end_epoch;

  // MAIN PATH
  wire                          req_valid;
  wire                          req_ready;
  wire [          `KD_RQ_W-1:0] req_data;
  wire                          grant_valid;
  wire                          grant_ready;
  wire [          `KD_GR_W-1:0] grant_data;
  wire                          dgrant_valid;
  wire                          dgrant_ready;
  wire [          `KD_GR_W-1:0] dgrant_data;
  wire                          fair_op_valid;
  wire                          fair_op_ready;
  wire [          `KD_FO_W-1:0] fair_op_data;
  wire                          fair_lv_valid;
  wire                          fair_lv_ready;
  wire [          `KD_FL_W-1:0] fair_lv_data;
  wire                          pw_valid;
  wire                          pw_ready;
  wire                          pw_take;
  wire [          `KD_PW_W-1:0] pw_data;
  wire [         `KD_RTT_W-1:0] pw_rtt_max;
  wire                          rc_valid;
  wire [          `KD_CX_W-1:0] rc_data;
  wire                          lw_valid;
  wire [          `KD_PW_W-1:0] lw_data;

  // RE-POLLS
  wire                          rp_start_valid;
  wire [        `KD_LINK_W-1:0] rp_start_link;
  wire                          rp_start_all;
  wire                          rp_retire_valid;
  wire [        `KD_LINK_W-1:0] rp_retire_link;
  wire [      `KD_SERIAL_W-1:0] rp_retire_serial;

  // REGISTRATION RECORDS
  wire                          drec_valid;
  wire                          drec_ready;
  wire [         `KD_REC_W-1:0] drec_data;
  wire                          regf_valid;
  wire [                  95:0] regf_data;

  // DRAIN AND UNBLOCK
  wire                          drain_valid;
  wire                          drain_ready;
  wire [        `KD_LINK_W-1:0] drain_link;
  wire                          unblock_valid;
  wire [         `KD_ONU_W-1:0] unblock_onu;
  wire                          ctx_unblock_valid;
  wire [         `KD_ONU_W-1:0] ctx_unblock_onu;
  wire                          block_valid;
  wire [         `KD_ONU_W-1:0] block_onu;

  // CONTEXT PORTS, kd_rpt
  wire                          rd_lc_valid;
  wire [        `KD_LINK_W-1:0] rd_lc_link;
  wire                          rd_lc_old;
  wire [          `KD_LC_W-1:0] rd_lc_data;
  wire                          rd_op_valid;
  wire [         `KD_ONU_W-1:0] rd_op_onu;
  wire                          rd_op_old;
  wire [          `KD_OP_W-1:0] rd_op_data;
  wire                          rd_ld_valid;
  wire [        `KD_LINK_W-1:0] rd_ld_link;
  wire [          `KD_LD_W-1:0] rd_ld_data;
  wire                          wr_ld_valid;
  wire [        `KD_LINK_W-1:0] wr_ld_link;
  wire [          `KD_LD_W-1:0] wr_ld_data;
  wire                          rd_lw_valid;
  wire [        `KD_LINK_W-1:0] rd_lw_link;
  wire [          `KD_LW_W-1:0] rd_lw_data;
  wire                          ld_quiet;
  wire                          ld_aux_wait;
  wire                          ld_aux_valid;
  wire [        `KD_LINK_W-1:0] ld_aux_link;
  wire [          `KD_LD_W-1:0] ld_aux_data;
  wire                          tk_accept_valid;
  wire [        `KD_LINK_W-1:0] tk_accept_link;
  wire                          tk_accept_drain;

  // STATE WRITES
  wire                          rpt_st_valid;
  wire [        `KD_LINK_W-1:0] rpt_st_link;
  wire [          `KD_ST_W-1:0] rpt_st_from;
  wire [          `KD_ST_W-1:0] rpt_st_to;
  wire                          dsc_st_valid;
  wire [        `KD_LINK_W-1:0] dsc_st_link;
  wire [          `KD_ST_W-1:0] dsc_st_from;
  wire [          `KD_ST_W-1:0] dsc_st_to;
  wire                          cfg_st_valid;
  wire [        `KD_LINK_W-1:0] cfg_st_link;
  wire [          `KD_ST_W-1:0] cfg_st_from;
  wire [          `KD_ST_W-1:0] cfg_st_to;
  wire                          bmn_st_valid;
  wire [        `KD_LINK_W-1:0] bmn_st_link;
  wire [          `KD_ST_W-1:0] bmn_st_from;
  wire [          `KD_ST_W-1:0] bmn_st_to;
  wire                          bmn_st_taken;

  // BURST MONITOR SIDE OUTPUTS
  wire                          disc_coll;
  wire                          irq_bmon_quarantine;
  wire                          irq_rpt_quarantine;

  // STATISTICS
  wire                          cnt_clear;
  wire                          us_valid;
  wire [          `KD_US_W-1:0] us_data;
  wire                          cyc_open;
  wire                          snap_valid;
  wire [        `KD_LINK_W-1:0] snap_link;
  wire                          snap_clear;
  wire                          snap_done;
  wire [        `KD_STAT_W-1:0] snap_data;
  wire [        `KD_TIME_W-1:0] util_interval;
  wire                          util_write;
  wire [        `KD_TIME_W-1:0] cycle_last;
  wire [        `KD_TIME_W-1:0] cycle_min;
  wire [        `KD_TIME_W-1:0] cycle_max;
  wire [         `KD_CNT_W-1:0] cycle_count;
  wire [         `KD_CNT_W-1:0] util_granted;
  wire [         `KD_CNT_W-1:0] util_used;
  wire [         `KD_CNT_W-1:0] util_seq;

  // BUILD SELECTS
  wire                          ctx_pw_valid;
  wire [          `KD_PW_W-1:0] ctx_pw_data;
  wire                          bmon_rc_valid;
  wire [          `KD_CX_W-1:0] bmon_rc_data;

  // AUXILIARY CONTEXT ACCESS
  wire                          reg_aux_valid;
  wire                          reg_aux_ready;
  wire [         `KD_TGT_W-1:0] reg_aux_tgt;
  wire                          reg_aux_write;
  wire                          reg_aux_active;
  wire [        `KD_LINK_W-1:0] reg_aux_index;
  wire [        `KD_AUX_DW-1:0] reg_aux_wdata;
  wire                          reg_aux_rvalid;
  wire [        `KD_AUX_DW-1:0] reg_aux_rdata;
  wire                          cfg_aux_valid;
  wire                          cfg_aux_ready;
  wire [         `KD_TGT_W-1:0] cfg_aux_tgt;
  wire                          cfg_aux_write;
  wire                          cfg_aux_active;
  wire [        `KD_LINK_W-1:0] cfg_aux_index;
  wire [        `KD_AUX_DW-1:0] cfg_aux_wdata;
  wire                          cfg_aux_rvalid;
  wire [        `KD_AUX_DW-1:0] cfg_aux_rdata;
  wire                          dsc_aux_valid;
  wire                          dsc_aux_ready;
  wire [         `KD_TGT_W-1:0] dsc_aux_tgt;
  wire                          dsc_aux_write;
  wire                          dsc_aux_active;
  wire [        `KD_LINK_W-1:0] dsc_aux_index;
  wire [        `KD_AUX_DW-1:0] dsc_aux_wdata;
  wire                          dsc_aux_rvalid;
  wire [        `KD_AUX_DW-1:0] dsc_aux_rdata;

  assign cnt_inc = cnt_inc_rpt | cnt_inc_tl | cnt_inc_last | cnt_inc_cfg | cnt_inc_disc | cnt_inc_bmon;

  // BUILD SELECTS
  // In the framed build the context store takes the link window, which spans every part of a
  // split window, and the burst monitor sees no reclaim because the timeline never sends one.
  assign ctx_pw_valid = (FRAMED != 0) ? lw_valid : pw_take;
  assign ctx_pw_data = (FRAMED != 0) ? lw_data : pw_data;
  assign bmon_rc_valid = (FRAMED != 0) ? 1'b0 : rc_valid;
  assign bmon_rc_data = (FRAMED != 0) ? {`KD_CX_W{1'b0}} : rc_data;

  // REGISTER FILE
  kd_reg #(
      .NLINK (NLINK),
      .NONU  (NONU),
      .FRAMED(FRAMED)
  ) u_reg (
      .clk           (clk),
      .rst_n         (rst_n),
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
      .irq           (irq),
      .epoch         (epoch),
      .ctrl_enable   (ctrl_enable),
      .cnt_clear     (cnt_clear),
      .gp_shadow     (gp_shadow),
      .gp_bank0      (gp_bank0),
      .gp_bank1      (gp_bank1),
      .commit_sw     (commit_sw),
      .commit_swap   (commit_swap),
      .cfg_pending   (cfg_pending),
      .cfg_busy      (cfg_busy),
      .cfg_error     (cfg_error),
      .cfg_cause     (cfg_cause),
      .st_vec        (st_vec),
      .await_vec     (await_vec),
      .busy_vec      (busy_vec),
      .serial_vec    (serial_vec),
      .lc_dirty_vec  (lc_dirty_vec),
      .lc_bank_vec   (lc_bank_vec),
      .blocked_vec   (blocked_vec),
      .unblock_valid (unblock_valid),
      .unblock_onu   (unblock_onu),
      .aux_valid     (reg_aux_valid),
      .aux_ready     (reg_aux_ready),
      .aux_tgt       (reg_aux_tgt),
      .aux_write     (reg_aux_write),
      .aux_active    (reg_aux_active),
      .aux_index     (reg_aux_index),
      .aux_wdata     (reg_aux_wdata),
      .aux_rvalid    (reg_aux_rvalid),
      .aux_rdata     (reg_aux_rdata),
      .evt_valid     (evt_valid),
      .evt_ready     (evt_ready),
      .evt_data      (evt_data),
      .regf_valid    (regf_valid),
      .regf_data     (regf_data),
      .cnt_inc       (cnt_inc),
      .irq_set       (irq_set),
      .snap_valid    (snap_valid),
      .snap_link     (snap_link),
      .snap_clear    (snap_clear),
      .snap_done     (snap_done),
      .snap_data     (snap_data),
      .util_interval (util_interval),
      .util_write    (util_write),
      .cycle_last    (cycle_last),
      .cycle_min     (cycle_min),
      .cycle_max     (cycle_max),
      .cycle_count   (cycle_count),
      .util_granted  (util_granted),
      .util_used     (util_used),
      .util_seq      (util_seq),
      .frame_number  (ft[`KD_FT_NUMBER]),
      .frame_start   (ft[`KD_FT_START])
  );

  // CONTEXT STORE
  kd_ctx #(
      .NLINK(NLINK),
      .NONU (NONU)
  ) u_ctx (
      .clk            (clk),
      .rst_n          (rst_n),
      .epoch          (epoch),
      .old_inflight   (old_inflight),
      .commit_swap    (commit_swap),
      .st_vec         (st_vec),
      .active_vec     (active_vec),
      .await_vec      (await_vec),
      .busy_vec       (busy_vec),
      .serial_vec     (serial_vec),
      .blocked_vec    (blocked_vec),
      .lc_dirty_vec   (lc_dirty_vec),
      .lc_bank_vec    (lc_bank_vec),
      .en_shadow_vec  (en_shadow_vec),
      .onu_vec        (onu_vec),
      .rd_lc_valid    (rd_lc_valid),
      .rd_lc_link     (rd_lc_link),
      .rd_lc_old      (rd_lc_old),
      .rd_lc_data     (rd_lc_data),
      .rd_op_valid    (rd_op_valid),
      .rd_op_onu      (rd_op_onu),
      .rd_op_old      (rd_op_old),
      .rd_op_data     (rd_op_data),
      .rd_ld_valid    (rd_ld_valid),
      .rd_ld_link     (rd_ld_link),
      .rd_ld_data     (rd_ld_data),
      .wr_ld_valid    (wr_ld_valid),
      .wr_ld_link     (wr_ld_link),
      .wr_ld_data     (wr_ld_data),
      .rd_lw_valid    (rd_lw_valid),
      .rd_lw_link     (rd_lw_link),
      .rd_lw_data     (rd_lw_data),
      .ld_quiet       (ld_quiet),
      .ld_aux_wait    (ld_aux_wait),
      .ld_aux_valid   (ld_aux_valid),
      .ld_aux_link    (ld_aux_link),
      .ld_aux_data    (ld_aux_data),
      .tk_accept_valid(tk_accept_valid),
      .tk_accept_link (tk_accept_link),
      .tk_accept_drain(tk_accept_drain),
      .pw_valid       (ctx_pw_valid),
      .pw_data        (ctx_pw_data),
      .tl_restart     (tl_restart),
      .rpt_st_valid   (rpt_st_valid),
      .rpt_st_link    (rpt_st_link),
      .rpt_st_from    (rpt_st_from),
      .rpt_st_to      (rpt_st_to),
      .bmn_st_valid   (bmn_st_valid),
      .bmn_st_link    (bmn_st_link),
      .bmn_st_from    (bmn_st_from),
      .bmn_st_to      (bmn_st_to),
      .bmn_st_taken   (bmn_st_taken),
      .dsc_st_valid   (dsc_st_valid),
      .dsc_st_link    (dsc_st_link),
      .dsc_st_from    (dsc_st_from),
      .dsc_st_to      (dsc_st_to),
      .cfg_st_valid   (cfg_st_valid),
      .cfg_st_link    (cfg_st_link),
      .cfg_st_from    (cfg_st_from),
      .cfg_st_to      (cfg_st_to),
      .unblock_valid  (ctx_unblock_valid),
      .unblock_onu    (ctx_unblock_onu),
      .block_valid    (block_valid),
      .block_onu      (block_onu),
      .reg_aux_valid  (reg_aux_valid),
      .reg_aux_ready  (reg_aux_ready),
      .reg_aux_tgt    (reg_aux_tgt),
      .reg_aux_write  (reg_aux_write),
      .reg_aux_active (reg_aux_active),
      .reg_aux_index  (reg_aux_index),
      .reg_aux_wdata  (reg_aux_wdata),
      .reg_aux_rvalid (reg_aux_rvalid),
      .reg_aux_rdata  (reg_aux_rdata),
      .cfg_aux_valid  (cfg_aux_valid),
      .cfg_aux_ready  (cfg_aux_ready),
      .cfg_aux_tgt    (cfg_aux_tgt),
      .cfg_aux_write  (cfg_aux_write),
      .cfg_aux_active (cfg_aux_active),
      .cfg_aux_index  (cfg_aux_index),
      .cfg_aux_wdata  (cfg_aux_wdata),
      .cfg_aux_rvalid (cfg_aux_rvalid),
      .cfg_aux_rdata  (cfg_aux_rdata),
      .dsc_aux_valid  (dsc_aux_valid),
      .dsc_aux_ready  (dsc_aux_ready),
      .dsc_aux_tgt    (dsc_aux_tgt),
      .dsc_aux_write  (dsc_aux_write),
      .dsc_aux_active (dsc_aux_active),
      .dsc_aux_index  (dsc_aux_index),
      .dsc_aux_wdata  (dsc_aux_wdata),
      .dsc_aux_rvalid (dsc_aux_rvalid),
      .dsc_aux_rdata  (dsc_aux_rdata)
  );

  // REPORT INTAKE
  kd_rpt #(
      .NLINK(NLINK)
  ) u_rpt (
      .clk             (clk),
      .rst_n           (rst_n),
      .epoch           (epoch),
      .ctrl_enable     (ctrl_enable),
      .gp_bank0        (gp_bank0),
      .gp_bank1        (gp_bank1),
      .s_rpt_tvalid    (s_rpt_tvalid),
      .s_rpt_tready    (s_rpt_tready),
      .s_rpt_tdata     (s_rpt_tdata),
      .m_drec_valid    (drec_valid),
      .m_drec_ready    (drec_ready),
      .m_drec_data     (drec_data),
      .m_req_valid     (req_valid),
      .m_req_ready     (req_ready),
      .m_req_data      (req_data),
      .cx_valid        (cx_valid),
      .cx_data         (cx_data),
      .rp_start_valid  (rp_start_valid),
      .rp_start_link   (rp_start_link),
      .rp_retire_valid (rp_retire_valid),
      .rp_retire_link  (rp_retire_link),
      .rp_retire_serial(rp_retire_serial),
      .rp_start_all    (rp_start_all),
      .tl_restart      (tl_restart),
      .pending_vec     (pending_vec),
      .st_vec          (st_vec),
      .active_vec      (active_vec),
      .await_vec       (await_vec),
      .busy_vec        (busy_vec),
      .serial_vec      (serial_vec),
      .rd_lc_valid     (rd_lc_valid),
      .rd_lc_link      (rd_lc_link),
      .rd_lc_old       (rd_lc_old),
      .rd_lc_data      (rd_lc_data),
      .rd_op_valid     (rd_op_valid),
      .rd_op_onu       (rd_op_onu),
      .rd_op_old       (rd_op_old),
      .rd_op_data      (rd_op_data),
      .rd_ld_valid     (rd_ld_valid),
      .rd_ld_link      (rd_ld_link),
      .rd_ld_data      (rd_ld_data),
      .wr_ld_valid     (wr_ld_valid),
      .wr_ld_link      (wr_ld_link),
      .wr_ld_data      (wr_ld_data),
      .rd_lw_valid     (rd_lw_valid),
      .rd_lw_link      (rd_lw_link),
      .rd_lw_data      (rd_lw_data),
      .ld_quiet        (ld_quiet),
      .ld_aux_wait     (ld_aux_wait),
      .ld_aux_valid    (ld_aux_valid),
      .ld_aux_link     (ld_aux_link),
      .ld_aux_data     (ld_aux_data),
      .tk_accept_valid (tk_accept_valid),
      .tk_accept_link  (tk_accept_link),
      .tk_accept_drain (tk_accept_drain),
      .st_wr_valid     (rpt_st_valid),
      .st_wr_link      (rpt_st_link),
      .st_wr_from      (rpt_st_from),
      .st_wr_to        (rpt_st_to),
      .commit_req      (commit_req),
      .commit_hold     (commit_hold),
      .commit_release  (commit_release),
      .commit_swap     (commit_swap),
      .rekey_vec       (rekey_vec),
      .rederive_busy   (rederive_busy),
      .rq_start_valid  (rq_start_valid),
      .rq_start_epoch  (rq_start_epoch),
      .cycle_open      (cyc_open),
      .evt_valid       (evt_valid[`KD_EVS_RPT]),
      .evt_ready       (evt_ready[`KD_EVS_RPT]),
      .evt_data        (evt_data[32*`KD_EVS_RPT+:32]),
      .irq_quarantine  (irq_rpt_quarantine),
      .cnt_inc         (cnt_inc_rpt)
  );

  // ALLOCATION
  kd_alloc #(
      .NLINK(NLINK)
  ) u_alloc (
      .clk             (clk),
      .rst_n           (rst_n),
      .gp_bank0        (gp_bank0),
      .gp_bank1        (gp_bank1),
      .s_req_valid     (req_valid),
      .s_req_ready     (req_ready),
      .s_req_data      (req_data),
      .m_op_valid      (fair_op_valid),
      .m_op_ready      (fair_op_ready),
      .m_op_data       (fair_op_data),
      .s_lv_valid      (fair_lv_valid),
      .s_lv_ready      (fair_lv_ready),
      .s_lv_data       (fair_lv_data),
      .m_grant_valid   (grant_valid),
      .m_grant_ready   (grant_ready),
      .m_grant_data    (grant_data),
      .m_sync_end_valid(sync_end_valid),
      .m_sync_end_epoch(sync_end_epoch),
      .cx_valid        (cx_valid),
      .cx_data         (cx_data)
  );

  // LEVEL TABLE
  kd_fair #(
      .NLINK(NLINK)
  ) u_fair (
      .clk       (clk),
      .rst_n     (rst_n),
      .s_op_valid(fair_op_valid),
      .s_op_ready(fair_op_ready),
      .s_op_data (fair_op_data),
      .m_lv_valid(fair_lv_valid),
      .m_lv_ready(fair_lv_ready),
      .m_lv_data (fair_lv_data)
  );

  // TIMELINE
  kd_tl #(
      .FRAMED(FRAMED)
  ) u_tl (
      .clk           (clk),
      .rst_n         (rst_n),
      .mpcp_tick     (mpcp_tick),
      .mpcp_load     (mpcp_load),
      .mpcp_load_time(mpcp_load_time),
      .now           (now),
      .epoch         (epoch),
      .gp_bank0      (gp_bank0),
      .gp_bank1      (gp_bank1),
      .s_grant_valid (grant_valid),
      .s_grant_ready (grant_ready),
      .s_grant_data  (grant_data),
      .s_disc_valid  (dgrant_valid),
      .s_disc_ready  (dgrant_ready),
      .s_disc_data   (dgrant_data),
      .m_gq_valid    (m_gq_valid),
      .m_gq_ready    (m_gq_ready),
      .m_gq_data     (m_gq_data),
      .pw_valid      (pw_valid),
      .pw_ready      (pw_ready),
      .pw_data       (pw_data),
      .pw_rtt_max    (pw_rtt_max),
      .cx_valid      (cx_valid),
      .cx_data       (cx_data),
      .pr_valid      (pr_valid),
      .pr_data       (pr_data),
      .rc_valid      (rc_valid),
      .rc_data       (rc_data),
      .ft_run        (ft_run),
      .ft            (ft),
      .close_hold    (close_hold),
      .wr_frame      (wr_frame),
      .msg_room      (msg_room),
      .m_mq_valid    (m_mq_valid),
      .m_mq_ready    (m_mq_ready),
      .m_mq_data     (m_mq_data),
      .lw_valid      (lw_valid),
      .lw_data       (lw_data),
      .tl_restart    (tl_restart),
      .rq_end_valid  (rq_end_valid),
      .rq_end_epoch  (rq_end_epoch),
      .evt_valid     (evt_valid[`KD_EVS_TL]),
      .evt_ready     (evt_ready[`KD_EVS_TL]),
      .evt_data      (evt_data[32*`KD_EVS_TL+:32]),
      .irq_overlap   (irq_set[`KD_IRQ_OVERLAP]),
      .cnt_inc       (cnt_inc_tl)
  );

  // CONFIGURATION
  kd_cfg #(
      .NLINK (NLINK),
      .NONU  (NONU),
      .FRAMED(FRAMED)
  ) u_cfg (
      .clk              (clk),
      .rst_n            (rst_n),
      .ctrl_enable      (ctrl_enable),
      .gp_shadow        (gp_shadow),
      .gp_active        (gp_active),
      .epoch            (epoch),
      .commit_sw        (commit_sw),
      .commit_req       (commit_req),
      .commit_hold      (commit_hold),
      .swap_defer       (dsc_swap_defer),
      .rederive_busy    (rederive_busy),
      .rekey_vec        (rekey_vec),
      .commit_release   (commit_release),
      .commit_swap      (commit_swap),
      .cfg_pending      (cfg_pending),
      .cfg_busy         (cfg_busy),
      .cfg_error        (cfg_error),
      .cfg_cause        (cfg_cause),
      .cfg_done         (cfg_done),
      .cfg_fail         (cfg_fail),
      .rq_start_valid   (rq_start_valid),
      .rq_start_epoch   (rq_start_epoch),
      .rq_end_valid     (rq_end_valid),
      .rq_end_epoch     (rq_end_epoch),
      .sync_end_valid   (sync_end_valid),
      .sync_end_epoch   (sync_end_epoch),
      .old_inflight     (old_inflight),
      .st_vec           (st_vec),
      .await_vec        (await_vec),
      .busy_vec         (busy_vec),
      .pending_vec      (pending_vec),
      .en_shadow_vec    (en_shadow_vec),
      .st_wr_valid      (cfg_st_valid),
      .st_wr_link       (cfg_st_link),
      .st_wr_from       (cfg_st_from),
      .st_wr_to         (cfg_st_to),
      .drain_valid      (drain_valid),
      .drain_ready      (drain_ready),
      .drain_link       (drain_link),
      .unblock_valid    (unblock_valid),
      .unblock_onu      (unblock_onu),
      .ctx_unblock_valid(ctx_unblock_valid),
      .ctx_unblock_onu  (ctx_unblock_onu),
      .rp_start_all     (rp_start_all),
      .aux_valid        (cfg_aux_valid),
      .aux_ready        (cfg_aux_ready),
      .aux_tgt          (cfg_aux_tgt),
      .aux_write        (cfg_aux_write),
      .aux_active       (cfg_aux_active),
      .aux_index        (cfg_aux_index),
      .aux_wdata        (cfg_aux_wdata),
      .aux_rvalid       (cfg_aux_rvalid),
      .aux_rdata        (cfg_aux_rdata),
      .evt_valid        (evt_valid[`KD_EVS_CFG]),
      .evt_ready        (evt_ready[`KD_EVS_CFG]),
      .evt_data         (evt_data[32*`KD_EVS_CFG+:32]),
      .cnt_inc          (cnt_inc_cfg)
  );

  assign irq_set[`KD_IRQ_COMMIT]     = cfg_done;
  assign irq_set[`KD_IRQ_COMMIT_ERR] = cfg_fail;
  assign irq_set[`KD_IRQ_EVENT]      = 1'b0;
  assign irq_set[`KD_IRQ_REGFIFO]    = 1'b0;
  assign irq_set[`KD_IRQ_OVERFLOW]   = 1'b0;
  assign irq_set[`KD_IRQ_TIME_LOAD]  = tl_restart;
  assign irq_set[`KD_IRQ_DEADLINE]   = irq_deadline;

  assign irq_set[`KD_IRQ_QUARANTINE] = irq_rpt_quarantine | irq_bmon_quarantine;

  // BURST MONITOR
  // Every listener of the placed-window bus takes a window in the clock the
  // burst monitor accepts it, because a full list holds the window on the bus.
  assign pw_take                     = pw_valid & pw_ready;

  kd_bmon #(
      .NLINK(NLINK)
  ) u_bmon (
      .clk             (clk),
      .rst_n           (rst_n),
      .now             (now),
      .ctrl_enable     (ctrl_enable),
      .epoch           (epoch),
      .gp_bank0        (gp_bank0),
      .gp_bank1        (gp_bank1),
      .s_burst_tvalid  (s_burst_tvalid),
      .s_burst_tready  (s_burst_tready),
      .s_burst_tdata   (s_burst_tdata),
      .pw_valid        (pw_valid),
      .pw_ready        (pw_ready),
      .pw_data         (pw_data),
      .cx_valid        (cx_valid),
      .cx_data         (cx_data),
      .rc_valid        (bmon_rc_valid),
      .rc_data         (bmon_rc_data),
      .tl_restart      (tl_restart),
      .st_vec          (st_vec),
      .onu_vec         (onu_vec),
      .st_wr_valid     (bmn_st_valid),
      .st_wr_link      (bmn_st_link),
      .st_wr_from      (bmn_st_from),
      .st_wr_to        (bmn_st_to),
      .st_wr_taken     (bmn_st_taken),
      .block_valid     (block_valid),
      .block_onu       (block_onu),
      .rp_retire_valid (rp_retire_valid),
      .rp_retire_link  (rp_retire_link),
      .rp_retire_serial(rp_retire_serial),
      .disc_coll       (disc_coll),
      .us_valid        (us_valid),
      .us_data         (us_data),
      .evt_valid       (evt_valid[`KD_EVS_BMON]),
      .evt_ready       (evt_ready[`KD_EVS_BMON]),
      .evt_data        (evt_data[32*`KD_EVS_BMON+:32]),
      .irq_rogue       (irq_set[`KD_IRQ_ROGUE]),
      .irq_quarantine  (irq_bmon_quarantine),
      .cnt_inc         (cnt_inc_bmon)
  );

  // STATISTICS UNIT
  kd_stat #(
      .NLINK(NLINK)
  ) u_stat (
      .clk          (clk),
      .rst_n        (rst_n),
      .now          (now),
      .ctrl_enable  (ctrl_enable),
      .time_load    (tl_restart),
      .cnt_clear    (cnt_clear),
      .pr_valid     (pr_valid),
      .pr_data      (pr_data),
      .us_valid     (us_valid),
      .us_data      (us_data),
      .cyc_open     (cyc_open),
      .snap_valid   (snap_valid),
      .snap_link    (snap_link),
      .snap_clear   (snap_clear),
      .snap_done    (snap_done),
      .snap_data    (snap_data),
      .util_interval(util_interval),
      .util_write   (util_write),
      .cycle_last   (cycle_last),
      .cycle_min    (cycle_min),
      .cycle_max    (cycle_max),
      .cycle_count  (cycle_count),
      .util_granted (util_granted),
      .util_used    (util_used),
      .util_seq     (util_seq)
  );

  // DISCOVERY AND RANGING
  kd_disc #(
      .NLINK(NLINK)
  ) u_disc (
      .clk           (clk),
      .rst_n         (rst_n),
      .now           (now),
      .mpcp_load     (mpcp_load),
      .epoch         (epoch),
      .ctrl_enable   (ctrl_enable),
      .gp_bank0      (gp_bank0),
      .gp_bank1      (gp_bank1),
      .commit_swap   (commit_swap),
      .swap_defer    (dsc_swap_defer),
      .st_vec        (st_vec),
      .await_vec     (await_vec),
      .busy_vec      (busy_vec),
      .pending_vec   (pending_vec),
      .disc_coll     (disc_coll),
      .s_drec_valid  (drec_valid),
      .s_drec_ready  (drec_ready),
      .s_drec_data   (drec_data),
      .m_grant_valid (dgrant_valid),
      .m_grant_ready (dgrant_ready),
      .m_grant_data  (dgrant_data),
      .pw_valid      (pw_take),
      .pw_data       (pw_data),
      .pw_rtt_max    (pw_rtt_max),
      .st_wr_valid   (dsc_st_valid),
      .st_wr_link    (dsc_st_link),
      .st_wr_from    (dsc_st_from),
      .st_wr_to      (dsc_st_to),
      .rp_start_valid(rp_start_valid),
      .rp_start_link (rp_start_link),
      .drain_valid   (drain_valid),
      .drain_ready   (drain_ready),
      .drain_link    (drain_link),
      .aux_valid     (dsc_aux_valid),
      .aux_ready     (dsc_aux_ready),
      .aux_tgt       (dsc_aux_tgt),
      .aux_write     (dsc_aux_write),
      .aux_active    (dsc_aux_active),
      .aux_index     (dsc_aux_index),
      .aux_wdata     (dsc_aux_wdata),
      .aux_rvalid    (dsc_aux_rvalid),
      .aux_rdata     (dsc_aux_rdata),
      .regf_valid    (regf_valid),
      .regf_data     (regf_data),
      .evt_valid     (evt_valid[`KD_EVS_DISC]),
      .evt_ready     (evt_ready[`KD_EVS_DISC]),
      .evt_data      (evt_data[32*`KD_EVS_DISC+:32]),
      .cnt_shared    ({cnt_inc_rpt[`KD_C_DROP_WINDOW], cnt_inc_rpt[`KD_C_DROP_MALF]}),
      .cnt_inc       (cnt_inc_disc)
  );

endmodule
