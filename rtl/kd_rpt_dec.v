// Table read stages, decision queue and REPORT and re-poll checks of kd_rpt.
`include "kd_defs.vh"

module kd_rpt_dec #(
    parameter NLINK = `KD_NLINK,
    parameter DQ_DEPTH = 4,
    parameter TOL_W = 16
) (
    input wire clk,
    input wire rst_n,

    // PARAMETERS OF THE CURRENT EPOCH
    input wire [TOL_W-1:0] rx_tolerance,
    input wire [TOL_W-1:0] drift_limit,

    // ISSUE
    input wire                    issue_valid,
    input wire                    issue_reread,
    input wire                    issue_repoll,
    input wire                    issue_table,
    input wire                    issue_live,
    input wire [  `KD_KIND_W-1:0] issue_kind,
    input wire [  `KD_LINK_W-1:0] issue_link,
    input wire [  `KD_LLID_W-1:0] issue_llid,
    input wire [`KD_SERIAL_W-1:0] issue_rp_serial,
    input wire [            31:0] issue_qbytes,
    input wire [            31:0] issue_rxtime,
    input wire [            31:0] issue_measured,

    // AUX DYNAMIC WRITES
    input wire                  dyn_wait,
    input wire                  dyn_valid,
    input wire [`KD_LINK_W-1:0] dyn_link,
    // The demand field above bit 40 is spare.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [  `KD_LD_W-1:0] dyn_data,
    /* verilator lint_on UNUSEDSIGNAL */

    // TABLE READS
    output wire                  front_lc_valid,
    output wire [`KD_LINK_W-1:0] front_lc_link,
    input  wire [`KD_LLID_W-1:0] lc_llid,
    input  wire [ `KD_ONU_W-1:0] lc_onu,
    output wire                  rd_ld_valid,
    output wire [`KD_LINK_W-1:0] rd_ld_link,
    // The demand field above bit 40 is spare.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [  `KD_LD_W-1:0] rd_ld_data,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                  rd_lw_valid,
    output wire [`KD_LINK_W-1:0] rd_lw_link,
    input  wire [  `KD_LW_W-1:0] rd_lw_data,

    // LINK STATE
    input wire [    NLINK*`KD_ST_W-1:0] st_vec,
    input wire [             NLINK-1:0] active_vec,
    input wire [             NLINK-1:0] await_vec,
    input wire [             NLINK-1:0] busy_vec,
    input wire [NLINK*`KD_SERIAL_W-1:0] serial_vec,

    // OCCUPANCY FOR THE INTERLOCK
    output wire [                    2:0] stage_valid,
    output wire [                    2:0] stage_table,
    output wire [       3*`KD_LINK_W-1:0] stage_link,
    output wire [           DQ_DEPTH-1:0] dq_occupied,
    output wire [DQ_DEPTH*`KD_LINK_W-1:0] dq_links,
    output wire [ $clog2(DQ_DEPTH+1)-1:0] dq_count,
    output wire                           reread_busy,

    // TABLE REQUEST IN STAGE 3
    output wire                    table_push,
    output wire [  `KD_LINK_W-1:0] table_link,
    output wire                    table_live,
    output wire [`KD_SERIAL_W-1:0] table_serial,
    output wire [     `KD_Q_W-1:0] table_demand,
    output wire [   `KD_RTT_W-1:0] table_rtt,
    output wire                    table_rtt_valid,

    // HEAD OF THE DECISION QUEUE
    input  wire                    decide,
    output wire                    hd_ready,
    output wire                    hd_refresh,
    output wire                    hd_grant,
    output wire                    hd_quarantine,
    output wire                    hd_repoll,
    output wire [  `KD_KIND_W-1:0] hd_kind,
    output wire [  `KD_LINK_W-1:0] hd_link,
    output wire [   `KD_ONU_W-1:0] hd_onu,
    output wire [  `KD_LLID_W-1:0] hd_lc_llid,
    output wire [`KD_SERIAL_W-1:0] hd_serial,
    output wire [            31:0] hd_qbytes,
    output wire [   `KD_RTT_W-1:0] hd_measured,
    output wire [     `KD_Q_W-1:0] hd_ld_demand,
    output wire                    hd_rtt_valid,
    output wire [   `KD_RTT_W-1:0] hd_ld_rtt,

    // DECISION OUTPUTS
    output wire                  tk_accept_valid,
    output wire [`KD_LINK_W-1:0] tk_accept_link,
    output wire                  tk_accept_drain,
    output wire                  st_wr_valid,
    output wire [`KD_LINK_W-1:0] st_wr_link,
    output wire [  `KD_ST_W-1:0] st_wr_from,
    output wire [  `KD_ST_W-1:0] st_wr_to,
    output wire                  evt_valid,
    input  wire                  evt_ready,
    output wire [          31:0] evt_data,
    output wire                  irq_quarantine,
    output wire [  `KD_NCNT-1:0] cnt_inc
);

  localparam DQ_PTR_W = $clog2(DQ_DEPTH);
  localparam DQ_CNT_W = $clog2(DQ_DEPTH + 1);

  // Window and drift arithmetic
  localparam DIFF_W = `KD_TIME_W + 1;  // RTT change, signed
  localparam MARGIN_W = `KD_TIME_W + 2;  // time difference plus tolerance, signed

  // Decision outcomes
  localparam OUT_W = 4;
  localparam OUT_GRANT = 4'd0;
  localparam OUT_CLOSE = 4'd1;
  localparam OUT_QUARANTINE = 4'd2;
  localparam OUT_DROP_STATE = 4'd3;
  localparam OUT_DROP_LLID = 4'd4;
  localparam OUT_DROP_TOKEN = 4'd5;
  localparam OUT_DROP_WINDOW = 4'd6;
  localparam OUT_DROP_STALE = 4'd7;
  localparam OUT_IGNORE = 4'd8;  // dropped without a count

  wire [            31:0] hd_rxtime;

  // STAGE 1
  // The stages carry the request without stalling, because the table data
  // arrives a fixed two clocks after the read.
  reg                     f1_valid_reg;
  reg                     f1_reread_reg;
  reg                     f1_repoll_reg;
  reg                     f1_table_reg;
  reg                     f1_live_reg;
  reg  [  `KD_KIND_W-1:0] f1_kind_reg;
  reg  [  `KD_LINK_W-1:0] f1_link_reg;
  reg  [  `KD_LLID_W-1:0] f1_llid_reg;
  reg  [`KD_SERIAL_W-1:0] f1_rp_serial_reg;
  reg  [            31:0] f1_qbytes_reg;
  reg  [            31:0] f1_rxtime_reg;
  reg  [            31:0] f1_measured_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      f1_valid_reg  <= 1'b0;
      f1_reread_reg <= 1'b0;
    end else begin
      f1_valid_reg  <= issue_valid;
      f1_reread_reg <= issue_reread;
    end
  end

  always @(posedge clk) begin
    if (issue_reread) begin
      f1_link_reg   <= hd_link;
      f1_rxtime_reg <= hd_rxtime;
    end else if (issue_valid) begin
      f1_repoll_reg    <= issue_repoll;
      f1_table_reg     <= issue_table;
      f1_live_reg      <= issue_live;
      f1_kind_reg      <= issue_kind;
      f1_link_reg      <= issue_link;
      f1_llid_reg      <= issue_llid;
      f1_rp_serial_reg <= issue_rp_serial;
      f1_qbytes_reg    <= issue_qbytes;
      f1_rxtime_reg    <= issue_rxtime;
      f1_measured_reg  <= issue_measured;
    end
  end

  // Table reads leave from stage 1 and the serial is sampled in the same
  // clock. A window placed after that clock changes the serial, and the head
  // of the decision queue then reads its window again.
  assign front_lc_valid = f1_valid_reg;
  assign front_lc_link  = f1_link_reg;
  assign rd_ld_valid    = f1_valid_reg;
  assign rd_ld_link     = f1_link_reg;
  assign rd_lw_valid    = f1_valid_reg | f1_reread_reg;
  assign rd_lw_link     = f1_link_reg;

  // STAGE 2
  reg                    f2_valid_reg;
  reg                    f2_reread_reg;
  reg                    f2_repoll_reg;
  reg                    f2_table_reg;
  reg                    f2_live_reg;
  reg [  `KD_KIND_W-1:0] f2_kind_reg;
  reg [  `KD_LINK_W-1:0] f2_link_reg;
  reg [  `KD_LLID_W-1:0] f2_llid_reg;
  reg [`KD_SERIAL_W-1:0] f2_rp_serial_reg;
  reg [`KD_SERIAL_W-1:0] f2_snap_serial_reg;
  reg [            31:0] f2_qbytes_reg;
  reg [            31:0] f2_rxtime_reg;
  reg [            31:0] f2_measured_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      f2_valid_reg  <= 1'b0;
      f2_reread_reg <= 1'b0;
    end else begin
      f2_valid_reg  <= f1_valid_reg;
      f2_reread_reg <= f1_reread_reg;
    end
  end

  always @(posedge clk) begin
    if (f1_valid_reg | f1_reread_reg) begin
      f2_repoll_reg      <= f1_repoll_reg;
      f2_table_reg       <= f1_table_reg;
      f2_live_reg        <= f1_live_reg;
      f2_kind_reg        <= f1_kind_reg;
      f2_link_reg        <= f1_link_reg;
      f2_llid_reg        <= f1_llid_reg;
      f2_rp_serial_reg   <= f1_rp_serial_reg;
      f2_snap_serial_reg <= serial_vec[f1_link_reg*`KD_SERIAL_W+:`KD_SERIAL_W];
      f2_qbytes_reg      <= f1_qbytes_reg;
      f2_rxtime_reg      <= f1_rxtime_reg;
      f2_measured_reg    <= f1_measured_reg;
    end
  end

  // STAGE 3
  reg                    f3_valid_reg;
  reg                    f3_reread_reg;
  reg                    f3_repoll_reg;
  reg                    f3_table_reg;
  reg                    f3_live_reg;
  reg [  `KD_KIND_W-1:0] f3_kind_reg;
  reg [  `KD_LINK_W-1:0] f3_link_reg;
  reg [  `KD_LLID_W-1:0] f3_llid_reg;
  reg [`KD_SERIAL_W-1:0] f3_rp_serial_reg;
  reg [`KD_SERIAL_W-1:0] f3_snap_serial_reg;
  reg [            31:0] f3_qbytes_reg;
  reg [            31:0] f3_rxtime_reg;
  reg [            31:0] f3_measured_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      f3_valid_reg  <= 1'b0;
      f3_reread_reg <= 1'b0;
    end else begin
      f3_valid_reg  <= f2_valid_reg;
      f3_reread_reg <= f2_reread_reg;
    end
  end

  always @(posedge clk) begin
    if (f2_valid_reg | f2_reread_reg) begin
      f3_repoll_reg      <= f2_repoll_reg;
      f3_table_reg       <= f2_table_reg;
      f3_live_reg        <= f2_live_reg;
      f3_kind_reg        <= f2_kind_reg;
      f3_link_reg        <= f2_link_reg;
      f3_llid_reg        <= f2_llid_reg;
      f3_rp_serial_reg   <= f2_rp_serial_reg;
      f3_snap_serial_reg <= f2_snap_serial_reg;
      f3_qbytes_reg      <= f2_qbytes_reg;
      f3_rxtime_reg      <= f2_rxtime_reg;
      f3_measured_reg    <= f2_measured_reg;
    end
  end

  assign reread_busy  = f1_reread_reg | f2_reread_reg | f3_reread_reg;
  assign stage_valid  = {f3_valid_reg, f2_valid_reg, f1_valid_reg};
  assign stage_table  = {f3_table_reg, f2_table_reg, f1_table_reg};
  assign stage_link   = {f3_link_reg, f2_link_reg, f1_link_reg};

  // Table requests leave from stage 3 and never enter the queue.
  assign table_push   = f3_valid_reg & f3_table_reg;
  assign table_link   = f3_link_reg;
  assign table_live   = f3_live_reg;
  assign table_serial = f3_snap_serial_reg;

  // Differences that do not depend on the epoch are taken here, so that a
  // request held across a commit is judged with the new parameters.
  wire [`KD_RTT_W-1:0] ld_rtt = rd_ld_data[`KD_LD_RTT];
  wire [31:0] after_start = f3_rxtime_reg - rd_lw_data[`KD_LW_START];
  wire [31:0] before_end = rd_lw_data[`KD_LW_END] - f3_rxtime_reg;
  wire [DIFF_W-1:0] rtt_change = {1'b0, f3_measured_reg} - {{(DIFF_W - `KD_RTT_W) {1'b0}}, ld_rtt};

  // A table request carries the stored demand and RTT it read here.
  assign table_demand    = rd_ld_data[`KD_LD_DEMAND];
  assign table_rtt       = ld_rtt;
  assign table_rtt_valid = rd_ld_data[`KD_LD_RTTVALID];

  // DECISION QUEUE
  localparam DQ_W = 1 + `KD_KIND_W + `KD_LINK_W + `KD_LLID_W + `KD_LLID_W + `KD_ONU_W +
      `KD_SERIAL_W + 32 + 32 + 32;
  localparam DQ_WIN_W = `KD_SERIAL_W + 32 + 32;  // window fields, written again by a re-read
  localparam DQ_DYN_W = `KD_Q_W + 1 + `KD_RTT_W;  // dynamic word, written again by an aux write

  reg  [    DQ_W-1:0] dq_mem                                 [0:DQ_DEPTH-1];
  reg  [DQ_WIN_W-1:0] dq_win_mem                             [0:DQ_DEPTH-1];
  reg  [DQ_DYN_W-1:0] dq_dyn_mem                             [0:DQ_DEPTH-1];
  reg  [  DIFF_W-1:0] dq_change_mem                          [0:DQ_DEPTH-1];
  reg  [DQ_DEPTH-1:0] dq_fix_reg;  // RTT change out of date
  reg  [DQ_PTR_W-1:0] dq_wr_ptr_reg;
  reg  [DQ_PTR_W-1:0] dq_rd_ptr_reg;
  reg  [DQ_CNT_W-1:0] dq_count_reg;
  wire                dq_push = f3_valid_reg & ~f3_table_reg;
  wire                dq_pop = decide;
  wire [DQ_DEPTH-1:0] dq_patch;
  wire                hd_fix;
  wire [  DIFF_W-1:0] hd_fix_change;

  always @(posedge clk) begin
    if (dq_push) begin
      dq_mem[dq_wr_ptr_reg] <= {
        f3_repoll_reg,
        f3_kind_reg,
        f3_link_reg,
        f3_llid_reg,
        lc_llid,
        lc_onu,
        f3_rp_serial_reg,
        f3_qbytes_reg,
        f3_rxtime_reg,
        f3_measured_reg
      };
    end
  end

  // An aux write of the dynamic word lands only while every request that read
  // the word before it waits here, so those requests take the written word as
  // if they had read it, and the head takes its RTT change again before it is
  // decided.
  integer e;

  always @(posedge clk) begin
    for (e = 0; e < DQ_DEPTH; e = e + 1) begin
      if (dq_push && dq_wr_ptr_reg == e[DQ_PTR_W-1:0]) begin
        dq_dyn_mem[e] <= {rd_ld_data[`KD_LD_DEMAND], rd_ld_data[`KD_LD_RTTVALID], ld_rtt};
        dq_change_mem[e] <= rtt_change;
      end else begin
        if (dq_patch[e]) begin
          dq_dyn_mem[e] <= {
            dyn_data[`KD_LD_DEMAND], dyn_data[`KD_LD_RTTVALID], dyn_data[`KD_LD_RTT]
          };
        end
        if (hd_fix && dq_rd_ptr_reg == e[DQ_PTR_W-1:0]) begin
          dq_change_mem[e] <= hd_fix_change;
        end
      end
    end
  end

  integer f;

  always @(posedge clk) begin
    for (f = 0; f < DQ_DEPTH; f = f + 1) begin
      if (!rst_n) begin
        dq_fix_reg[f] <= 1'b0;
      end else if (dq_push && dq_wr_ptr_reg == f[DQ_PTR_W-1:0]) begin
        dq_fix_reg[f] <= 1'b0;
      end else if (dq_patch[f]) begin
        dq_fix_reg[f] <= 1'b1;
      end else if (hd_fix && dq_rd_ptr_reg == f[DQ_PTR_W-1:0]) begin
        dq_fix_reg[f] <= 1'b0;
      end
    end
  end

  // The head cannot leave while its re-read is in the stages, so the re-read
  // result always lands on the entry that asked for it.
  always @(posedge clk) begin
    if (dq_push) begin
      dq_win_mem[dq_wr_ptr_reg] <= {f3_snap_serial_reg, after_start, before_end};
    end else if (f3_reread_reg) begin
      dq_win_mem[dq_rd_ptr_reg] <= {f3_snap_serial_reg, after_start, before_end};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      dq_wr_ptr_reg <= {DQ_PTR_W{1'b0}};
      dq_rd_ptr_reg <= {DQ_PTR_W{1'b0}};
      dq_count_reg  <= {DQ_CNT_W{1'b0}};
    end else begin
      if (dq_push) begin
        dq_wr_ptr_reg <= dq_wr_ptr_reg + 1'b1;
      end
      if (dq_pop) begin
        dq_rd_ptr_reg <= dq_rd_ptr_reg + 1'b1;
      end
      dq_count_reg <= dq_count_reg + {{(DQ_CNT_W - 1) {1'b0}}, dq_push} -
          {{(DQ_CNT_W - 1) {1'b0}}, dq_pop};
    end
  end

  assign dq_count = dq_count_reg;

  genvar q;
  generate
    for (q = 0; q < DQ_DEPTH; q = q + 1) begin : g_dq_slot
      wire [DQ_PTR_W-1:0] offset = q[DQ_PTR_W-1:0] - dq_rd_ptr_reg;
      assign dq_occupied[q] = ({1'b0, offset} < dq_count_reg);
      assign dq_links[q*`KD_LINK_W+:`KD_LINK_W] = dq_mem[q][DQ_W-2-`KD_KIND_W-:`KD_LINK_W];
      assign dq_patch[q] = dyn_valid & dq_occupied[q] &
          (dq_links[q*`KD_LINK_W+:`KD_LINK_W] == dyn_link);
    end
  endgenerate

  // QUEUE HEAD
  wire                    hd_valid = (dq_count_reg != {DQ_CNT_W{1'b0}});
  wire [  `KD_LLID_W-1:0] hd_llid;
  wire [`KD_SERIAL_W-1:0] hd_rp_serial;
  wire [`KD_SERIAL_W-1:0] hd_snap_serial;
  wire [            31:0] hd_measured_full;
  wire [            31:0] hd_after_start;
  wire [            31:0] hd_before_end;
  wire [      DIFF_W-1:0] hd_rtt_change;

  assign {hd_repoll, hd_kind, hd_link, hd_llid, hd_lc_llid, hd_onu, hd_rp_serial, hd_qbytes,
          hd_rxtime, hd_measured_full} = dq_mem[dq_rd_ptr_reg];
  assign {hd_snap_serial, hd_after_start, hd_before_end} = dq_win_mem[dq_rd_ptr_reg];
  assign {hd_ld_demand, hd_rtt_valid, hd_ld_rtt} = dq_dyn_mem[dq_rd_ptr_reg];
  assign hd_rtt_change = dq_change_mem[dq_rd_ptr_reg];

  wire [`KD_RTT_W-1:0] hd_measured_low = hd_measured_full[`KD_RTT_W-1:0];

  assign hd_measured = (|hd_measured_full[31:`KD_RTT_W]) ? {`KD_RTT_W{1'b1}} : hd_measured_low;

  // RTT CHANGE AFTER AN AUX WRITE
  assign hd_fix = hd_valid & dq_fix_reg[dq_rd_ptr_reg];
  assign hd_fix_change = {1'b0, hd_measured_full} - {{(DIFF_W - `KD_RTT_W) {1'b0}}, hd_ld_rtt};

  // CHECKS
  wire [`KD_ST_W-1:0] hd_state = st_vec[hd_link*`KD_ST_W+:`KD_ST_W];
  wire hd_active = active_vec[hd_link];
  wire hd_await = await_vec[hd_link];
  wire hd_busy = busy_vec[hd_link];
  wire hd_draining = (hd_state == `KD_ST_DRAINING);
  wire hd_is_active = (hd_state == `KD_ST_ACTIVE);
  wire hd_quarantined = (hd_state == `KD_ST_QUARANTINED);

  assign hd_serial = serial_vec[hd_link*`KD_SERIAL_W+:`KD_SERIAL_W];

  // Only the sign of each margin is used.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [MARGIN_W-1:0] tolerance_wide = {{(MARGIN_W - TOL_W) {1'b0}}, rx_tolerance};
  wire [MARGIN_W-1:0] drift_wide = {{(MARGIN_W - TOL_W) {1'b0}}, drift_limit};
  wire [MARGIN_W-1:0] early_margin = {{2{hd_after_start[31]}}, hd_after_start} + tolerance_wide;
  wire [MARGIN_W-1:0] late_margin = {{2{hd_before_end[31]}}, hd_before_end} + tolerance_wide;
  wire in_window = ~early_margin[MARGIN_W-1] & ~late_margin[MARGIN_W-1];
  wire [MARGIN_W-1:0] drift_up = {hd_rtt_change[DIFF_W-1], hd_rtt_change} - drift_wide;
  wire [MARGIN_W-1:0] drift_down = {hd_rtt_change[DIFF_W-1], hd_rtt_change} + drift_wide;
  /* verilator lint_on UNUSEDSIGNAL */
  wire drift_over = hd_rtt_valid & ((~drift_up[MARGIN_W-1] & (|drift_up)) | drift_down[MARGIN_W-1]);

  // A window placed after the head's table read leaves the head with the
  // previous window, so the head reads the window again before it is decided.
  assign hd_refresh = hd_valid & ~hd_repoll & (hd_active | hd_draining) & (hd_llid == hd_lc_llid) &
      hd_await & (hd_serial != hd_snap_serial);

  reg [OUT_W-1:0] outcome;

  always @(*) begin
    if (!hd_repoll) begin
      if (!(hd_active | hd_draining)) begin
        outcome = OUT_DROP_STATE;
      end else if (hd_llid != hd_lc_llid) begin
        outcome = OUT_DROP_LLID;
      end else if (!hd_await) begin
        outcome = OUT_DROP_TOKEN;
      end else if (!in_window) begin
        outcome = OUT_DROP_WINDOW;
      end else if (hd_draining) begin
        outcome = OUT_CLOSE;
      end else if (drift_over) begin
        outcome = OUT_QUARANTINE;
      end else begin
        outcome = OUT_GRANT;
      end
    end else if (hd_kind == `KD_KIND_START) begin
      // Unblock, time load and enable set START on every link, so most of
      // them are dropped here and must not move the drop counters.
      if (!hd_active || hd_busy || hd_await) begin
        outcome = OUT_IGNORE;
      end else begin
        outcome = OUT_GRANT;
      end
    end else begin
      if (!(hd_is_active | hd_draining | hd_quarantined)) begin
        outcome = OUT_DROP_STATE;
      end else if (!hd_await || hd_serial != hd_rp_serial) begin
        outcome = OUT_DROP_STALE;
      end else if (!hd_active) begin
        // A blocked ONU's or a quarantined link's window closes without a
        // grant, so the START after the unblock or the reranging finds the
        // link idle.
        outcome = OUT_CLOSE;
      end else begin
        outcome = OUT_GRANT;
      end
    end
  end

  assign hd_ready      = hd_valid & ~hd_refresh & ~reread_busy & ~dyn_wait & ~hd_fix;
  assign hd_grant      = (outcome == OUT_GRANT);
  assign hd_quarantine = (outcome == OUT_QUARANTINE);

  // DECISION OUTPUTS
  reg                   tk_valid_reg;
  reg                   tk_drain_reg;
  reg                   st_valid_reg;
  reg                   evt_valid_reg;
  reg  [`KD_LINK_W-1:0] out_link_reg;
  reg  [          31:0] evt_data_reg;
  reg  [  `KD_NCNT-1:0] cnt_reg;

  wire                  closes = (outcome == OUT_CLOSE) | hd_quarantine;
  wire                  taken = hd_grant | (outcome == OUT_CLOSE);
  wire                  hd_stale = (outcome == OUT_DROP_STALE);

  always @(posedge clk) begin
    if (!rst_n) begin
      tk_valid_reg  <= 1'b0;
      tk_drain_reg  <= 1'b0;
      st_valid_reg  <= 1'b0;
      evt_valid_reg <= 1'b0;
      cnt_reg       <= {`KD_NCNT{1'b0}};
    end else begin
      tk_valid_reg <= decide & (hd_grant | closes);
      tk_drain_reg <= closes;
      st_valid_reg <= decide & hd_quarantine;
      if (decide & hd_quarantine) begin
        evt_valid_reg <= 1'b1;
      end else if (evt_ready) begin
        evt_valid_reg <= 1'b0;
      end

      cnt_reg <= {`KD_NCNT{1'b0}};
      cnt_reg[`KD_C_RPT_ACCEPT] <= decide & ~hd_repoll & taken;
      cnt_reg[`KD_C_REPOLL] <= decide & hd_repoll & taken;
      cnt_reg[`KD_C_DROP_STATE] <= decide & (outcome == OUT_DROP_STATE);
      cnt_reg[`KD_C_DROP_LLID] <= decide & (outcome == OUT_DROP_LLID);
      cnt_reg[`KD_C_DROP_TOKEN] <= decide & (outcome == OUT_DROP_TOKEN);
      cnt_reg[`KD_C_DROP_WINDOW] <= decide & (outcome == OUT_DROP_WINDOW);
      cnt_reg[`KD_C_DROP_STALE] <= decide & hd_stale;
      cnt_reg[`KD_C_DROP_DRIFT] <= decide & hd_quarantine;
    end
  end

  always @(posedge clk) begin
    if (decide) begin
      out_link_reg <= hd_link;
    end
    if (decide & hd_quarantine) begin
      evt_data_reg <= {`KD_EVC_QUARANTINE, 4'd0, hd_measured_low, hd_link};
    end
  end

  assign tk_accept_valid = tk_valid_reg;
  assign tk_accept_link  = out_link_reg;
  assign tk_accept_drain = tk_drain_reg;
  assign st_wr_valid     = st_valid_reg;
  assign st_wr_link      = out_link_reg;
  assign st_wr_from      = `KD_ST_ACTIVE;
  assign st_wr_to        = `KD_ST_QUARANTINED;
  assign evt_valid       = evt_valid_reg;
  assign evt_data        = evt_data_reg;
  assign irq_quarantine  = st_valid_reg;
  assign cnt_inc         = cnt_reg;

endmodule
