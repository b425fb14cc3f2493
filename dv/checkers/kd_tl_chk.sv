// Bound checker of the grant timeline: stream rules and window overlap.
`include "kd_defs.vh"

module kd_tl_chk #(
    parameter FRAMED = 0,
    parameter TW = `KD_TIME_W
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    mpcp_load,
    input logic [          TW-1:0] mpcp_load_time,
    input logic [          TW-1:0] now,
    input logic                    s_grant_valid,
    input logic                    s_grant_ready,
    input logic [    `KD_GR_W-1:0] s_grant_data,
    input logic                    s_disc_valid,
    input logic                    s_disc_ready,
    input logic [    `KD_GR_W-1:0] s_disc_data,
    input logic                    m_gq_valid,
    input logic                    m_gq_ready,
    input logic [    `KD_QG_W-1:0] m_gq_data,
    input logic                    pw_valid,
    input logic                    pw_ready,
    input logic [    `KD_PW_W-1:0] pw_data,
    input logic                    cx_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [    `KD_CX_W-1:0] cx_data,          // type, link and serial only
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                    rc_valid,
    input logic [    `KD_CX_W-1:0] rc_data,
    input logic                    tl_restart,
    input logic                    rq_end_valid,
    input logic                    evt_valid,
    input logic                    evt_ready,
    input logic [            31:0] evt_data,
    input logic                    ft_run,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [    `KD_FT_W-1:0] ft,               // number not read
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                    close_hold,
    input logic                    m_mq_valid,
    input logic                    m_mq_ready,
    input logic [    `KD_MQ_W-1:0] m_mq_data,
    input logic                    lw_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [    `KD_PW_W-1:0] lw_data,          // end only
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [          TW-1:0] wr_frame,
    input logic [          TW-1:0] sei_reg,
    input logic [          TW-1:0] tail_end_reg,
    input logic                    place,
    input logic                    hand,
    input logic [          TW-1:0] sei_new,
    input logic                    placed_follower,
    input logic                    start_step,
    input logic                    commit_step,
    input logic                    can_follow,
    input logic                    snap,
    input logic [            15:0] rx_tolerance,
    input logic                    floor_later,
    input logic                    floor_is_bound,
    input logic                    tail_bound_ok,
    input logic                    part_to_bound,
    input logic                    req_bundle,
    input logic                    req_gate,
    input logic                    tail_same_onu,
    input logic                    tail_reachable,
    input logic                    lead_ok,
    input logic                    follower,
    input logic                    presented,
    input logic                    hold,
    input logic [          TW-1:0] window_start,
    input logic [          TW-1:0] window_end,
    input logic                    reclaim,
    input logic                    last_valid,
    input logic [    `KD_GT_W-1:0] last_type,
    input logic [  `KD_LINK_W-1:0] last_link,
    input logic [`KD_SERIAL_W-1:0] last_serial,
    input logic                    search_go,
    input logic                    search_decide,
    input logic                    jump_take,
    input logic [          TW-1:0] jump_count
);

  // STREAM RULES
  // A held record keeps its data, except that a follower's SHOWN bit rises once its
  // leader is seen on pr.
  wire [`KD_QG_W-1:0] gq_held = m_gq_data & ~({{(`KD_QG_W - 1) {1'b0}}, 1'b1} << `KD_QG_SHOWN);

  a_gq_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_gq_valid && !m_gq_ready |=> m_gq_valid && $stable(
      gq_held
  ) && (m_gq_data[`KD_QG_SHOWN] || !$past(
      m_gq_data[`KD_QG_SHOWN]
  )));

  // A window not yet announced is withdrawn at a time load and placed again.
  a_pw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      pw_valid && !pw_ready |=> (pw_valid && $stable(
      pw_data
  )) || mpcp_load);

  a_pw_quiet_in_load :
  assert property (@(posedge clk) disable iff (!rst_n) mpcp_load |-> !pw_valid);

  a_evt_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      evt_valid && !evt_ready |=> evt_valid && $stable(
      evt_data
  ));

  a_disc_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_disc_valid && s_disc_ready |-> !s_grant_ready);

  // REQUEST TRACKING
  logic busy;
  logic window;
  logic announced;
  logic from_grant;
  logic [`KD_OH_W:0] clear_ovh;
  logic [`KD_OH_W:0] head_ovh;  // laser-on plus sync
  logic [`KD_OH_W-1:0] report_ovh;
  // Only the type and the laser-off and guard fields of a request are tracked.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`KD_GR_W-1:0] taken = (s_disc_valid && s_disc_ready) ? s_disc_data : s_grant_data;
  wire [`KD_OP_W-1:0] taken_op = taken[`KD_GR_OP];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [`KD_GT_W-1:0] taken_type = taken[`KD_GR_TYPE];
  wire take = (s_disc_valid && s_disc_ready) || (s_grant_valid && s_grant_ready);
  wire pw_fire = pw_valid && pw_ready;
  wire gq_fire = m_gq_valid && m_gq_ready;
  wire mq_fire = m_mq_valid && m_mq_ready;

  // A framed window ends with its last part announced, a message when kd_map takes it.
  wire done = FRAMED == 0 ? gq_fire : (mq_fire && !window) || (pw_fire && !pw_data[`KD_PW_MORE]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy <= 1'b0;
      announced <= 1'b0;
    end else begin
      if (take) begin
        busy <= 1'b1;
        window <= taken_type != `KD_GT_REGISTER && taken_type != `KD_GT_DEREGISTER;
        from_grant <= !(s_disc_valid && s_disc_ready);
        clear_ovh <= {1'b0, taken_op[`KD_OP_LOFF]} + {1'b0, taken_op[`KD_OP_GUARD]};
        head_ovh <= {1'b0, taken_op[`KD_OP_LON]} + {1'b0, taken_op[`KD_OP_SYNC]};
        report_ovh <= taken_op[`KD_OP_RPT];
        announced <= 1'b0;
      end else if (done) begin
        busy <= 1'b0;
      end
      if (pw_fire) announced <= 1'b1;
    end
  end

  a_one_request :
  assert property (@(posedge clk) disable iff (!rst_n) busy |-> !take);

  a_gq_after_pw :
  assert property (@(posedge clk) disable iff (!rst_n) gq_fire && window |-> announced || pw_fire);

  a_gq_quiet_framed :
  assert property (@(posedge clk) disable iff (!rst_n) FRAMED != 0 |-> !m_gq_valid);

  a_mq_quiet_polling :
  assert property (@(posedge clk) disable iff (!rst_n) FRAMED == 0 |-> !m_mq_valid && !close_hold);

  a_message_no_window :
  assert property (@(posedge clk) disable iff (!rst_n) pw_valid |-> busy && window);

  a_one_window :
  assert property (@(posedge clk) disable iff (!rst_n) FRAMED == 0 && pw_valid |-> !announced);

  a_rq_end_grant :
  assert property (@(posedge clk) disable iff (!rst_n) rq_end_valid |-> done && from_grant);

  // The link window is written once per window, with the last part.
  a_lw_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      lw_valid |-> pw_fire && !pw_data[`KD_PW_MORE] && lw_data[`KD_PW_END] == pw_data[`KD_PW_END]);

  a_lw_every :
  assert property (@(posedge clk) disable iff (!rst_n)
      pw_fire && !pw_data[`KD_PW_MORE] |-> lw_valid);

  // NO OVERLAP
  // The last two windows are kept so that a reclaimed tail can be rolled back.
  logic prev_valid;
  logic prev_named;  // the last window can still be reclaimed
  logic [TW-1:0] prev_end;
  logic [TW-1:0] prev_clear;
  logic [`KD_GT_W-1:0] prev_type;
  logic [`KD_LINK_W-1:0] prev_link;
  logic [`KD_SERIAL_W-1:0] prev_serial;
  logic older_valid;
  logic [TW-1:0] older_end;
  logic [TW-1:0] older_clear;

  wire [TW-1:0] new_start = pw_data[`KD_PW_START];
  wire [TW-1:0] new_end = pw_data[`KD_PW_END];
  wire [TW-1:0] gap_clear = new_start - prev_clear;
  wire [TW-1:0] gap_end = new_start - prev_end;
  wire [TW-1:0] span = new_end - new_start;
  // A cancel rolls back only the window it names by type, link and serial, and only
  // while no later request has been taken.
  wire rollback = FRAMED == 0 && cx_valid && !busy && prev_named &&
      cx_data[`KD_CX_TYPE] == prev_type &&
      cx_data[`KD_CX_LINK] == prev_link && cx_data[`KD_CX_SERIAL] == prev_serial;

  always_ff @(posedge clk) begin
    if (!rst_n || tl_restart || mpcp_load) begin
      prev_valid  <= 1'b0;
      prev_named  <= 1'b0;
      older_valid <= 1'b0;
    end else if (pw_fire) begin
      prev_valid <= 1'b1;
      prev_named <= 1'b1;
      prev_end <= new_end;
      prev_clear <= new_end + TW'(clear_ovh);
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

  // SPACING BOUND
  // For each of the last eight windows announced, the latest E + T of it and of every
  // window before it since the last load, and the tolerance of the clock in which the
  // timeline last took or took up again its request.
  logic [TW-1:0] spacing_reach[8];
  logic [TW-1:0] spacing_newest;
  logic [2:0] spacing_next;
  logic [3:0] spacing_count;
  logic [15:0] spacing_tolerance;
  wire spacing_full = spacing_count == 4'd8;
  wire [TW-1:0] spacing_bound = spacing_reach[spacing_next] + TW'(spacing_tolerance) + 1;
  wire [TW-1:0] bound_gap = new_start - spacing_bound;
  wire [TW-1:0] new_reach = new_end + TW'(spacing_tolerance);
  wire [TW-1:0] newest_ahead = spacing_newest - new_reach;
  wire keep_newest = spacing_count != '0 && !newest_ahead[TW-1];

  always_ff @(posedge clk) begin
    if (!rst_n || tl_restart || mpcp_load) begin
      spacing_next  <= '0;
      spacing_count <= '0;
    end else if (pw_fire) begin
      spacing_reach[spacing_next] <= keep_newest ? spacing_newest : new_reach;
      spacing_newest <= keep_newest ? spacing_newest : new_reach;
      spacing_next <= spacing_next + 1'b1;
      if (!spacing_full) spacing_count <= spacing_count + 1'b1;
    end
    if (snap) spacing_tolerance <= rx_tolerance;
  end

  a_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      pw_fire && spacing_full |-> !bound_gap[TW-1]);

  a_window_tolerance :
  assert property (@(posedge clk) disable iff (!rst_n)
      pw_fire |-> pw_data[`KD_PW_TOL] == spacing_tolerance);

  // A later part of a split window starts where the part before it ends.
  logic prev_more;
  always_ff @(posedge clk) begin
    if (!rst_n || tl_restart || mpcp_load) prev_more <= 1'b0;
    else if (pw_fire) prev_more <= pw_data[`KD_PW_MORE];
  end

  a_no_overlap :
  assert property (@(posedge clk) disable iff (!rst_n)
      pw_fire && prev_valid && !prev_more |->
      !gap_clear[TW-1] || (pw_data[`KD_PW_BUNDLE] && !gap_end[TW-1]));

  a_part_joined :
  assert property (@(posedge clk) disable iff (!rst_n)
      pw_fire && prev_valid && prev_more |-> !gap_end[TW-1] && !pw_data[`KD_PW_BUNDLE] &&
      pw_data[`KD_PW_LINK] == prev_link && pw_data[`KD_PW_SERIAL] == prev_serial &&
      pw_data[`KD_PW_TYPE] == prev_type);

  a_window_forward :
  assert property (@(posedge clk) disable iff (!rst_n) pw_fire |-> !span[TW-1]);

  // RECLAIM
  logic rollback_past;
  logic [`KD_CX_W-1:0] rollback_data;
  always_ff @(posedge clk) begin
    rollback_past <= rst_n && rollback && !mpcp_load;
    rollback_data <= cx_data;
  end

  a_reclaim_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      rc_valid == rollback_past && (!rc_valid || rc_data == rollback_data));

  // SEI ORDER
  // Checked on the placement update rather than on the register, because the kd_tl bench
  // forces SEI back to provoke the overlap guard. A follower whose ONU overheads shrank
  // since its tail may end its guard sooner, but never before the tail end.
  wire [TW-1:0] sei_place_step = sei_new - sei_reg;
  wire [TW-1:0] sei_new_past_tail = sei_new - tail_end_reg;

  a_sei_place_forward :
  assert property (@(posedge clk) disable iff (!rst_n)
      place && !mpcp_load |->
      !sei_place_step[TW-1] || (placed_follower && !sei_new_past_tail[TW-1]));

  // FRAMED PLACEMENT
  // Frame k of the grid starts LEN times the frames before CHANGE and NEXT_LEN times
  // the frames from CHANGE on after F_C.
  wire mq_window = m_mq_data[`KD_MQ_TYPE] != `KD_GT_REGISTER &&
      m_mq_data[`KD_MQ_TYPE] != `KD_GT_DEREGISTER;
  wire [TW-1:0] q_start = m_mq_data[`KD_MQ_START];
  wire [TW-1:0] q_stop = m_mq_data[`KD_MQ_STOP];
  wire [TW-1:0] q_frame = m_mq_data[`KD_MQ_FRAME];
  wire [TW-1:0] g_c = ft[`KD_FT_NUMBER];
  wire [TW-1:0] g_change = ft[`KD_FT_CHANGE];
  wire [TW-1:0] frames_in = q_frame - g_c;
  wire [TW-1:0] change_in = g_change - g_c;
  wire [TW-1:0] frames_old = ($signed(
      change_in
  ) <= 0) ? '0 : ($signed(
      change_in
  ) < $signed(
      frames_in
  )) ? change_in : frames_in;
  wire [TW-1:0] frames_new = frames_in - frames_old;
  wire [TW-1:0] f_low = ft[`KD_FT_START] + frames_old * ft[`KD_FT_LEN] +
      frames_new * ft[`KD_FT_NEXT_LEN];
  wire [TW-1:0] f_len = ($signed(q_frame - g_change) >= 0) ? ft[`KD_FT_NEXT_LEN] : ft[`KD_FT_LEN];
  wire [TW-1:0] f_high = f_low + f_len;
  wire [TW-1:0] from_low = q_start - f_low;
  wire [TW-1:0] to_high = q_start - f_high;
  wire [TW-1:0] stop_over = q_stop - f_high;
  wire on_frame_start = q_start == f_low;
  wire overrun = !stop_over[TW-1] && stop_over != '0;
  wire [TW-1:0] q_len = q_stop - q_start;

  a_mq_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_mq_valid && !m_mq_ready |=> (m_mq_valid && $stable(
      m_mq_data
  )) || tl_restart);

  a_mq_quiet_in_restart :
  assert property (@(posedge clk) disable iff (!rst_n) tl_restart |-> !m_mq_valid);

  a_mq_held :
  assert property (@(posedge clk) disable iff (!rst_n) m_mq_valid && mq_window |-> close_hold);

  a_mq_running :
  assert property (@(posedge clk) disable iff (!rst_n) m_mq_valid && mq_window |-> ft_run);

  a_mq_open_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_mq_valid && mq_window |-> !frames_in[TW-1] && wr_frame == q_frame);

  a_mq_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_mq_valid && mq_window |-> !from_low[TW-1] && to_high[TW-1]);

  // Every GATE part is exactly its overhead and data long, so the MAC can derive the
  // data quanta from S and E. A part with more to follow ends at the frame end at the
  // latest, and before it only when its data has run out.
  wire mq_gate = m_mq_data[`KD_MQ_TYPE] == `KD_GT_GATE;
  wire [TW-1:0] part_head = m_mq_data[`KD_MQ_BUNDLE] ? '0 : TW'(head_ovh);
  wire [TW-1:0] part_body = part_head + TW'(m_mq_data[`KD_MQ_GRANT]);
  wire [TW-1:0] part_report = m_mq_data[`KD_MQ_MORE] ? '0 : TW'(report_ovh);

  a_mq_gate_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_mq_valid && mq_gate |-> q_len == part_body + part_report);

  a_mq_more_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_mq_valid && mq_window && m_mq_data[`KD_MQ_MORE] |-> !overrun);

  // A part cut short of the frame end carried all that was left, so the next part
  // carries none.
  logic q_short;
  always_ff @(posedge clk) begin
    if (!rst_n || tl_restart) q_short <= 1'b0;
    else if (mq_fire && mq_window) q_short <= m_mq_data[`KD_MQ_MORE] && q_stop != f_high;
  end

  a_mq_short_then_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_mq_valid && mq_window && q_short |-> m_mq_data[`KD_MQ_GRANT] == '0);

  // Only a part that starts on a frame start, or a discovery or ranging window longer
  // than its frame, may run past the frame end.
  a_mq_overrun :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_mq_valid && mq_window && overrun |->
      (m_mq_data[`KD_MQ_TYPE] == `KD_GT_GATE) ? on_frame_start : q_len > f_len);

  a_mq_split_gate :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_mq_valid && mq_window && m_mq_data[`KD_MQ_MORE] |-> m_mq_data[`KD_MQ_TYPE] == `KD_GT_GATE);

  // Parts are handed over in frame order. Those of one window follow each other, each
  // starting where the last ended or, when moved on, at a later frame start.
  logic q_valid;
  logic q_more;
  logic [TW-1:0] q_prev_stop;
  logic [TW-1:0] q_prev_frame;
  logic [`KD_LINK_W-1:0] q_prev_link;
  logic [`KD_SERIAL_W-1:0] q_prev_serial;
  wire [TW-1:0] frame_step = q_frame - q_prev_frame;
  always_ff @(posedge clk) begin
    if (!rst_n || tl_restart) begin
      q_valid <= 1'b0;
      q_more  <= 1'b0;
    end else if (mq_fire && mq_window) begin
      q_valid <= 1'b1;
      q_more <= m_mq_data[`KD_MQ_MORE];
      q_prev_stop <= q_stop;
      q_prev_frame <= q_frame;
      q_prev_link <= m_mq_data[`KD_MQ_LINK];
      q_prev_serial <= m_mq_data[`KD_MQ_SERIAL];
    end
  end

  a_mq_frame_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      mq_fire && mq_window && q_valid && !frames_in[TW-1] |-> !frame_step[TW-1]);

  a_mq_continued :
  assert property (@(posedge clk) disable iff (!rst_n)
      mq_fire && mq_window |-> m_mq_data[`KD_MQ_CONT] == q_more);

  wire [TW-1:0] bound_after_stop = spacing_bound - q_prev_stop;

  a_mq_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
      mq_fire && mq_window && q_more |->
      (q_start == q_prev_stop || (on_frame_start && frame_step != '0) ||
       (spacing_full && q_start == spacing_bound && !bound_after_stop[TW-1])) &&
      m_mq_data[`KD_MQ_LINK] == q_prev_link && m_mq_data[`KD_MQ_SERIAL] == q_prev_serial);

  a_mq_no_message_inside :
  assert property (@(posedge clk) disable iff (!rst_n) mq_fire && q_more |-> mq_window);

  // kd_map may delay a close by KD_MAP_CLOSE_LAT clocks at most.
  int hold_run;
  always_ff @(posedge clk) begin
    if (!rst_n || !close_hold) hold_run <= 0;
    else hold_run <= hold_run + 1;
  end

  a_hold_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) hold_run < `KD_MAP_CLOSE_LAT);

  // SEI only moves forward in the framed build, where nothing is reclaimed. A follower
  // whose ONU parameters changed may end its guard sooner, but never before its tail.
  logic [TW-1:0] sei_prev;
  logic [TW-1:0] tail_prev;
  logic sei_prev_valid;
  logic placed_prev;
  always_ff @(posedge clk) begin
    sei_prev <= sei_reg;
    tail_prev <= tail_end_reg;
    placed_prev <= place || hand;
    sei_prev_valid <= rst_n && !tl_restart;
  end

  wire [TW-1:0] sei_step = sei_reg - sei_prev;
  wire [TW-1:0] sei_past_tail = sei_reg - tail_prev;
  a_sei_forward :
  assert property (@(posedge clk) disable iff (!rst_n)
      FRAMED != 0 && sei_prev_valid |-> !sei_step[TW-1] || (placed_prev && !sei_past_tail[TW-1]));

  // A reclaim restores SEI aged, no earlier than now in its clock, even when a request
  // is taken in that clock and nothing ages while it is placed.
  logic [TW-1:0] now_prev;
  logic reclaim_prev;
  always_ff @(posedge clk) begin
    now_prev <= now;
    reclaim_prev <= rst_n && reclaim && !mpcp_load;
  end

  wire [TW-1:0] restored_lead = sei_reg - now_prev;
  a_reclaim_aged :
  assert property (@(posedge clk) disable iff (!rst_n) reclaim_prev |-> !restored_lead[TW-1]);

  // TIME LOAD
  // SEI keeps its distance ahead of now through a load, and a second load in the
  // clock after keeps the distance the first one carried.
  logic carry_due;
  logic [TW-1:0] carry_sei;
  wire [TW-1:0] sei_lead = sei_reg - now;
  wire [TW-1:0] sei_kept = sei_lead[TW-1] ? '0 : sei_lead;
  wire [TW-1:0] carry_kept = carry_sei - now;

  always_ff @(posedge clk) begin
    if (!rst_n) carry_due <= 1'b0;
    else carry_due <= mpcp_load;
    if (mpcp_load) carry_sei <= mpcp_load_time + (carry_due ? carry_kept : sei_kept);
  end

  a_sei_carried :
  assert property (@(posedge clk) disable iff (!rst_n)
      carry_due && !mpcp_load |=> sei_reg == carry_sei);

  // The first window after a load starts no earlier than the clear time of the last
  // window before it, moved to the new time base. In the framed build that window is
  // the last part handed to kd_map, which may not have been announced.
  logic hand_valid;
  logic [TW-1:0] hand_clear;
  logic order_valid;
  logic [TW-1:0] order_bound;
  wire before_valid = (FRAMED != 0) ? hand_valid : prev_valid;
  wire [TW-1:0] before_clear = (FRAMED != 0) ? hand_clear : prev_clear;
  wire [TW-1:0] before_base = before_valid ? before_clear : order_bound;
  wire [TW-1:0] before_lead = before_base - now;
  wire [TW-1:0] before_kept = before_lead[TW-1] ? '0 : before_lead;
  wire [TW-1:0] order_lead = order_bound - now;
  wire [TW-1:0] order_pw_gap = new_start - order_bound;
  wire [TW-1:0] order_mq_gap = q_start - order_bound;

  always_ff @(posedge clk) begin
    if (!rst_n || tl_restart) hand_valid <= 1'b0;
    else if (mq_fire && mq_window) hand_valid <= 1'b1;
    if (mq_fire && mq_window) hand_clear <= q_stop + TW'(clear_ovh);

    if (!rst_n) begin
      order_valid <= 1'b0;
    end else if (mpcp_load) begin
      order_valid <= before_valid || order_valid;
      order_bound <= mpcp_load_time + before_kept;
    end else if (pw_fire || order_lead[TW-1]) begin
      order_valid <= 1'b0;
    end
  end

  a_load_order_announced :
  assert property (@(posedge clk) disable iff (!rst_n)
      pw_fire && order_valid |-> !order_pw_gap[TW-1]);

  a_load_order_handed :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_mq_valid && mq_window && order_valid |-> !order_mq_gap[TW-1]);

  c_load_sei_ahead :
  cover property (@(posedge clk) disable iff (!rst_n)
      mpcp_load && !carry_due && !sei_lead[TW-1] && sei_lead != '0);

  c_load_order_checked :
  cover property (@(posedge clk) disable iff (!rst_n) pw_fire && order_valid);

  // FRAME SEARCH
  // From its entry to the decision on its frame a search takes at most
  // KD_TL_SEARCH_MAX clocks while both frame lengths are at least KD_FRAME_LEN_MIN.
  int search_run;
  wire long_frames = ft[`KD_FT_LEN] >= `KD_FRAME_LEN_MIN && ft[`KD_FT_NEXT_LEN] >= `KD_FRAME_LEN_MIN;

  always_ff @(posedge clk) begin
    if (!rst_n || tl_restart || search_go || search_decide) search_run <= 1;
    else search_run <= search_run + 1;
  end

  a_search_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      FRAMED != 0 && search_decide && long_frames |-> search_run < `KD_TL_SEARCH_MAX);

  c_long_jump :
  cover property (@(posedge clk) disable iff (!rst_n) jump_take && jump_count >= 128);

  c_long_search :
  cover property (@(posedge clk) disable iff (!rst_n) search_decide && search_run >= 40);

  // COVER START RULE
  wire candidate = start_step && req_bundle && req_gate;

  c_start_sei :
  cover property (@(posedge clk) disable iff (!rst_n)
      start_step && !can_follow && floor_later && !floor_is_bound);
  c_start_reach :
  cover property (@(posedge clk) disable iff (!rst_n) start_step && !can_follow && !floor_later);
  c_spacing_bound :
  cover property (@(posedge clk) disable iff (!rst_n)
      start_step && !can_follow && floor_later && floor_is_bound);
  c_start_tail :
  cover property (@(posedge clk) disable iff (!rst_n) start_step && can_follow);

  // COVER FOLLOWERS
  c_follower_placed :
  cover property (@(posedge clk) disable iff (!rst_n) place && follower);
  c_refused_other_onu :
  cover property (@(posedge clk) disable iff (!rst_n) candidate && !tail_same_onu);
  c_refused_unreachable :
  cover property (@(posedge clk) disable iff (!rst_n)
      candidate && tail_same_onu && !tail_reachable);
  c_spacing_leader :
  cover property (@(posedge clk) disable iff (!rst_n)
      candidate && tail_same_onu && tail_reachable && lead_ok && !tail_bound_ok);
  c_spacing_part :
  cover property (@(posedge clk) disable iff (!rst_n) FRAMED != 0 && part_to_bound);
  c_refused_leader_late :
  cover property (@(posedge clk) disable iff (!rst_n)
      candidate && tail_same_onu && tail_reachable && !lead_ok);
  c_follower_lead_deadline :
  cover property (@(posedge clk) disable iff (!rst_n) place && follower && !presented);
  c_follower_own_deadline :
  cover property (@(posedge clk) disable iff (!rst_n) place && follower && presented);

  // COVER LOOKAHEAD, WRAP AND RECLAIM
  wire last_named = last_valid && cx_data[`KD_CX_TYPE] == last_type &&
      cx_data[`KD_CX_LINK] == last_link && cx_data[`KD_CX_SERIAL] == last_serial;

  c_lookahead_hold :
  cover property (@(posedge clk) disable iff (!rst_n) commit_step && hold);
  c_window_wraps :
  cover property (@(posedge clk) disable iff (!rst_n) place && window_end < window_start);
  c_reclaim :
  cover property (@(posedge clk) disable iff (!rst_n) reclaim);
  c_cancel_not_last :
  cover property (@(posedge clk) disable iff (!rst_n) cx_valid && !last_named);

endmodule

bind kd_tl kd_tl_chk #(
    .FRAMED(FRAMED)
) u_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .mpcp_load      (mpcp_load),
    .mpcp_load_time (mpcp_load_time),
    .now            (now_reg),
    .s_grant_valid  (s_grant_valid),
    .s_grant_ready  (s_grant_ready),
    .s_grant_data   (s_grant_data),
    .s_disc_valid   (s_disc_valid),
    .s_disc_ready   (s_disc_ready),
    .s_disc_data    (s_disc_data),
    .m_gq_valid     (m_gq_valid),
    .m_gq_ready     (m_gq_ready),
    .m_gq_data      (m_gq_data),
    .pw_valid       (pw_valid),
    .pw_ready       (pw_ready),
    .pw_data        (pw_data),
    .cx_valid       (cx_valid),
    .cx_data        (cx_data),
    .rc_valid       (rc_valid),
    .rc_data        (rc_data),
    .tl_restart     (tl_restart),
    .rq_end_valid   (rq_end_valid),
    .evt_valid      (evt_valid),
    .evt_ready      (evt_ready),
    .evt_data       (evt_data),
    .ft_run         (ft_run),
    .ft             (ft),
    .close_hold     (close_hold),
    .m_mq_valid     (m_mq_valid),
    .m_mq_ready     (m_mq_ready),
    .m_mq_data      (m_mq_data),
    .lw_valid       (lw_valid),
    .lw_data        (lw_data),
    .wr_frame       (wr_frame),
    .sei_reg        (sei_reg),
    .tail_end_reg   (tail_end_reg),
    .place          (place),
    .hand           (hand),
    .sei_new        (sei_new),
    .placed_follower(placed_follower),
    .start_step     (state_reg == ST_START),
    .commit_step    (state_reg == ST_COMMIT),
    .can_follow     (can_follow),
    .snap           (accept | (state_reg == ST_SNAP)),
    .rx_tolerance   (cur_tolerance),
    .floor_later    (floor_later),
    .floor_is_bound (bound_valid_reg & (floor_reg == bound_reg) & (floor_reg != sei_reg)),
    .tail_bound_ok  (tail_bound_ok_reg),
    .part_to_bound  ((u_part.state_reg == 4'd11) & u_part.bound_after_next),
    .req_bundle     (req_bundle_reg),
    .req_gate       (req_type_reg == `KD_GT_GATE),
    .tail_same_onu  (tail_valid_reg & tail_gate_reg & (tail_onu_reg == req_onu_reg)),
    .tail_reachable (tail_reachable),
    .lead_ok        (lead_ok_reg),
    .follower       (follower_reg),
    .presented      (presented_reg),
    .hold           (hold_reg),
    .window_start   (start_reg),
    .window_end     (end_reg),
    .reclaim        (reclaim),
    .last_valid     (last_valid_reg),
    .last_type      (last_type_reg),
    .last_link      (last_link_reg),
    .last_serial    (last_serial_reg),
    .search_go      ((u_part.state_reg == 4'd1) & ~u_part.entry_wait),
    .search_decide  (u_part.state_reg == 4'd8),
    .jump_take      (u_part.jump_take),
    .jump_count     (u_part.jump_count_reg)
);
