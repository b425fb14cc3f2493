// Formal harness of kd_tl: no overlap, SEI order, time loads and one window per request, at 4 links.
`include "kd_defs.vh"

module kd_tl_fv (
    input wire                   clk,
    input wire                   rst_n,
    input wire                   mpcp_tick,
    input wire                   mpcp_load,
    input wire [ `KD_TIME_W-1:0] mpcp_load_time,
    input wire [`KD_EPOCH_W-1:0] epoch,
    input wire [           15:0] gate_lead,
    input wire [           15:0] mac_margin,
    input wire [ `KD_TIME_W-1:0] lookahead,
    input wire [   `KD_OP_W-1:0] onu0_op,
    input wire [   `KD_OP_W-1:0] onu1_op,
    input wire                   s_grant_valid,
    input wire [   `KD_GR_W-1:0] s_grant_data,
    input wire                   s_disc_valid,
    input wire [   `KD_GR_W-1:0] s_disc_data,
    input wire                   m_gq_ready,
    input wire                   pw_ready,
    input wire                   cx_valid,
    input wire [   `KD_CX_W-1:0] cx_data,
    input wire                   pr_valid,
    input wire [   `KD_PR_W-1:0] pr_data,
    input wire                   evt_ready
);

  localparam TW = `KD_TIME_W;

  reg [`KD_GP_VW-1:0] params;
  always @(*) begin
    params = {`KD_GP_VW{1'b0}};
    params[32*`KD_GP_GATE_LEAD+:16] = gate_lead;
    params[32*`KD_GP_MAC_MARGIN+:16] = mac_margin;
    params[32*`KD_GP_LOOKAHEAD+:32] = lookahead;
  end

  wire [TW-1:0] now;
  wire s_grant_ready;
  wire s_disc_ready;
  wire m_gq_valid;
  wire [`KD_QG_W-1:0] m_gq_data;
  wire pw_valid;
  wire [`KD_PW_W-1:0] pw_data;
  wire tl_restart;
  wire rq_end_valid;
  wire [`KD_EPOCH_W-1:0] rq_end_epoch;
  wire evt_valid;
  wire [31:0] evt_data;
  wire irq_overlap;
  wire rc_valid;
  wire [`KD_CX_W-1:0] rc_data;
  wire [`KD_NCNT-1:0] cnt_inc;
  wire close_hold;
  wire [`KD_TIME_W-1:0] wr_frame;
  wire mq_valid;
  wire [`KD_MQ_W-1:0] mq_data;
  wire lw_valid;
  wire [`KD_PW_W-1:0] lw_data;

  kd_tl dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .mpcp_tick     (mpcp_tick),
      .mpcp_load     (mpcp_load),
      .mpcp_load_time(mpcp_load_time),
      .now           (now),
      .epoch         (epoch),
      .gp_bank0      (params),
      .gp_bank1      (params),
      .s_grant_valid (s_grant_valid),
      .s_grant_ready (s_grant_ready),
      .s_grant_data  (s_grant_data),
      .s_disc_valid  (s_disc_valid),
      .s_disc_ready  (s_disc_ready),
      .s_disc_data   (s_disc_data),
      .m_gq_valid    (m_gq_valid),
      .m_gq_ready    (m_gq_ready),
      .m_gq_data     (m_gq_data),
      .pw_valid      (pw_valid),
      .pw_ready      (pw_ready),
      .pw_data       (pw_data),
      .cx_valid      (cx_valid),
      .cx_data       (cx_data),
      .pr_valid      (pr_valid),
      .pr_data       (pr_data),
      .rc_valid      (rc_valid),
      .rc_data       (rc_data),
      .ft_run        (1'b0),
      .ft            ({`KD_FT_W{1'b0}}),
      .close_hold    (close_hold),
      .wr_frame      (wr_frame),
      .msg_room      (1'b1),
      .m_mq_valid    (mq_valid),
      .m_mq_ready    (1'b0),
      .m_mq_data     (mq_data),
      .lw_valid      (lw_valid),
      .lw_data       (lw_data),
      .tl_restart    (tl_restart),
      .rq_end_valid  (rq_end_valid),
      .rq_end_epoch  (rq_end_epoch),
      .evt_valid     (evt_valid),
      .evt_ready     (evt_ready),
      .evt_data      (evt_data),
      .irq_overlap   (irq_overlap),
      .cnt_inc       (cnt_inc)
  );

  // RESET AND PARAMETERS
  reg started;
  reg tick_past;
  initial started = 1'b0;

  reg [15:0] lead_first;
  reg [15:0] margin_first;
  reg [TW-1:0] lookahead_first;
  reg [`KD_OP_W-1:0] onu0_first;
  reg [`KD_OP_W-1:0] onu1_first;

  always @(posedge clk) begin
    started <= 1'b1;
    tick_past <= mpcp_tick;
    lead_first <= gate_lead;
    margin_first <= mac_margin;
    lookahead_first <= lookahead;
    onu0_first <= onu0_op;
    onu1_first <= onu1_op;
  end

  // The ONU registers are held for the whole run, so both windows of a bundle see the
  // same laser-off and guard.
  function automatic small_op(input [`KD_OP_W-1:0] op);
    small_op = op[`KD_OP_GUARD] < 16'd4 && op[`KD_OP_RPT] < 16'd4 && op[`KD_OP_LON] < 16'd4 &&
        op[`KD_OP_LOFF] < 16'd4 && op[`KD_OP_SYNC] < 16'd4;
  endfunction

  always @(*) begin
    if (!started) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
      assume (gate_lead == lead_first && mac_margin == margin_first);
      assume (lookahead == lookahead_first);
      assume (onu0_op == onu0_first && onu1_op == onu1_first);
    end
    if (tick_past) assume (!mpcp_tick);
    assume (gate_lead < 16'd32 && mac_margin + `KD_TL_OUT_LAT_TQ <= gate_lead);
    assume (lookahead < 32'd64);
    assume (small_op(onu0_op) && small_op(onu1_op));
    if (cx_valid) assume (cx_data[`KD_CX_LINK] < 8'd4 && cx_data[`KD_CX_SERIAL] < 8'd4);
    if (pr_valid) assume (pr_data[`KD_PR_LINK] < 8'd4 && pr_data[`KD_PR_SERIAL] < 8'd4);
  end

  // REQUESTS
  // Four links on two ONUs, with small grants and round trips.
  function automatic legal(input [`KD_GR_W-1:0] r);
    legal = r[`KD_GR_LINK] < 8'd4 && r[`KD_GR_ONU] == {1'b0, r[`KD_GR_LINK] >> 1} &&
        r[`KD_GR_GRANT] < 24'd16 && r[`KD_GR_RTT] < 16'd16 &&
        r[`KD_GR_OP] == (r[`KD_GR_LINK] < 8'd2 ? onu0_op : onu1_op) &&
        r[`KD_GR_TYPE] >= `KD_GT_GATE && r[`KD_GR_TYPE] <= `KD_GT_DEREGISTER &&
        r[`KD_GR_LLID] == 0 && r[`KD_GR_CYCLE] == 0 && r[`KD_GR_SERIAL] < 8'd4;
  endfunction

  reg grant_held;
  reg [`KD_GR_W-1:0] grant_last;
  reg disc_held;
  reg [`KD_GR_W-1:0] disc_last;

  always @(posedge clk) begin
    grant_held <= rst_n & s_grant_valid & ~s_grant_ready;
    grant_last <= s_grant_data;
    disc_held  <= rst_n & s_disc_valid & ~s_disc_ready;
    disc_last  <= s_disc_data;
  end

  always @(*) begin
    if (s_grant_valid) assume (legal(s_grant_data) && s_grant_data[`KD_GR_TYPE] == `KD_GT_GATE);
    if (s_disc_valid) assume (legal(s_disc_data) && s_disc_data[`KD_GR_TYPE] != `KD_GT_GATE);
    if (grant_held) assume (s_grant_valid && s_grant_data == grant_last);
    if (disc_held) assume (s_disc_valid && s_disc_data == disc_last);
  end

  // REQUEST TRACKING
  wire taking_disc = s_disc_valid & s_disc_ready;
  wire take = taking_disc | (s_grant_valid & s_grant_ready);
  wire [`KD_GR_W-1:0] taken = taking_disc ? s_disc_data : s_grant_data;
  wire [`KD_OP_W-1:0] taken_op = taken[`KD_GR_OP];
  wire [`KD_GT_W-1:0] taken_type = taken[`KD_GR_TYPE];
  wire pw_fire = pw_valid & pw_ready;
  wire gq_fire = m_gq_valid & m_gq_ready;

  reg busy;
  reg window;
  reg announced;
  reg [`KD_OH_W:0] clear_ovh;

  always @(posedge clk) begin
    if (!rst_n) begin
      busy <= 1'b0;
      announced <= 1'b0;
    end else if (take) begin
      busy <= 1'b1;
      window <= (taken_type != `KD_GT_REGISTER) & (taken_type != `KD_GT_DEREGISTER);
      announced <= 1'b0;
      clear_ovh <= {1'b0, taken_op[`KD_OP_LOFF]} + {1'b0, taken_op[`KD_OP_GUARD]};
    end else begin
      if (gq_fire) busy <= 1'b0;
      if (pw_fire) announced <= 1'b1;
    end
  end

  // WINDOW HISTORY
  // The last two windows are kept so that a reclaimed tail can be rolled back. A window
  // that ended 2^30 TQ ago is forgotten before its time wraps.
  reg prev_valid;
  reg prev_named;  // the last window can still be reclaimed
  reg [TW-1:0] prev_end;
  reg [TW-1:0] prev_clear;
  reg [`KD_GT_W-1:0] prev_type;
  reg [`KD_LINK_W-1:0] prev_link;
  reg [`KD_SERIAL_W-1:0] prev_serial;
  reg older_valid;
  reg [TW-1:0] older_end;
  reg [TW-1:0] older_clear;

  wire [TW-1:0] new_start = pw_data[`KD_PW_START];
  wire [TW-1:0] new_end = pw_data[`KD_PW_END];
  wire [TW-1:0] gap_clear = new_start - prev_clear;
  wire [TW-1:0] gap_end = new_start - prev_end;

  // A cancel rolls back the window it names by type, link and serial, and only while
  // no later request has been taken.
  wire rollback = cx_valid & ~busy & prev_named & (cx_data[`KD_CX_TYPE] == prev_type) &
      (cx_data[`KD_CX_LINK] == prev_link) & (cx_data[`KD_CX_SERIAL] == prev_serial);

  wire [TW-1:0] prev_behind = prev_clear - now;
  wire [TW-1:0] older_behind = older_clear - now;
  wire prev_old = (prev_behind[TW-1:TW-2] == 2'b10);
  wire older_old = (older_behind[TW-1:TW-2] == 2'b10);

  always @(posedge clk) begin
    if (!rst_n || mpcp_load || tl_restart) begin
      prev_valid  <= 1'b0;
      prev_named  <= 1'b0;
      older_valid <= 1'b0;
    end else if (pw_fire) begin
      prev_valid <= 1'b1;
      prev_named <= 1'b1;
      prev_end <= new_end;
      prev_clear <= new_end + {15'd0, clear_ovh};
      prev_type <= pw_data[`KD_PW_TYPE];
      prev_link <= pw_data[`KD_PW_LINK];
      prev_serial <= pw_data[`KD_PW_SERIAL];
      older_valid <= prev_valid & ~prev_old;
      older_end <= prev_end;
      older_clear <= prev_clear;
    end else if (rollback) begin
      prev_valid <= older_valid & ~older_old;
      prev_named <= 1'b0;
      prev_end <= older_end;
      prev_clear <= older_clear;
      older_valid <= 1'b0;
    end else begin
      if (prev_old) prev_valid <= 1'b0;
      if (older_old) older_valid <= 1'b0;
    end
  end

  // The timeline holds a request for less than 2^27 TQ.
  reg [TW-1:0] taken_time;
  wire [TW-1:0] request_age = now - taken_time;

  always @(posedge clk) begin
    if (mpcp_load) taken_time <= mpcp_load_time;
    else if (take) taken_time <= now;
  end

  always @(*) begin
    if (rst_n && started) begin
      if (busy) assume (request_age < 32'h0800_0000);
    end
  end

  // PAST VALUES
  reg past_valid;
  reg rollback_past;
  reg [`KD_CX_W-1:0] rollback_data;
  reg restart_past;
  reg [TW-1:0] sei_past;

  always @(posedge clk) begin
    past_valid <= rst_n;
    rollback_past <= rst_n & rollback & ~mpcp_load;
    rollback_data <= cx_data;
    restart_past <= tl_restart;
    sei_past <= dut.sei_reg;
  end

  // TIME LOAD
  // SEI keeps its distance ahead of now, so the first window after a load starts no
  // earlier than the last one before it ends with its laser-off and guard, both taken
  // on the new time base. A second load in the clock after keeps the same distance.
  // The value SEI takes is checked in simulation (kd_tl_chk), because its adders
  // slow the proof down.
  reg order_valid;
  reg [TW-1:0] order_bound;

  wire [TW-1:0] sei_lead = dut.sei_reg - now;
  wire [TW-1:0] order_base = prev_valid ? prev_clear : order_bound;
  wire [TW-1:0] order_lead = order_base - now;
  wire [TW-1:0] order_kept = order_lead[TW-1] ? {TW{1'b0}} : order_lead;
  wire [TW-1:0] order_gap = new_start - order_bound;
  wire [TW-1:0] order_ahead = order_bound - now;

  always @(posedge clk) begin
    if (!rst_n) begin
      order_valid <= 1'b0;
    end else begin
      if (mpcp_load) begin
        order_valid <= prev_valid | order_valid;
        order_bound <= mpcp_load_time + order_kept;
      end else if (pw_fire || order_ahead[TW-1]) begin
        order_valid <= 1'b0;
      end
    end
  end

  wire [TW-1:0] sei_step = dut.sei_reg - sei_past;
  wire [TW-1:0] sei_place_step = dut.sei_new - dut.sei_reg;

  // PROPERTIES
  always @(*) begin
    if (rst_n && started) begin
      // windows never overlap, and the overlap guard never has to act
      if (pw_fire && prev_valid)
        assert (!gap_clear[TW-1] || (pw_data[`KD_PW_BUNDLE] && !gap_end[TW-1]));
      assert (!irq_overlap);

      // SEI moves back only by a reclaim or a time load
      if (past_valid && !restart_past && !rollback_past) assert (!sei_step[TW-1]);
      if (pw_fire && order_valid) assert (!order_gap[TW-1]);
      if (dut.place) assert (!sei_place_step[TW-1]);

      // a reclaim happens exactly when the last window is cancelled while idle
      assert (rc_valid == rollback_past);
      if (rc_valid) assert (rc_data == rollback_data);

      // one request at a time, and exactly one window out for each window request
      if (busy) assert (!take);
      if (pw_valid) assert (busy && window && !announced);
      if (gq_fire) assert (busy && (!window || announced || pw_fire));

      if (gq_fire && window)
        assert (m_gq_data[`KD_QG_LENGTH] == pw_data[`KD_PW_END] - pw_data[`KD_PW_START]);
    end
  end

  // REACHABILITY
  reg after_rollback;
  reg after_load;  // a window request was under way at a time load

  always @(posedge clk) begin
    if (!rst_n || mpcp_load) after_rollback <= 1'b0;
    else if (rollback) after_rollback <= 1'b1;
    if (!rst_n) after_load <= 1'b0;
    else if (mpcp_load && busy && window) after_load <= 1'b1;
  end

  always @(*) begin
    if (rst_n && started) begin
      cover (pw_fire && prev_valid && !pw_data[`KD_PW_BUNDLE]);
      cover (pw_fire && prev_valid && pw_data[`KD_PW_BUNDLE]);
      cover (pw_fire && after_rollback);
      cover (pw_fire && after_rollback && prev_valid);  // a third window after a reclaim
      cover (rc_valid && busy);
      cover (pw_fire && after_load);
      cover (pw_fire && order_valid && order_gap != 0);
      cover (mpcp_load && !restart_past && !sei_lead[TW-1] && sei_lead != 0);
    end
  end

  // HISTORY AGAINST THE TIMELINE STATE
  wire [TW-1:0] prev_ovh = prev_clear - prev_end;

  always @(*) begin
    if (rst_n && started) begin
      assert (busy == (dut.state_reg != 3'd0));
      if (!busy) assert (!dut.pw_pending_reg);
      if (busy && announced) assert (dut.state_reg == 3'd7 && !dut.pw_pending_reg);
      if (dut.state_reg == 3'd7) begin
        assert (window ? (announced || dut.pw_pending_reg) : !dut.pw_pending_reg);
        if (window)
          assert (dut.qg_reg[`KD_QG_LENGTH] == dut.pw_reg[`KD_PW_END] - dut.pw_reg[`KD_PW_START]);
      end
      if (dut.tail_valid_reg) assert (dut.sei_reg == dut.tail_clear_reg);
      if (dut.saved_valid_reg) assert (dut.saved_sei_reg == dut.saved_clear_reg);
      if (prev_valid) assert (prev_ovh < 32'd8);
      if (older_valid) assert (older_clear - older_end < 32'd8);
      if (!dut.pw_pending_reg) begin
        assert (dut.last_valid_reg == prev_named);
        if (dut.tail_valid_reg)
          assert (prev_valid && prev_end == dut.tail_end_reg && prev_clear == dut.tail_clear_reg);
      end else if (dut.saved_valid_reg) begin
        assert (prev_valid && prev_end == dut.saved_end_reg && prev_clear == dut.saved_clear_reg);
      end
    end
  end

  // INDUCTION INVARIANTS
  // Times are compared as signed distances, which hold only while every time kept lies
  // within 2^30 TQ of now. These assertions keep them there and tie the timeline's
  // pipeline registers to the request and to the windows behind it.
  localparam [2:0] S_IDLE = 3'd0;
  localparam [2:0] S_REACH = 3'd3;
  localparam [2:0] S_START = 3'd4;
  localparam [2:0] S_END = 3'd5;
  localparam [2:0] S_COMMIT = 3'd6;
  localparam [2:0] S_EMIT = 3'd7;

  wire [2:0] state = dut.state_reg[2:0];
  wire placed = (state == S_EMIT) & dut.pw_pending_reg;  // placed and not yet announced
  wire restarting = dut.restart_reg;

  function automatic [`KD_OP_W-1:0] onu_op(input [`KD_ONU_W-1:0] onu);
    onu_op = onu[0] ? onu1_op : onu0_op;
  endfunction

  function automatic [`KD_OH_W:0] clear_of(input [`KD_ONU_W-1:0] onu);
    reg [`KD_OP_W-1:0] op;
    begin
      op = onu_op(onu);
      clear_of = {1'b0, op[`KD_OP_LOFF]} + {1'b0, op[`KD_OP_GUARD]};
    end
  endfunction

  // a time no further than 2^29 TQ behind now and 2^9 TQ ahead of it
  function automatic near(input [TW-1:0] value, input [TW-1:0] base);
    reg [TW-1:0] diff;
    begin
      diff = value - base;
      near = $signed(diff) > -32'sd536870912 && $signed(diff) < 32'sd512;
    end
  endfunction

  // the longest a request is held, and a few clocks
  localparam [TW-1:0] LAG = 32'h0800_0004;

  // a time at most limit TQ behind base
  function automatic lags(input [TW-1:0] value, input [TW-1:0] base, input [TW-1:0] limit);
    reg [TW-1:0] diff;
    begin
      diff = value - base;
      lags = $signed(diff) >= -$signed(limit);
    end
  endfunction

  function automatic not_before(input [TW-1:0] value, input [TW-1:0] base);
    reg [TW-1:0] diff;
    begin
      diff = value - base;
      not_before = !diff[TW-1];
    end
  endfunction

  wire [`KD_OP_W-1:0] req_op = onu_op(dut.req_onu_reg);
  wire [`KD_OH_W:0] req_clear = clear_of(dut.req_onu_reg);
  wire [TW-1:0] snap_age = now - dut.now_snap_reg;
  wire [TW-1:0] snap_after_take = dut.now_snap_reg - taken_time;
  wire [`KD_Q_W+1:0] window_len = dut.follower_reg ? dut.data_len_reg : dut.len_lead_reg;
  wire [TW-1:0] start_ahead = dut.start_reg - dut.now_snap_reg;
  wire [TW-1:0] end_ahead = dut.end_reg - now;
  wire [TW-1:0] sei_before = placed ? dut.saved_sei_reg : dut.sei_reg;

  always @(*) begin
    if (rst_n && started) begin
      // control
      assert (dut.state_reg <= 4'd7);
      assert (!dut.overlap_pulse_reg && !dut.evt_valid_reg);
      assert (dut.tolerance_reg == 16'd0);
      if (dut.pw_pending_reg) assert (busy && window);
      if (dut.pw_pending_reg && !placed) begin
        assert (!dut.tail_valid_reg && !dut.saved_valid_reg && !dut.last_valid_reg);
        assert (!prev_valid && !prev_named);
      end
      if (busy) begin
        assert (window == !dut.req_message_reg);
        assert (dut.req_type_reg >= `KD_GT_GATE && dut.req_type_reg <= `KD_GT_DEREGISTER);
        assert (dut.req_message_reg == (dut.req_type_reg >= `KD_GT_REGISTER));
        assert (dut.req_link_reg < 8'd4 && dut.req_onu_reg == {1'b0, dut.req_link_reg[7:1]});
        assert (dut.req_grant_reg < 24'd16 && dut.req_rtt_reg < 16'd16);
        assert (dut.gate_lead_reg == gate_lead && dut.mac_margin_reg == mac_margin);
        assert (dut.lookahead_reg == lookahead);
        assert (dut.laser_on_reg == req_op[`KD_OP_LON] && dut.sync_reg == req_op[`KD_OP_SYNC]);
        assert (dut.report_reg == req_op[`KD_OP_RPT] && dut.laser_off_reg == req_op[`KD_OP_LOFF]);
        assert (dut.guard_reg == req_op[`KD_OP_GUARD] && clear_ovh == req_clear);
        if (!window) assert (state == S_EMIT);
        if (!restarting) assert (not_before(dut.sei_reg, taken_time));
        if (dut.last_valid_reg) assert (not_before(dut.saved_sei_reg, taken_time));
        if (dut.tail_valid_reg) assert (not_before(dut.tail_end_reg, taken_time));
        if (dut.saved_valid_reg) assert (not_before(dut.saved_end_reg, taken_time));
      end else begin
        if (!restarting) assert (lags(dut.sei_reg, now, LAG + 1));
        if (dut.last_valid_reg) assert (lags(dut.saved_sei_reg, now, LAG));
        if (dut.tail_valid_reg) assert (lags(dut.tail_end_reg, now, LAG + 1));
        if (dut.saved_valid_reg) assert (lags(dut.saved_end_reg, now, LAG));
      end
      if (state >= 3'd2 && state != S_EMIT || placed) begin
        assert (!snap_age[TW-1] && !snap_after_take[TW-1]);
        assert (snap_after_take <= request_age);
      end

      // placement pipeline
      if (state >= S_REACH && (state != S_EMIT || placed)) begin
        assert (dut.t_reg == dut.now_snap_reg + {16'd0, gate_lead});
        assert (dut.start_ovh_reg == {1'b0, dut.laser_on_reg} + {1'b0, dut.sync_reg});
        assert (dut.data_len_reg == {2'd0, dut.req_grant_reg} + {10'd0, dut.report_reg});
        assert (dut.clear_ovh_reg == clear_ovh);
      end
      if (state >= S_START && (state != S_EMIT || placed)) begin
        assert (dut.reach_reg == dut.t_reg + {16'd0, dut.req_rtt_reg});
        assert (dut.len_lead_reg == dut.data_len_reg + {8'd0, dut.start_ovh_reg});
        if (state == S_START) begin
          assert (not_before(dut.floor_reg, dut.sei_reg) && near(dut.floor_reg, now));
        end
      end
      if (state >= S_END && (state != S_EMIT || placed)) begin
        if (dut.follower_reg) begin
          assert (dut.start_reg == (placed ? dut.saved_end_reg : dut.tail_end_reg));
          assert (placed ? dut.saved_valid_reg && dut.saved_onu_reg == dut.req_onu_reg :
                           dut.tail_valid_reg && dut.tail_onu_reg == dut.req_onu_reg);
        end else begin
          assert (not_before(dut.start_reg, sei_before));
        end
        if (!dut.timeline_set_reg) assert (not_before(dut.reach_reg, dut.start_reg));
        if (!dut.follower_reg) assert (not_before(dut.start_reg, dut.reach_reg));
        assert (near(dut.start_reg, now));
      end
      if (state >= S_COMMIT && (state != S_EMIT || placed)) begin
        assert (dut.end_reg == dut.start_reg + {6'd0, window_len} && dut.end_tol_reg == dut.end_reg);
        assert (!dut.overlap_reg);
        if (!dut.hold_reg) begin
          assert ($signed(start_ahead) < 32'sd64);
          assert (lags(dut.end_reg, now, 32'h2000_0000) && $signed(end_ahead) < 32'sd256);
        end
        if (state == S_COMMIT) begin
          assert (dut.hold_reg == (dut.timeline_set_reg & dut.too_far));
          assert (dut.xmit_reg == dut.start_reg - {16'd0, dut.bundle_rtt});
        end
      end

      // the window placed
      if (placed) begin
        assert (dut.pw_reg[`KD_PW_START] == dut.start_reg && dut.pw_reg[`KD_PW_END] == dut.end_reg);
        assert (dut.pw_reg[`KD_PW_BUNDLE] == dut.follower_reg);
        assert (dut.pw_reg[`KD_PW_TYPE] == dut.req_type_reg);
        assert (dut.pw_reg[`KD_PW_LINK] == dut.req_link_reg);
        assert (dut.pw_reg[`KD_PW_SERIAL] == dut.req_serial_reg);
        assert (dut.sei_reg == dut.end_reg + {15'd0, clear_ovh});
        assert (dut.tail_valid_reg && dut.tail_end_reg == dut.end_reg);
        assert (dut.tail_onu_reg == dut.req_onu_reg);
        assert (dut.last_valid_reg && dut.last_type_reg == dut.req_type_reg);
        assert (dut.last_link_reg == dut.req_link_reg && dut.last_serial_reg == dut.req_serial_reg);
        assert (not_before(dut.sei_reg, dut.saved_sei_reg));
      end

      // timeline state
      if (!restarting) assert (near(dut.sei_reg, now));
      if (restarting) begin
        assert (dut.load_gap_reg < 32'd512);
        assert (state == S_IDLE || state == 3'd1 || state == S_EMIT && !dut.pw_pending_reg);
        assert (!dut.tail_valid_reg && !dut.saved_valid_reg && !dut.last_valid_reg);
        assert (!prev_valid && !prev_named && !older_valid);
      end
      if (dut.tail_valid_reg) begin
        assert (near(dut.tail_end_reg, now) && dut.tail_clear_reg - dut.tail_end_reg ==
                {15'd0, clear_of(dut.tail_onu_reg)});
      end
      if (dut.saved_valid_reg) begin
        assert (near(dut.saved_end_reg, now) && dut.saved_clear_reg - dut.saved_end_reg ==
                {15'd0, clear_of(dut.saved_onu_reg)});
        assert (dut.last_valid_reg);
      end
      if (dut.last_valid_reg) begin
        assert (near(dut.saved_sei_reg, now));
      end

      // windows kept by the harness
      if (prev_valid) begin
        assert ($signed(prev_behind) >= -32'sd1073741825 && $signed(prev_behind) < 32'sd512);
        assert (not_before(sei_before, prev_clear));
      end
      if (older_valid) begin
        assert ($signed(older_behind) >= -32'sd1073741825 && $signed(older_behind) < 32'sd512);
        assert (prev_valid && prev_named && not_before(prev_clear, older_clear));
      end
      if (!dut.pw_pending_reg) begin
        if (prev_named) begin
          assert (dut.last_type_reg == prev_type && dut.last_link_reg == prev_link);
          assert (dut.last_serial_reg == prev_serial);
          if (older_valid) assert (not_before(dut.saved_sei_reg, older_clear));
        end
        if (dut.saved_valid_reg)
          assert (older_valid && older_end == dut.saved_end_reg && older_clear == dut.saved_clear_reg);
      end
      if (prev_valid) assert (prev_clear - prev_end < 32'd8);

      // time loads
      if (order_valid) begin
        assert (!prev_valid && $signed(order_ahead) >= -32'sd1 && $signed(order_ahead) < 32'sd512);
        if (!placed) assert (!dut.last_valid_reg);
        if (restarting) assert (not_before(now + dut.load_gap_reg, order_bound));
        else assert (not_before(sei_before, order_bound));
      end
    end
  end

  // SPACING RING
  // An entry is dropped once 2^30 TQ behind now, and the sweep reaches it within eight
  // clocks, so it can lag that by one TQ for every clock since the sweep last read it.
  wire [2:0] ring_newest = dut.ring_next_reg - 3'd1;
  wire [TW-1:0] bound_behind = dut.bound_reg - now;

  genvar r;
  generate
    for (r = 0; r < 8; r = r + 1) begin : ring
      wire [TW-1:0] behind = dut.ring_reach_reg[r] - now;
      wire [2:0] since = dut.ring_sweep_reg - r[2:0] - 3'd1;
      wire [TW-1:0] lowest = 32'hc000_0000 - {29'd0, since} - 32'd1;
      wire live = rst_n && started && dut.ring_live_reg[r];
      always @(*) begin
        if (live && ring_newest == r) assert (dut.newest_reach_reg == dut.ring_reach_reg[r]);
        if (live) assert ($signed(behind) < 32'sd256);
        if (live) assert ($signed(behind) >= $signed(lowest));
      end
    end
  endgenerate

  always @(*) begin
    if (rst_n && started && dut.bound_valid_reg)
      assert ($signed(bound_behind) >= -32'sd1073741840 && $signed(bound_behind) < 32'sd260);
  end

endmodule
