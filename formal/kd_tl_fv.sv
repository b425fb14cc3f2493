// Formal harness of kd_tl: no overlap, SEI order, time loads and one window per request, at 4 links.
`include "kd_defs.vh"

module kd_tl_fv #(
    parameter PLAIN = 0  // no time loads or presentations, and every output taken at once
) (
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
    if (PLAIN) assume (!mpcp_load && !pr_valid && pw_ready && m_gq_ready && evt_ready);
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
  // The last two windows are kept so that a reclaimed tail can be rolled back.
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
      older_valid <= prev_valid;
      older_end <= prev_end;
      older_clear <= prev_clear;
    end else if (rollback) begin
      prev_valid <= older_valid;
      prev_named <= 1'b0;
      prev_end <= older_end;
      prev_clear <= older_clear;
      older_valid <= 1'b0;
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

  always @(posedge clk) begin
    if (!rst_n) begin
      order_valid <= 1'b0;
    end else begin
      if (mpcp_load) begin
        order_valid <= prev_valid | order_valid;
        order_bound <= mpcp_load_time + order_kept;
      end else if (pw_fire) begin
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
  reg plain_run;  // no time load or presentation yet, and every output taken at once
  reg after_load;  // a window request was under way at a time load

  always @(posedge clk) begin
    if (!rst_n || mpcp_load) after_rollback <= 1'b0;
    else if (rollback) after_rollback <= 1'b1;
    if (!rst_n) plain_run <= 1'b1;
    else if (mpcp_load || pr_valid || !pw_ready || !m_gq_ready || !evt_ready) plain_run <= 1'b0;
    if (!rst_n) after_load <= 1'b0;
    else if (mpcp_load && busy && window) after_load <= 1'b1;
  end

  always @(*) begin
    if (rst_n && started) begin
      cover (pw_fire && prev_valid && !pw_data[`KD_PW_BUNDLE]);
      cover (pw_fire && prev_valid && pw_data[`KD_PW_BUNDLE]);
      cover (pw_fire && after_rollback);
      // a third window against the one a reclaim restored, as the deep task runs
      cover (pw_fire && after_rollback && prev_valid && plain_run);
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
      if (!dut.pw_pending_reg) begin
        assert (dut.last_valid_reg == prev_named);
        if (dut.tail_valid_reg)
          assert (prev_valid && prev_end == dut.tail_end_reg && prev_clear == dut.tail_clear_reg);
      end else if (dut.saved_valid_reg) begin
        assert (prev_valid && prev_end == dut.saved_end_reg && prev_clear == dut.saved_clear_reg);
      end
    end
  end

endmodule
