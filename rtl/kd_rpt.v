// REPORT, re-poll and level-table intake: token and window checks, polling cycle and commit point.
`include "kd_defs.vh"

module kd_rpt #(
    parameter NLINK = `KD_NLINK
) (
    input wire clk,
    input wire rst_n,

    input wire [`KD_EPOCH_W-1:0] epoch,
    input wire                   ctrl_enable,
    input wire [  `KD_GP_VW-1:0] gp_bank0,
    input wire [  `KD_GP_VW-1:0] gp_bank1,

    // RECORDS IN
    input  wire                 s_rpt_tvalid,
    output wire                 s_rpt_tready,
    input  wire [`KD_REC_W-1:0] s_rpt_tdata,

    // REGISTRATION RECORDS OUT
    output wire                 m_drec_valid,
    input  wire                 m_drec_ready,
    output wire [`KD_REC_W-1:0] m_drec_data,

    // REQUESTS OUT
    output wire                m_req_valid,
    input  wire                m_req_ready,
    output wire [`KD_RQ_W-1:0] m_req_data,

    // RE-POLL SOURCES
    input  wire                    cx_valid,
    // Serial, type and link are all a re-poll needs from a cancellation.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [    `KD_CX_W-1:0] cx_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                    rp_start_valid,
    input  wire [  `KD_LINK_W-1:0] rp_start_link,
    input  wire                    rp_retire_valid,
    input  wire [  `KD_LINK_W-1:0] rp_retire_link,
    input  wire [`KD_SERIAL_W-1:0] rp_retire_serial,
    input  wire                    rp_start_all,
    input  wire                    tl_restart,
    output wire [       NLINK-1:0] pending_vec,

    // LINK STATE
    input wire [    NLINK*`KD_ST_W-1:0] st_vec,
    input wire [             NLINK-1:0] active_vec,
    input wire [             NLINK-1:0] await_vec,
    input wire [             NLINK-1:0] busy_vec,
    input wire [NLINK*`KD_SERIAL_W-1:0] serial_vec,

    // CONTEXT PORTS
    output wire                  rd_lc_valid,
    output wire [`KD_LINK_W-1:0] rd_lc_link,
    output wire                  rd_lc_old,
    input  wire [  `KD_LC_W-1:0] rd_lc_data,
    output wire                  rd_op_valid,
    output wire [ `KD_ONU_W-1:0] rd_op_onu,
    output wire                  rd_op_old,
    input  wire [  `KD_OP_W-1:0] rd_op_data,
    output wire                  rd_ld_valid,
    output wire [`KD_LINK_W-1:0] rd_ld_link,
    input  wire [  `KD_LD_W-1:0] rd_ld_data,
    output wire                  wr_ld_valid,
    output wire [`KD_LINK_W-1:0] wr_ld_link,
    output wire [  `KD_LD_W-1:0] wr_ld_data,
    output wire                  rd_lw_valid,
    output wire [`KD_LINK_W-1:0] rd_lw_link,
    input  wire [  `KD_LW_W-1:0] rd_lw_data,

    // AUX DYNAMIC WRITES
    output wire                  ld_quiet,
    input  wire                  ld_aux_wait,
    input  wire                  ld_aux_valid,
    input  wire [`KD_LINK_W-1:0] ld_aux_link,
    input  wire [  `KD_LD_W-1:0] ld_aux_data,

    // TOKEN AND STATE WRITES
    output wire                  tk_accept_valid,
    output wire [`KD_LINK_W-1:0] tk_accept_link,
    output wire                  tk_accept_drain,
    output wire                  st_wr_valid,
    output wire [`KD_LINK_W-1:0] st_wr_link,
    output wire [  `KD_ST_W-1:0] st_wr_from,
    output wire [  `KD_ST_W-1:0] st_wr_to,

    // COMMIT POINT
    input  wire                   commit_req,
    output wire                   commit_hold,
    input  wire                   commit_release,
    input  wire                   commit_swap,
    input  wire [      NLINK-1:0] rekey_vec,
    output wire                   rederive_busy,
    output wire                   rq_start_valid,
    output wire [`KD_EPOCH_W-1:0] rq_start_epoch,
    output wire                   cycle_open,      // one clock after the opening decision

    // EVENTS AND COUNTERS
    output wire                evt_valid,
    input  wire                evt_ready,
    output wire [        31:0] evt_data,
    output wire                irq_quarantine,
    output wire [`KD_NCNT-1:0] cnt_inc
);

  localparam DQ_DEPTH = 4;  // power of two
  localparam DQ_CNT_W = $clog2(DQ_DEPTH + 1);
  localparam RQ_DEPTH = 4;  // request queue in the back half
  localparam RQ_CNT_W = $clog2(RQ_DEPTH + 1);
  localparam NSLOT = 3 + DQ_DEPTH + 4;

  localparam TOL_W = 16;
  localparam SCALE_W = 17;

  // PARAMETERS OF THE CURRENT EPOCH
  // Only the intake and level-table parameters are used out of the bank.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`KD_GP_VW-1:0] gp_current = epoch[0] ? gp_bank1 : gp_bank0;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [    TOL_W-1:0] rx_tolerance = `KD_GP(gp_current, `KD_GP_RX_TOL, TOL_W);
  wire [    TOL_W-1:0] drift_limit = `KD_GP(gp_current, `KD_GP_DRIFT_LIMIT, TOL_W);
  wire [  SCALE_W-1:0] quanta_scale = `KD_GP(gp_current, `KD_GP_QSCALE, SCALE_W);
  wire                 limited = (`KD_GP(gp_current, `KD_GP_MODE, `KD_MODE_W) == `KD_MODE_LIMITED);

  // INPUT REGISTER
  reg                  ready_en_reg;
  reg                  in_valid_reg;
  reg                  in_enable_reg;  // CTRL.ENABLE at the transfer
  reg  [`KD_REC_W-1:0] in_data_reg;
  wire                 in_take;

  always @(posedge clk) begin
    if (!rst_n) begin
      ready_en_reg <= 1'b0;
      in_valid_reg <= 1'b0;
    end else begin
      ready_en_reg <= 1'b1;
      if (s_rpt_tvalid & s_rpt_tready) begin
        in_valid_reg <= 1'b1;
      end else if (in_take) begin
        in_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (s_rpt_tvalid & s_rpt_tready) begin
      in_data_reg   <= s_rpt_tdata;
      in_enable_reg <= ctrl_enable;
    end
  end

  // Gated by the reset itself so that no record is taken in the clock reset
  // is first seen.
  assign s_rpt_tready = rst_n & ready_en_reg & ~in_valid_reg;

  // RECORD DECODE
  wire [  `KD_RT_W-1:0] in_type = in_data_reg[`KD_R_TYPE];
  wire [`KD_LINK_W-1:0] in_link = in_data_reg[`KD_R_LINK];
  wire                  in_is_report = (in_type == `KD_RT_REPORT);
  wire                  in_is_reg = (in_type == `KD_RT_REG_REQ) | (in_type == `KD_RT_REG_ACK);
  wire                  in_link_ok = ({1'b0, in_link} < NLINK);
  wire                  in_malformed = ~in_is_reg & ~(in_is_report & in_link_ok);
  wire                  in_disabled = in_is_report & in_link_ok & ~in_enable_reg;
  wire                  in_to_pipe = in_is_report & in_link_ok & in_enable_reg;

  // REGISTRATION PASS-THROUGH
  reg                   drec_valid_reg;
  reg  [ `KD_REC_W-1:0] drec_data_reg;
  wire                  drec_load = in_valid_reg & in_is_reg & (~drec_valid_reg | m_drec_ready);

  always @(posedge clk) begin
    if (!rst_n) begin
      drec_valid_reg <= 1'b0;
    end else if (drec_load) begin
      drec_valid_reg <= 1'b1;
    end else if (m_drec_ready) begin
      drec_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (drec_load) begin
      drec_data_reg <= in_data_reg;
    end
  end

  assign m_drec_valid = drec_valid_reg;
  assign m_drec_data  = drec_data_reg;

  // PENDING RE-POLLS
  reg                     enable_prev_reg;
  wire                    rp_take;
  wire                    rp_cand_valid;
  wire [  `KD_LINK_W-1:0] rp_cand_link;
  wire [  `KD_KIND_W-1:0] rp_cand_kind;
  wire [`KD_SERIAL_W-1:0] rp_cand_serial;
  wire                    cx_gate = cx_valid & (cx_data[`KD_CX_TYPE] == `KD_GT_GATE);

  always @(posedge clk) begin
    if (!rst_n) begin
      enable_prev_reg <= 1'b0;
    end else begin
      enable_prev_reg <= ctrl_enable;
    end
  end

  kd_rpt_pend #(
      .NLINK(NLINK)
  ) u_pend (
      .clk          (clk),
      .rst_n        (rst_n),
      .set_all      (rp_start_all | tl_restart | (ctrl_enable & ~enable_prev_reg)),
      .start_valid  (rp_start_valid),
      .start_link   (rp_start_link),
      .cancel_valid (cx_gate),
      .cancel_link  (cx_data[`KD_CX_LINK]),
      .cancel_serial(cx_data[`KD_CX_SERIAL]),
      .retire_valid (rp_retire_valid),
      .retire_link  (rp_retire_link),
      .retire_serial(rp_retire_serial),
      .await_vec    (await_vec),
      .serial_vec   (serial_vec),
      .take         (rp_take),
      .cand_valid   (rp_cand_valid),
      .cand_link    (rp_cand_link),
      .cand_kind    (rp_cand_kind),
      .cand_serial  (rp_cand_serial),
      .pending_vec  (pending_vec)
  );

  // INTERLOCK
  // A request may enter only when no request for its link is between the
  // table reads and the dynamic word write, so it reads the updated token,
  // RTT and demand.
  wire [                    2:0] stage_valid;
  wire [                    2:0] stage_table;
  wire [       3*`KD_LINK_W-1:0] stage_link;
  wire [           DQ_DEPTH-1:0] dq_occupied;
  wire [DQ_DEPTH*`KD_LINK_W-1:0] dq_links;
  wire [           DQ_CNT_W-1:0] dq_count;
  wire [                    3:0] out_stage_valid;
  wire [       4*`KD_LINK_W-1:0] out_stage_link;
  wire                           out_port_next;
  wire                           out_empty;
  wire                           out_credit;
  wire                           out_credit_spare;
  wire [              NSLOT-1:0] slot_valid;
  wire [              NSLOT-1:0] slot_fixed;
  wire [   NSLOT*`KD_LINK_W-1:0] slot_link;
  wire [                    2:0] stage_tables = stage_valid & stage_table;

  assign slot_valid = {out_stage_valid, dq_occupied, stage_valid};
  assign slot_link  = {out_stage_link, dq_links, stage_link};

  // Slots whose request has been decided or is a table request. A commit
  // re-derivation outside limited mode checks only these, because every other
  // request stands behind the held one until the re-derivation has ended.
  assign slot_fixed = {out_stage_valid, {DQ_DEPTH{1'b0}}, stage_tables};

  function conflict;
    input [NSLOT-1:0] valid;
    input [NSLOT*`KD_LINK_W-1:0] links;
    input [`KD_LINK_W-1:0] link;
    integer i;
    begin
      conflict = 1'b0;
      for (i = 0; i < NSLOT; i = i + 1) begin
        if (valid[i] && links[i*`KD_LINK_W+:`KD_LINK_W] == link) begin
          conflict = 1'b1;
        end
      end
    end
  endfunction

  // TABLE REQUESTS
  wire                  tb_take;
  wire                  tb_cand_valid;
  wire [`KD_LINK_W-1:0] tb_cand_link;
  wire                  tb_cand_rederive;
  wire                  tb_cand_live;
  wire                  granted;
  wire [`KD_LINK_W-1:0] hd_link;

  kd_rpt_table #(
      .NLINK(NLINK)
  ) u_table (
      .clk          (clk),
      .rst_n        (rst_n),
      .commit_swap  (commit_swap),
      .rekey_vec    (rekey_vec),
      .rederive_busy(rederive_busy),
      .active_vec   (active_vec),
      .busy_vec     (busy_vec),
      .grant_valid  (granted),
      .grant_link   (hd_link),
      .take         (tb_take),
      .take_inflight(|stage_tables),
      .cand_valid   (tb_cand_valid),
      .cand_link    (tb_cand_link),
      .cand_rederive(tb_cand_rederive),
      .cand_live    (tb_cand_live)
  );

  // ISSUE
  // Reports, re-polls and table requests take turns in that order. Outside
  // limited mode a commit re-derivation goes first, so the held request is
  // released soon.
  localparam SRC_REPORT = 2'd0;
  localparam SRC_REPOLL = 2'd1;
  localparam SRC_TABLE = 2'd2;

  reg [1:0] last_src_reg;
  reg commit_idle_reg;
  reg cycle_due_reg;  // the next granted request opens a cycle
  reg repoll_waiting_reg;  // an active link not yet served has a re-poll pending
  reg [NLINK-1:0] served_reg;

  wire hd_ready;
  wire hd_refresh;
  wire reread_busy;
  wire [2:0] stage_requests = stage_valid & ~stage_table;
  wire [RQ_CNT_W-1:0] tables_ahead = {{(RQ_CNT_W - 1) {1'b0}}, stage_tables[0]} +
      {{(RQ_CNT_W - 1) {1'b0}}, stage_tables[1]} + {{(RQ_CNT_W - 1) {1'b0}}, stage_tables[2]};
  wire [DQ_CNT_W:0] front_load = {1'b0, dq_count} +
      {{DQ_CNT_W{1'b0}}, stage_requests[0]} + {{DQ_CNT_W{1'b0}}, stage_requests[1]} +
      {{DQ_CNT_W{1'b0}}, stage_requests[2]};
  wire front_room = (front_load < DQ_DEPTH);
  wire issue_ok = front_room & ~out_port_next & ~commit_idle_reg;
  wire rpt_opens = served_reg[in_link];

  // The wait for re-polls is dropped while disabled, because none is issued
  // then and the REPORT would block s_rpt until the next rise.
  wire rpt_ready = in_valid_reg & in_to_pipe & issue_ok &
      ~(rpt_opens & repoll_waiting_reg & ctrl_enable) &
      ~conflict(
      slot_valid, slot_link, in_link
  );
  wire rp_ready = rp_cand_valid & ctrl_enable & issue_ok & ~conflict(
      slot_valid, slot_link, rp_cand_link
  );

  // A table request skips the decision queue and is pushed from stage 3, so
  // its queue slot is promised at issue with one left for the queue head.
  wire tb_first = tb_cand_rederive & ~limited;
  wire tb_ready = tb_cand_valid & out_credit_spare & ~out_port_next & ~conflict(
      tb_first ? slot_fixed : slot_valid, slot_link, tb_cand_link
  );

  reg issue_report;
  reg issue_repoll;
  reg issue_table;

  // A window re-read for the decision queue head takes the front stage first,
  // because the head waits for it.
  wire issue_reread = hd_refresh & ~reread_busy;

  // Nothing that reads the dynamic word is issued while an aux write of that
  // word waits (kd_ctx, AUX ISSUE).
  always @(*) begin
    issue_report = 1'b0;
    issue_repoll = 1'b0;
    issue_table  = 1'b0;
    if (!issue_reread && !ld_aux_wait) begin
      if (tb_ready & tb_first) begin
        issue_table = 1'b1;
      end else begin
        case (last_src_reg)
          SRC_REPORT: begin
            issue_repoll = rp_ready;
            issue_table  = tb_ready & ~rp_ready;
            issue_report = rpt_ready & ~rp_ready & ~tb_ready;
          end
          SRC_REPOLL: begin
            issue_table  = tb_ready;
            issue_report = rpt_ready & ~tb_ready;
            issue_repoll = rp_ready & ~tb_ready & ~rpt_ready;
          end
          default: begin
            issue_report = rpt_ready;
            issue_repoll = rp_ready & ~rpt_ready;
            issue_table  = tb_ready & ~rpt_ready & ~rp_ready;
          end
        endcase
      end
    end
  end

  wire issue = issue_repoll | issue_report | issue_table;

  assign rp_take = issue_repoll;
  assign tb_take = issue_table;
  assign in_take = issue_report | (in_valid_reg & (in_malformed | in_disabled)) | drec_load;

  always @(posedge clk) begin
    if (!rst_n) begin
      last_src_reg <= SRC_TABLE;
    end else if (issue_report) begin
      last_src_reg <= SRC_REPORT;
    end else if (issue_repoll) begin
      last_src_reg <= SRC_REPOLL;
    end else if (issue_table) begin
      last_src_reg <= SRC_TABLE;
    end
  end

  // TABLE READS AND DECISION
  wire                    hd_grant;
  wire                    hd_quarantine;
  wire                    hd_repoll;
  wire [  `KD_KIND_W-1:0] hd_kind;
  wire [   `KD_ONU_W-1:0] hd_onu;
  wire [  `KD_LLID_W-1:0] hd_lc_llid;
  wire [`KD_SERIAL_W-1:0] hd_serial;
  wire [            31:0] hd_qbytes;
  wire [   `KD_RTT_W-1:0] hd_measured;
  wire [     `KD_Q_W-1:0] hd_ld_demand;
  wire                    hd_rtt_valid;
  wire [   `KD_RTT_W-1:0] hd_ld_rtt;
  wire                    front_lc_valid;
  wire [  `KD_LINK_W-1:0] front_lc_link;
  wire                    table_push;
  wire [  `KD_LINK_W-1:0] table_link;
  wire                    table_live;
  wire [`KD_SERIAL_W-1:0] table_serial;
  wire [     `KD_Q_W-1:0] table_demand;
  wire [   `KD_RTT_W-1:0] table_rtt;
  wire                    table_rtt_valid;
  wire                    decide;
  wire [    `KD_NCNT-1:0] dec_inc;

  kd_rpt_dec #(
      .NLINK   (NLINK),
      .DQ_DEPTH(DQ_DEPTH),
      .TOL_W   (TOL_W)
  ) u_dec (
      .clk            (clk),
      .rst_n          (rst_n),
      .rx_tolerance   (rx_tolerance),
      .drift_limit    (drift_limit),
      .issue_valid    (issue),
      .issue_reread   (issue_reread),
      .issue_repoll   (issue_repoll),
      .issue_table    (issue_table),
      .issue_live     (tb_cand_live),
      .issue_kind     (issue_repoll ? rp_cand_kind : `KD_KIND_REPORT),
      .issue_link     (issue_table ? tb_cand_link : issue_repoll ? rp_cand_link : in_link),
      .issue_llid     (in_data_reg[`KD_R_LLID]),
      .issue_rp_serial(rp_cand_serial),
      .issue_qbytes   (in_data_reg[`KD_R_QBYTES]),
      .issue_rxtime   (in_data_reg[`KD_R_RXTIME]),
      .issue_measured (in_data_reg[`KD_R_RXTIME] - in_data_reg[`KD_R_TSTAMP]),
      .dyn_wait       (ld_aux_wait),
      .dyn_valid      (ld_aux_valid),
      .dyn_link       (ld_aux_link),
      .dyn_data       (ld_aux_data),
      .front_lc_valid (front_lc_valid),
      .front_lc_link  (front_lc_link),
      .lc_llid        (rd_lc_data[`KD_LC_LLID]),
      .lc_onu         (rd_lc_data[`KD_LC_ONU]),
      .rd_ld_valid    (rd_ld_valid),
      .rd_ld_link     (rd_ld_link),
      .rd_ld_data     (rd_ld_data),
      .rd_lw_valid    (rd_lw_valid),
      .rd_lw_link     (rd_lw_link),
      .rd_lw_data     (rd_lw_data),
      .st_vec         (st_vec),
      .active_vec     (active_vec),
      .await_vec      (await_vec),
      .busy_vec       (busy_vec),
      .serial_vec     (serial_vec),
      .stage_valid    (stage_valid),
      .stage_table    (stage_table),
      .stage_link     (stage_link),
      .dq_occupied    (dq_occupied),
      .dq_links       (dq_links),
      .dq_count       (dq_count),
      .reread_busy    (reread_busy),
      .table_push     (table_push),
      .table_link     (table_link),
      .table_live     (table_live),
      .table_serial   (table_serial),
      .table_demand   (table_demand),
      .table_rtt      (table_rtt),
      .table_rtt_valid(table_rtt_valid),
      .decide         (decide),
      .hd_ready       (hd_ready),
      .hd_refresh     (hd_refresh),
      .hd_grant       (hd_grant),
      .hd_quarantine  (hd_quarantine),
      .hd_repoll      (hd_repoll),
      .hd_kind        (hd_kind),
      .hd_link        (hd_link),
      .hd_onu         (hd_onu),
      .hd_lc_llid     (hd_lc_llid),
      .hd_serial      (hd_serial),
      .hd_qbytes      (hd_qbytes),
      .hd_measured    (hd_measured),
      .hd_ld_demand   (hd_ld_demand),
      .hd_rtt_valid   (hd_rtt_valid),
      .hd_ld_rtt      (hd_ld_rtt),
      .tk_accept_valid(tk_accept_valid),
      .tk_accept_link (tk_accept_link),
      .tk_accept_drain(tk_accept_drain),
      .st_wr_valid    (st_wr_valid),
      .st_wr_link     (st_wr_link),
      .st_wr_from     (st_wr_from),
      .st_wr_to       (st_wr_to),
      .evt_valid      (evt_valid),
      .evt_ready      (evt_ready),
      .evt_data       (evt_data),
      .irq_quarantine (irq_quarantine),
      .cnt_inc        (dec_inc)
  );

  // LINK CONTEXT PORT
  wire                  back_lc_valid;
  wire [`KD_LINK_W-1:0] back_lc_link;
  wire                  back_lc_old;

  assign rd_lc_valid = front_lc_valid | back_lc_valid;
  assign rd_lc_link  = back_lc_valid ? back_lc_link : front_lc_link;
  assign rd_lc_old   = back_lc_valid & back_lc_old;

  // High while every request past its dynamic read waits in the decision queue.
  assign ld_quiet    = ~(|stage_valid) & ~(|out_stage_valid);

  // COMMIT POINT
  reg [`KD_CYCLE_W-1:0] cycle_reg;
  reg held_reg;
  reg rechecked_reg;  // held request was released, do not hold it again

  wire hd_served = served_reg[hd_link];
  wire hd_opens = hd_served | cycle_due_reg;

  // A REPORT that would open a new cycle waits until every active link still
  // unserved in this cycle has had its pending re-poll taken. After a restart
  // with 256 re-polls, REPORTs of the first links served would otherwise open
  // cycle after cycle while the rest of the round still waits. The flag is
  // registered and lags by a clock, which only lets a re-poll set in that
  // clock fall into the next cycle.
  always @(posedge clk) begin
    if (!rst_n) begin
      repoll_waiting_reg <= 1'b0;
    end else begin
      repoll_waiting_reg <= |(pending_vec & active_vec & ~served_reg);
    end
  end

  wire hold_now = hd_ready & hd_grant & hd_opens & commit_req & ~commit_release & ~rechecked_reg;
  // A table request in stage 3 owns the push and the decision outputs.
  assign decide = hd_ready & ~held_reg & ~hold_now & ~table_push & (~hd_grant | out_credit) &
      (~hd_quarantine | ~evt_valid);
  assign granted = decide & hd_grant;
  wire pipe_empty = ~(|stage_valid) & (dq_count == {DQ_CNT_W{1'b0}}) & out_empty;
  wire intake_idle = ~(|active_vec) | (~ctrl_enable & ~(in_valid_reg & in_to_pipe));

  // A limited-mode request reads no level, so the commit point is released
  // as soon as the new epoch is in force and the table requests take turns
  // with the traffic. commit_req falls in the clock after the swap.
  wire release_now = commit_release | (limited & ~commit_req & (held_reg | commit_idle_reg));

  always @(posedge clk) begin
    if (!rst_n) begin
      held_reg        <= 1'b0;
      rechecked_reg   <= 1'b0;
      commit_idle_reg <= 1'b0;
    end else begin
      // Outside limited mode the hold lasts until the release, because
      // commit_req falls at the swap while the parameters may still be re-derived.
      if (release_now) begin
        held_reg <= 1'b0;
      end else if (hold_now) begin
        held_reg <= 1'b1;
      end

      if (decide) begin
        rechecked_reg <= 1'b0;
      end else if (held_reg & release_now) begin
        rechecked_reg <= 1'b1;
      end

      // The idle hold is taken only for a pending commit. Nothing else ends it,
      // so a link ranged while the intake sat idle would wait for a commit.
      if (release_now) begin
        commit_idle_reg <= 1'b0;
      end else if (commit_req & intake_idle & pipe_empty & ~issue) begin
        commit_idle_reg <= 1'b1;
      end
    end
  end

  assign commit_hold = held_reg | commit_idle_reg;

  // POLLING CYCLE
  // The unserved vector is taken in the decision clock and counted in the back
  // half, so the count is exact for the state the request was decided against.
  // A table request in stage 3 is counted as a request that opens no cycle.
  wire [`KD_LINK_W-1:0] push_link = table_push ? table_link : hd_link;
  wire push_opens = ~table_push & hd_opens;
  wire [NLINK-1:0] hd_onehot = {{(NLINK - 1) {1'b0}}, 1'b1} << hd_link;
  wire [NLINK-1:0] push_onehot = {{(NLINK - 1) {1'b0}}, 1'b1} << push_link;
  wire [NLINK-1:0] unserved = active_vec & ~push_onehot &
      (push_opens ? {NLINK{1'b1}} : ~served_reg);

  // The released commit-point request opens the cycle even when the new state
  // drains it. Otherwise the requests behind it would join the old cycle and
  // one cycle would span two epochs.
  wire point_closed = decide & rechecked_reg & hd_opens & ~hd_grant;
  wire opens_cycle = (granted & hd_opens) | point_closed;

  // A commit that lands on the idle intake releases no request, so the next
  // granted request opens the cycle in its place.
  always @(posedge clk) begin
    if (!rst_n) begin
      cycle_due_reg <= 1'b0;
    end else if (commit_idle_reg & release_now) begin
      cycle_due_reg <= |served_reg;
    end else if (granted | point_closed) begin
      cycle_due_reg <= 1'b0;
    end
  end

  reg cycle_open_reg;

  always @(posedge clk) begin
    if (!rst_n) cycle_open_reg <= 1'b0;
    else cycle_open_reg <= opens_cycle;
  end

  assign cycle_open = cycle_open_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      served_reg <= {NLINK{1'b0}};
      cycle_reg  <= {`KD_CYCLE_W{1'b0}};
    end else if (opens_cycle) begin
      served_reg <= hd_onehot;
      cycle_reg  <= cycle_reg + 1'b1;
    end else if (granted) begin
      served_reg <= served_reg | hd_onehot;
    end
  end

  // BACK HALF
  wire hd_report = ~hd_repoll;
  wire [`KD_Q_W-1:0] repoll_demand = (hd_kind == `KD_KIND_CANCEL) ? hd_ld_demand : {`KD_Q_W{1'b0}};
  wire [`KD_Q_W-1:0] push_demand = table_push ? table_demand : repoll_demand;
  wire [`KD_RTT_W-1:0] push_rtt = table_push ? table_rtt : hd_report ? hd_measured : hd_ld_rtt;
  wire push_rtt_valid = table_push ? table_rtt_valid : (hd_report | hd_rtt_valid);
  wire [`KD_SERIAL_W-1:0] push_serial = (table_push ? table_serial : hd_serial) + 1'b1;
  wire queue_sat;
  wire [`KD_NCNT-1:0] sat_inc = {{(`KD_NCNT - 1) {1'b0}}, queue_sat} << `KD_C_QUEUE_SAT;

  kd_rpt_out #(
      .NLINK(NLINK),
      .DEPTH(RQ_DEPTH)
  ) u_out (
      .clk           (clk),
      .rst_n         (rst_n),
      .epoch         (epoch),
      .push          (granted | table_push),
      .push_report   (~table_push & hd_report),
      .push_sync     (table_push),
      .push_live     (~table_push | table_live),
      .push_link     (push_link),
      .push_onu      (table_push ? rd_lc_data[`KD_LC_ONU] : hd_onu),
      .push_llid     (table_push ? rd_lc_data[`KD_LC_LLID] : hd_lc_llid),
      .push_kind     (table_push ? `KD_KIND_REPORT : hd_kind),
      .push_serial   (push_serial),
      .push_epoch    (epoch),
      .push_cycle    (push_opens ? cycle_reg + 1'b1 : cycle_reg),
      .push_newcyc   (push_opens),
      .push_demand   (push_demand),
      .push_qbytes   (hd_qbytes),
      .push_scale    (quanta_scale),
      .push_rtt      (push_rtt),
      .push_rtt_valid(push_rtt_valid),
      .push_unserved (unserved),
      .reserve       (tables_ahead),
      .credit        (out_credit),
      .credit_spare  (out_credit_spare),
      .rd_lc_valid   (back_lc_valid),
      .rd_lc_link    (back_lc_link),
      .rd_lc_old     (back_lc_old),
      .rd_lc_data    (rd_lc_data),
      .rd_op_valid   (rd_op_valid),
      .rd_op_onu     (rd_op_onu),
      .rd_op_old     (rd_op_old),
      .rd_op_data    (rd_op_data),
      .wr_ld_valid   (wr_ld_valid),
      .wr_ld_link    (wr_ld_link),
      .wr_ld_data    (wr_ld_data),
      .stage_valid   (out_stage_valid),
      .stage_link    (out_stage_link),
      .port_next     (out_port_next),
      .empty         (out_empty),
      .queue_sat     (queue_sat),
      .m_req_valid   (m_req_valid),
      .m_req_ready   (m_req_ready),
      .m_req_data    (m_req_data)
  );

  // REQUEST START AND INTAKE COUNTERS
  reg                   rq_valid_reg;
  reg [`KD_EPOCH_W-1:0] rq_epoch_reg;
  reg [   `KD_NCNT-1:0] intake_inc_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rq_valid_reg   <= 1'b0;
      intake_inc_reg <= {`KD_NCNT{1'b0}};
    end else begin
      rq_valid_reg <= granted | table_push;

      intake_inc_reg <= {`KD_NCNT{1'b0}};
      intake_inc_reg[`KD_C_DROP_MALF] <= in_valid_reg & in_malformed;
      intake_inc_reg[`KD_C_DROP_DISABLE] <= in_valid_reg & in_disabled;
    end
  end

  always @(posedge clk) begin
    if (granted | table_push) begin
      rq_epoch_reg <= epoch;
    end
  end

  assign rq_start_valid = rq_valid_reg;
  assign rq_start_epoch = rq_epoch_reg;
  assign cnt_inc        = intake_inc_reg | dec_inc | sat_inc;

endmodule
