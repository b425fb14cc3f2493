// Burst monitor: matches received segments to expected windows, retires windows and counts misses.
`include "kd_defs.vh"

module kd_bmon #(
    parameter NLINK = `KD_NLINK,
    parameter DEPTH = `KD_BMON_DEPTH,
    parameter JUDGE = `KD_BMON_JUDGE
) (
    input wire clk,
    input wire rst_n,
    input wire [`KD_TIME_W-1:0] now,
    input wire ctrl_enable,

    // PARAMETERS
    // Only the bank bit of the epoch and two parameters are read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`KD_EPOCH_W-1:0] epoch,
    input wire [  `KD_GP_VW-1:0] gp_bank0,
    input wire [  `KD_GP_VW-1:0] gp_bank1,
    /* verilator lint_on UNUSEDSIGNAL */

    // SEGMENTS
    // A follower is matched by its link like any window, so the continuation flag is not read.
    input  wire                 s_burst_tvalid,
    output wire                 s_burst_tready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`KD_REC_W-1:0] s_burst_tdata,
    /* verilator lint_on UNUSEDSIGNAL */

    // WINDOWS FROM THE TIMELINE AND THE GATE QUEUE
    input  wire                pw_valid,
    output wire                pw_ready,
    input  wire [`KD_PW_W-1:0] pw_data,
    input  wire                cx_valid,
    input  wire [`KD_CX_W-1:0] cx_data,
    input  wire                rc_valid,
    input  wire [`KD_CX_W-1:0] rc_data,
    input  wire                tl_restart,

    // LINK CONTEXT
    input  wire [ NLINK*`KD_ST_W-1:0] st_vec,
    input  wire [NLINK*`KD_ONU_W-1:0] onu_vec,
    output wire                       st_wr_valid,
    output wire [     `KD_LINK_W-1:0] st_wr_link,
    output wire [       `KD_ST_W-1:0] st_wr_from,
    output wire [       `KD_ST_W-1:0] st_wr_to,
    input  wire                       st_wr_taken,
    output wire                       block_valid,
    output wire [      `KD_ONU_W-1:0] block_onu,

    // RE-POLLS
    output wire                    rp_retire_valid,
    output wire [  `KD_LINK_W-1:0] rp_retire_link,
    output wire [`KD_SERIAL_W-1:0] rp_retire_serial,

    // RANGING AND STATISTICS
    output wire                disc_coll,
    output wire                us_valid,
    output wire [`KD_US_W-1:0] us_data,

    // STATUS
    output wire                evt_valid,
    input  wire                evt_ready,
    output wire [        31:0] evt_data,
    output wire                irq_rogue,
    output wire                irq_quarantine,
    output wire [`KD_NCNT-1:0] cnt_inc
);

  localparam TW = `KD_TIME_W;
  localparam AW = $clog2(DEPTH);
  localparam PW = AW + 1;
  localparam LINK_AW = $clog2(NLINK);
  localparam JUDGE_W = $clog2(JUDGE);
  localparam EVQ_DEPTH = 4;
  localparam EVQ_COUNT_W = $clog2(EVQ_DEPTH + 1);

  // SEQUENCER STATES
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_SEEK = 3'd1;  // compare the cursor window with the segment start
  localparam [2:0] ST_STEP = 3'd2;  // advance the cursor or go on to judge
  localparam [2:0] ST_DIFF = 3'd3;
  localparam [2:0] ST_TEST = 3'd4;
  localparam [2:0] ST_PICK = 3'd5;
  localparam [2:0] ST_ACT = 3'd6;

  // OUTCOMES
  localparam [2:0] OUT_NONE = 3'd0;
  localparam [2:0] OUT_ONTIME = 3'd1;
  localparam [2:0] OUT_EARLY = 3'd2;
  localparam [2:0] OUT_LATE = 3'd3;
  localparam [2:0] OUT_ROGUE = 3'd4;
  localparam [2:0] OUT_ROGUE_UNKNOWN = 3'd5;
  localparam [2:0] OUT_DISC_COLL = 3'd6;

  // PARAMETERS
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`KD_GP_VW-1:0] params = epoch[0] ? gp_bank1 : gp_bank0;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [15:0] timeout_reg;
  reg [7:0] limit_reg;

  always @(posedge clk) begin
    timeout_reg <= `KD_GP(params, `KD_GP_MISS_TMO, 16);
    limit_reg   <= `KD_GP(params, `KD_GP_MISS_LIMIT, 8);
  end

  // EXPECTED-WINDOW LIST
  wire head_pop;
  wire cur_advance;
  wire act_matched;
  reg [AW-1:0] outcome_addr_reg;
  wire h_exists;
  wire h_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`KD_PW_W-1:0] h_data;  // type, link, serial, end, grant and more only
  /* verilator lint_on UNUSEDSIGNAL */
  wire h_cancelled;
  wire h_matched;
  wire [AW-1:0] cur_addr;
  wire c0_exists;
  wire c0_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`KD_PW_W-1:0] c0_data;  // end and tolerance only
  /* verilator lint_on UNUSEDSIGNAL */
  wire c0_cancelled;
  wire c0_matched;
  wire [JUDGE-1:0] win_exists;
  wire [JUDGE-1:0] win_valid;
  wire [JUDGE*`KD_PW_W-1:0] win_data;
  wire [JUDGE-1:0] win_cancelled;
  wire [JUDGE-1:0] win_matched;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PW-1:0] list_count;  // read by the checker only
  /* verilator lint_on UNUSEDSIGNAL */

  kd_bmon_list #(
      .NLINK(NLINK),
      .DEPTH(DEPTH),
      .JUDGE(JUDGE)
  ) u_list (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (tl_restart),
      .pw_valid     (pw_valid),
      .pw_ready     (pw_ready),
      .pw_data      (pw_data),
      .cx_valid     (cx_valid),
      .cx_data      (cx_data),
      .rc_valid     (rc_valid),
      .rc_data      (rc_data),
      .head_pop     (head_pop),
      .cur_advance  (cur_advance),
      .match_valid  (act_matched),
      .match_addr   (outcome_addr_reg),
      .h_exists     (h_exists),
      .h_valid      (h_valid),
      .h_data       (h_data),
      .h_cancelled  (h_cancelled),
      .h_matched    (h_matched),
      .cur_addr     (cur_addr),
      .c0_exists    (c0_exists),
      .c0_valid     (c0_valid),
      .c0_data      (c0_data),
      .c0_cancelled (c0_cancelled),
      .c0_matched   (c0_matched),
      .win_exists   (win_exists),
      .win_valid    (win_valid),
      .win_data     (win_data),
      .win_cancelled(win_cancelled),
      .win_matched  (win_matched),
      .count        (list_count)
  );

  // RETIREMENT CHECK
  // The head's age is registered first and compared with the timeout in the next clock.
  reg [TW-1:0] age_reg;
  reg age_valid_reg;
  wire [TW-1:0] head_end = h_data[`KD_PW_END];

  always @(posedge clk) begin
    if (!rst_n) age_valid_reg <= 1'b0;
    else age_valid_reg <= h_exists & h_valid & ~head_pop & ~tl_restart;
    age_reg <= now - head_end;
  end

  wire retire_due = age_valid_reg & h_exists & h_valid & ($signed(
      age_reg
  ) > $signed(
      {16'd0, timeout_reg}
  ));

  // EVENT QUEUE
  // An operation starts only while the queue has room for every event still to come from
  // the operations in flight, so no event of this unit is ever lost.
  wire evq_push;
  wire [31:0] evq_push_data;
  /* verilator lint_off UNUSEDSIGNAL */
  wire evq_full;  // read by the checker only
  /* verilator lint_on UNUSEDSIGNAL */
  wire evq_empty;
  wire [EVQ_COUNT_W-1:0] evq_count;
  wire evq_room = evq_count < EVQ_DEPTH - 2;

  kd_fifo #(
      .DEPTH(EVQ_DEPTH),
      .WIDTH(32)
  ) u_evq (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (evq_push),
      .push_data(evq_push_data),
      .pop      (evt_ready & ~evq_empty),
      .head_data(evt_data),
      .count    (evq_count),
      .full     (evq_full),
      .empty    (evq_empty)
  );

  assign evt_valid = ~evq_empty;

  // SEQUENCER
  reg [2:0] state_reg;
  reg run_reg;
  wire idle = (state_reg == ST_IDLE);
  wire retire_go = idle & run_reg & retire_due & evq_room & ~tl_restart;

  assign s_burst_tready = rst_n & run_reg & idle & ~retire_due & evq_room & ~tl_restart;

  wire take = s_burst_tvalid & s_burst_tready;
  wire take_segment = take & ctrl_enable & (s_burst_tdata[`KD_B_TYPE] == `KD_BT_BURST);
  wire take_drop = take & ~take_segment;

  // SEGMENT
  reg [TW-1:0] seg_start_reg;
  reg [TW-1:0] seg_end_reg;
  reg [`KD_LINK_W-1:0] seg_link_reg;
  reg seg_known_reg;  // source decoded to a link of this build
  reg seg_good_reg;
  reg [`KD_Q_W-1:0] seg_used_reg;
  reg [`KD_ONU_W-1:0] seg_onu_reg;

  wire [`KD_LINK_W-1:0] in_link = s_burst_tdata[`KD_B_LINK];
  wire in_link_ok = ({{(32 - `KD_LINK_W) {1'b0}}, in_link} < NLINK);

  always @(posedge clk) begin
    if (take_segment) begin
      seg_start_reg <= s_burst_tdata[`KD_B_START];
      seg_end_reg   <= s_burst_tdata[`KD_B_END];
      seg_link_reg  <= in_link;
      seg_known_reg <= ~s_burst_tdata[`KD_B_UNKNOWN] & in_link_ok;
      seg_good_reg  <= (s_burst_tdata[`KD_B_STATUS] == `KD_BS_OK);
      seg_used_reg  <= s_burst_tdata[`KD_B_USED];
    end
    seg_onu_reg <= onu_vec[seg_link_reg[LINK_AW-1:0]*`KD_ONU_W+:`KD_ONU_W];
  end

  // CURSOR SEEK
  // The cursor passes every window whose E + T lies before the segment start, and every
  // matched or cancelled window that has ended by then. The second rule keeps a short
  // bundle follower within the two windows judged. T is the tolerance the window carries
  // from its placement clock, the value the timeline spaced it with.
  wire [TW-1:0] c0_end = c0_data[`KD_PW_END];
  wire [15:0] c0_tolerance = c0_data[`KD_PW_TOL];
  wire [TW-1:0] past_end = seg_start_reg - c0_end;
  wire c0_done = (c0_matched | c0_cancelled) & ~past_end[TW-1];
  wire c0_behind = ($signed(past_end) > $signed({16'd0, c0_tolerance})) | c0_done;
  reg seek_pass_reg;
  reg seek_done_reg;

  always @(posedge clk) begin
    seek_pass_reg <= c0_exists & c0_valid & c0_behind;
    seek_done_reg <= &(~win_exists | win_valid);
  end

  wire step = (state_reg == ST_STEP);
  assign cur_advance = step & seek_pass_reg & ~tl_restart;

  // WINDOW TESTS
  // Each window is first described by the segment start against S and E and the segment end
  // against S, and the differences are compared with the window's tolerance T in the
  // next clock. The cursor window and the one after it are judged whatever their spans,
  // every later window only when its span [S - T, E + T] holds the segment start.
  reg [JUDGE-1:0] t_disc_reg;
  reg [JUDGE-1:0] t_own_reg;
  reg [JUDGE-1:0] t_early_reg;
  reg [JUDGE-1:0] t_late_reg;
  reg [JUDGE-1:0] t_overlap_reg;
  reg [JUDGE-1:0] t_same_onu_reg;
  wire [JUDGE*AW-1:0] w_addr;
  wire [JUDGE-1:0] w_gate;
  wire [JUDGE*`KD_Q_W-1:0] w_grant;

  genvar w;
  generate
    for (w = 0; w < JUDGE; w = w + 1) begin : g_window
      localparam [AW-1:0] OFFSET = w;
      localparam ALWAYS_JUDGED = (w < 2);

      /* verilator lint_off UNUSEDSIGNAL */
      wire [`KD_PW_W-1:0] data = win_data[w*`KD_PW_W+:`KD_PW_W];  // serial, bundle and more not read
      /* verilator lint_on UNUSEDSIGNAL */
      wire present = win_exists[w] & win_valid[w];
      wire cancelled = win_cancelled[w];
      wire matched = win_matched[w];

      reg exists_reg;
      reg [`KD_GT_W-1:0] type_reg;
      reg [`KD_Q_W-1:0] grant_reg;
      reg own_reg;  // the segment's link, not cancelled and not yet matched
      reg same_onu_reg;
      reg cancelled_reg;
      reg [TW-1:0] start_diff_reg;
      reg [TW-1:0] end_diff_reg;
      reg [TW-1:0] after_end_reg;
      reg signed [TW:0] tol_pos_reg;
      reg signed [TW:0] tol_neg_reg;
      reg [AW-1:0] addr_reg;

      always @(posedge clk) begin
        if (state_reg == ST_DIFF) begin
          exists_reg <= present;
          type_reg <= data[`KD_PW_TYPE];
          grant_reg <= data[`KD_PW_GRANT];
          own_reg <= seg_known_reg & (data[`KD_PW_LINK] == seg_link_reg) & ~cancelled & ~matched;
          same_onu_reg <= seg_known_reg & (data[`KD_PW_ONU] == seg_onu_reg);
          cancelled_reg <= cancelled;
          start_diff_reg <= seg_start_reg - data[`KD_PW_START];
          end_diff_reg <= seg_end_reg - data[`KD_PW_START];
          after_end_reg <= seg_start_reg - data[`KD_PW_END];
          tol_pos_reg <= {17'd0, data[`KD_PW_TOL]};
          tol_neg_reg <= -{17'd0, data[`KD_PW_TOL]};
          addr_reg <= cur_addr + OFFSET;
        end
      end

      wire signed [TW:0] from_start = {start_diff_reg[TW-1], start_diff_reg};
      wire signed [TW:0] from_end = {after_end_reg[TW-1], after_end_reg};
      wire signed [TW:0] end_reach = {end_diff_reg[TW-1], end_diff_reg};
      wire is_disc = type_reg == `KD_GT_DISC;
      wire is_range = type_reg == `KD_GT_RANGE;
      wire early = from_start < tol_neg_reg;
      wire in_span = ~early & (from_end <= tol_pos_reg);
      wire judged = exists_reg & (ALWAYS_JUDGED | in_span);

      // A ranging window expects its segment anywhere up to its end.
      always @(posedge clk) begin
        if (state_reg == ST_TEST) begin
          t_disc_reg[w] <= judged & is_disc & (from_start >= 0) & (from_end < 0);
          t_own_reg[w] <= judged & ~is_disc & own_reg;
          t_early_reg[w] <= early;
          t_late_reg[w] <= is_range ? (from_end > tol_pos_reg) : (from_start > tol_pos_reg);
          t_overlap_reg[w] <= judged & ~cancelled_reg & (from_end < 0) & (end_reach > 0);
          t_same_onu_reg[w] <= same_onu_reg & ~is_disc;  // a discovery window names no ONU
        end
      end

      assign w_addr[w*AW+:AW] = addr_reg;
      assign w_gate[w] = type_reg == `KD_GT_GATE;
      assign w_grant[w*`KD_Q_W+:`KD_Q_W] = grant_reg;
    end
  endgenerate

  // SEGMENTS FROM BEFORE A TIME LOAD
  // After a load, a segment that matches no window and starts before the first window placed
  // since the load answers an old GATE and is ignored. The watch ends with the first segment
  // that starts at or after that window, because segments arrive in receive order.
  reg load_seen_reg;
  reg first_known_reg;
  reg [TW-1:0] first_start_reg;
  reg seg_stale_reg;
  wire [TW-1:0] from_first = seg_start_reg - first_start_reg;
  wire seg_stale = load_seen_reg & (~first_known_reg | from_first[TW-1]);

  always @(posedge clk) begin
    if (!rst_n) begin
      load_seen_reg   <= 1'b0;
      first_known_reg <= 1'b0;
    end else if (tl_restart) begin
      load_seen_reg   <= 1'b1;
      first_known_reg <= 1'b0;
    end else begin
      if (pw_valid && pw_ready && load_seen_reg && !first_known_reg) first_known_reg <= 1'b1;
      if (state_reg == ST_DIFF && first_known_reg && !seg_stale) load_seen_reg <= 1'b0;
    end
    if (pw_valid && pw_ready && !first_known_reg) first_start_reg <= pw_data[`KD_PW_START];
    if (state_reg == ST_DIFF) seg_stale_reg <= seg_stale;
  end

  // OUTCOME
  // The segment is judged against its first own window on time, or else its first own window.
  wire [JUDGE-1:0] own_ontime = t_own_reg & ~t_early_reg & ~t_late_reg;
  reg [JUDGE_W-1:0] pick;
  integer p;

  always @(*) begin
    pick = {JUDGE_W{1'b0}};
    for (p = JUDGE - 1; p >= 0; p = p - 1) if (t_own_reg[p]) pick = p[JUDGE_W-1:0];
    for (p = JUDGE - 1; p >= 0; p = p - 1) if (own_ontime[p]) pick = p[JUDGE_W-1:0];
  end

  reg [2:0] outcome;

  always @(*) begin
    outcome = OUT_NONE;
    if (|t_disc_reg) begin
      outcome = seg_good_reg ? OUT_NONE : OUT_DISC_COLL;
    end else if (|t_own_reg) begin
      if (t_early_reg[pick]) outcome = OUT_EARLY;
      else if (t_late_reg[pick]) outcome = OUT_LATE;
      else outcome = OUT_ONTIME;
    end else if (seg_stale_reg) begin
      outcome = OUT_NONE;
    end else if (!seg_known_reg) begin
      outcome = OUT_ROGUE_UNKNOWN;
    end else if (seg_good_reg && !(|(t_overlap_reg & t_same_onu_reg))) begin
      outcome = OUT_ROGUE;
    end
  end

  reg [2:0] outcome_reg;
  /* verilator lint_off UNUSEDSIGNAL */
  reg [JUDGE_W-1:0] outcome_pick_reg;  // read by the checker only
  /* verilator lint_on UNUSEDSIGNAL */
  reg outcome_gate_reg;
  reg [`KD_Q_W-1:0] outcome_grant_reg;

  always @(posedge clk) begin
    if (state_reg == ST_PICK) begin
      outcome_reg <= outcome;
      outcome_pick_reg <= pick;
      outcome_addr_reg <= w_addr[pick*AW+:AW];
      outcome_gate_reg <= w_gate[pick];
      outcome_grant_reg <= w_grant[pick*`KD_Q_W+:`KD_Q_W];
    end
  end

  // SEQUENCER UPDATE
  // A time load empties the list and drops the segment being judged without counting it.
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
      run_reg   <= 1'b0;
    end else begin
      run_reg <= 1'b1;
      if (tl_restart) begin
        state_reg <= ST_IDLE;
      end else begin
        case (state_reg)
          ST_IDLE: if (take_segment) state_reg <= ST_SEEK;
          ST_SEEK: state_reg <= ST_STEP;
          ST_STEP: begin
            if (seek_pass_reg) state_reg <= ST_SEEK;
            else if (seek_done_reg) state_reg <= ST_DIFF;
            else state_reg <= ST_SEEK;
          end
          ST_DIFF: state_reg <= ST_TEST;
          ST_TEST: state_reg <= ST_PICK;
          ST_PICK: state_reg <= ST_ACT;
          default: state_reg <= ST_IDLE;
        endcase
      end
    end
  end

  wire act = (state_reg == ST_ACT);
  assign act_matched = act & ((outcome_reg == OUT_ONTIME) | (outcome_reg == OUT_EARLY) |
      (outcome_reg == OUT_LATE));
  wire act_rogue = act & ((outcome_reg == OUT_ROGUE) | (outcome_reg == OUT_ROGUE_UNKNOWN));

  // RETIREMENT
  wire h_gate = h_data[`KD_PW_TYPE] == `KD_GT_GATE;
  wire retire_live = h_gate & ~h_cancelled;
  wire retire_miss = retire_live & ~h_matched;

  assign head_pop = retire_go;

  reg retire_valid_reg;
  reg [`KD_LINK_W-1:0] retire_link_reg;
  reg [`KD_SERIAL_W-1:0] retire_serial_reg;

  // A split part that is not the last one retires without a re-poll.
  always @(posedge clk) begin
    if (!rst_n) retire_valid_reg <= 1'b0;
    else retire_valid_reg <= retire_go & retire_live & ~h_data[`KD_PW_MORE];
    if (retire_go) begin
      retire_link_reg   <= h_data[`KD_PW_LINK];
      retire_serial_reg <= h_data[`KD_PW_SERIAL];
    end
  end

  // MISS COUNTS
  // A count is held at zero while its link is not ACTIVE, which clears it on entry to ACTIVE.
  reg miss_op_reg;
  reg miss_inc_reg;
  reg [`KD_LINK_W-1:0] miss_link_reg;
  reg [NLINK*8-1:0] miss_count_reg;
  wire [LINK_AW-1:0] miss_index = miss_link_reg[LINK_AW-1:0];
  wire [7:0] miss_old = miss_count_reg[miss_index*8+:8];
  wire [7:0] miss_new = ~miss_inc_reg ? 8'd0 : (miss_old == 8'hff) ? miss_old : miss_old + 8'd1;
  wire miss_active = st_vec[miss_index*`KD_ST_W+:`KD_ST_W] == `KD_ST_ACTIVE;

  always @(posedge clk) begin
    if (!rst_n) begin
      miss_op_reg <= 1'b0;
    end else begin
      miss_op_reg <= (retire_go & retire_miss) | act_matched;
    end
    if (retire_go) begin
      miss_inc_reg  <= 1'b1;
      miss_link_reg <= h_data[`KD_PW_LINK];
    end else if (act_matched) begin
      miss_inc_reg  <= outcome_reg != OUT_ONTIME;
      miss_link_reg <= seg_link_reg;
    end
  end

  genvar l;
  generate
    for (l = 0; l < NLINK; l = l + 1) begin : g_miss
      localparam [LINK_AW-1:0] LINK_ID = l;
      wire link_active = st_vec[l*`KD_ST_W+:`KD_ST_W] == `KD_ST_ACTIVE;
      always @(posedge clk) begin
        if (!rst_n || !link_active) miss_count_reg[l*8+:8] <= 8'd0;
        else if (miss_op_reg && miss_index == LINK_ID) miss_count_reg[l*8+:8] <= miss_new;
      end
    end
  endgenerate

  // QUARANTINE
  reg quar_valid_reg;
  reg [`KD_LINK_W-1:0] quar_link_reg;
  reg [7:0] quar_count_reg;

  always @(posedge clk) begin
    if (!rst_n) quar_valid_reg <= 1'b0;
    else quar_valid_reg <= miss_op_reg & miss_inc_reg & miss_active & (miss_new > limit_reg);
    quar_link_reg  <= miss_link_reg;
    quar_count_reg <= miss_new;
  end

  assign st_wr_valid = quar_valid_reg;
  assign st_wr_link = quar_link_reg;
  assign st_wr_from = `KD_ST_ACTIVE;
  assign st_wr_to = `KD_ST_QUARANTINED;

  wire quarantined = quar_valid_reg & st_wr_taken;

  // EVENTS
  wire [31:0] rogue_event = {
    `KD_EVC_ROGUE, 20'd0, (outcome_reg == OUT_ROGUE) ? {1'b0, seg_onu_reg} : 8'hff
  };
  wire [31:0] quar_event = {`KD_EVC_MISS_QUAR, 4'd0, 8'd0, quar_count_reg, quar_link_reg};

  assign evq_push = act_rogue | quarantined;
  assign evq_push_data = quarantined ? quar_event : rogue_event;

  // PULSES
  reg rogue_reg;
  reg block_reg;
  reg [`KD_ONU_W-1:0] block_onu_reg;
  reg coll_reg;
  reg quar_pulse_reg;
  reg [`KD_NCNT-1:0] cnt_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rogue_reg <= 1'b0;
      block_reg <= 1'b0;
      coll_reg <= 1'b0;
      quar_pulse_reg <= 1'b0;
      cnt_reg <= {`KD_NCNT{1'b0}};
    end else begin
      rogue_reg <= act_rogue;
      block_reg <= act & (outcome_reg == OUT_ROGUE);
      coll_reg <= act & (outcome_reg == OUT_DISC_COLL);
      quar_pulse_reg <= quarantined;

      cnt_reg <= {`KD_NCNT{1'b0}};
      cnt_reg[`KD_C_BURST_DROP] <= take_drop;
      cnt_reg[`KD_C_BURST_OK] <= act & (outcome_reg == OUT_ONTIME);
      cnt_reg[`KD_C_BURST_EARLY] <= act & (outcome_reg == OUT_EARLY);
      cnt_reg[`KD_C_BURST_LATE] <= act & (outcome_reg == OUT_LATE);
      cnt_reg[`KD_C_BURST_MISS] <= retire_go & retire_miss;
      cnt_reg[`KD_C_ROGUE] <= act_rogue;
      cnt_reg[`KD_C_MISS_QUAR] <= quarantined;
      cnt_reg[`KD_C_DISC_COLL] <= act & (outcome_reg == OUT_DISC_COLL);
    end
    block_onu_reg <= seg_onu_reg;
  end

  // WINDOW USE
  // A matched GATE window reports min(U, G) used and the rest wasted, and an unmatched one
  // that retires reports its whole grant wasted. One subtraction gives both.
  wire [`KD_Q_W:0] unused = {1'b0, outcome_grant_reg} - {1'b0, seg_used_reg};
  wire over_used = unused[`KD_Q_W];
  reg us_valid_reg;
  reg [`KD_US_W-1:0] us_reg;

  always @(posedge clk) begin
    if (!rst_n) us_valid_reg <= 1'b0;
    else us_valid_reg <= (act_matched & outcome_gate_reg) | (retire_go & retire_miss);
    us_reg <= {`KD_US_W{1'b0}};
    if (retire_go) begin
      us_reg[`KD_US_LINK]   <= h_data[`KD_PW_LINK];
      us_reg[`KD_US_USED]   <= {`KD_Q_W{1'b0}};
      us_reg[`KD_US_WASTED] <= h_data[`KD_PW_GRANT];
    end else begin
      us_reg[`KD_US_LINK]   <= seg_link_reg;
      us_reg[`KD_US_USED]   <= over_used ? outcome_grant_reg : seg_used_reg;
      us_reg[`KD_US_WASTED] <= over_used ? {`KD_Q_W{1'b0}} : unused[`KD_Q_W-1:0];
    end
  end

  assign rp_retire_valid = retire_valid_reg;
  assign rp_retire_link = retire_link_reg;
  assign rp_retire_serial = retire_serial_reg;
  assign block_valid = block_reg;
  assign block_onu = block_onu_reg;
  assign disc_coll = coll_reg;
  assign us_valid = us_valid_reg;
  assign us_data = us_reg;
  assign irq_rogue = rogue_reg;
  assign irq_quarantine = quar_pulse_reg;
  assign cnt_inc = cnt_reg;

endmodule
