// Bound checker of the grant timeline: stream rules and window overlap.
`include "kd_defs.vh"

module kd_tl_chk (
    input logic                clk,
    input logic                rst_n,
    input logic                mpcp_load,
    input logic                s_grant_valid,
    input logic                s_grant_ready,
    input logic [`KD_GR_W-1:0] s_grant_data,
    input logic                s_disc_valid,
    input logic                s_disc_ready,
    input logic [`KD_GR_W-1:0] s_disc_data,
    input logic                m_gq_valid,
    input logic                m_gq_ready,
    input logic [`KD_QG_W-1:0] m_gq_data,
    input logic                pw_valid,
    input logic                pw_ready,
    input logic [`KD_PW_W-1:0] pw_data,
    input logic                cx_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [`KD_CX_W-1:0] cx_data,        // type, link and serial only
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                tl_restart,
    input logic                rq_end_valid,
    input logic                evt_valid,
    input logic                evt_ready,
    input logic [        31:0] evt_data,

    input logic                    start_step,
    input logic                    commit_step,
    input logic                    can_follow,
    input logic                    sei_later,
    input logic                    req_bundle,
    input logic                    req_gate,
    input logic                    tail_same_onu,
    input logic                    tail_reachable,
    input logic                    lead_ok,
    input logic                    place,
    input logic                    follower,
    input logic                    presented,
    input logic                    hold,
    input logic [  `KD_TIME_W-1:0] window_start,
    input logic [  `KD_TIME_W-1:0] window_end,
    input logic                    reclaim,
    input logic                    last_valid,
    input logic [    `KD_GT_W-1:0] last_type,
    input logic [  `KD_LINK_W-1:0] last_link,
    input logic [`KD_SERIAL_W-1:0] last_serial
);

  localparam TW = `KD_TIME_W;

  // STREAM RULES
  a_gq_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_gq_valid && !m_gq_ready |=> m_gq_valid && $stable(
      m_gq_data
  ));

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
  assert property (@(posedge clk) disable iff (!rst_n) s_disc_valid |-> !s_grant_ready);

  // REQUEST TRACKING
  logic busy;
  logic window;
  logic announced;
  logic from_grant;
  logic [`KD_OH_W:0] clear_ovh;
  // Only the type and the laser-off and guard fields of a request are tracked.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`KD_GR_W-1:0] taken = s_disc_valid ? s_disc_data : s_grant_data;
  wire [`KD_OP_W-1:0] taken_op = taken[`KD_GR_OP];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [`KD_GT_W-1:0] taken_type = taken[`KD_GR_TYPE];
  wire take = (s_disc_valid && s_disc_ready) || (s_grant_valid && s_grant_ready);
  wire pw_fire = pw_valid && pw_ready;
  wire gq_fire = m_gq_valid && m_gq_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy <= 1'b0;
      announced <= 1'b0;
    end else begin
      if (take) begin
        busy <= 1'b1;
        window <= taken_type != `KD_GT_REGISTER && taken_type != `KD_GT_DEREGISTER;
        from_grant <= !s_disc_valid;
        clear_ovh <= {1'b0, taken_op[`KD_OP_LOFF]} + {1'b0, taken_op[`KD_OP_GUARD]};
        announced <= 1'b0;
      end else if (gq_fire) begin
        busy <= 1'b0;
      end
      if (pw_fire) announced <= 1'b1;
    end
  end

  a_one_request :
  assert property (@(posedge clk) disable iff (!rst_n) busy |-> !take);

  a_gq_after_pw :
  assert property (@(posedge clk) disable iff (!rst_n) gq_fire && window |-> announced || pw_fire);

  a_message_no_window :
  assert property (@(posedge clk) disable iff (!rst_n) pw_valid |-> busy && window);

  a_rq_end_grant :
  assert property (@(posedge clk) disable iff (!rst_n) rq_end_valid |-> gq_fire && from_grant);

  // NO OVERLAP
  // The last two windows are kept so that a reclaimed tail can be rolled back.
  logic prev_valid;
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
  wire rollback = cx_valid && !busy && prev_valid && cx_data[`KD_CX_TYPE] == prev_type &&
      cx_data[`KD_CX_LINK] == prev_link && cx_data[`KD_CX_SERIAL] == prev_serial;

  always_ff @(posedge clk) begin
    if (!rst_n || tl_restart || mpcp_load) begin
      prev_valid  <= 1'b0;
      older_valid <= 1'b0;
    end else if (pw_fire) begin
      prev_valid <= 1'b1;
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
      prev_end <= older_end;
      prev_clear <= older_clear;
      older_valid <= 1'b0;
    end
  end

  a_no_overlap :
  assert property (@(posedge clk) disable iff (!rst_n)
      pw_fire && prev_valid |->
      !gap_clear[TW-1] || (pw_data[`KD_PW_BUNDLE] && !gap_end[TW-1]));

  a_window_forward :
  assert property (@(posedge clk) disable iff (!rst_n) pw_fire |-> !span[TW-1]);

  // COVER START RULE
  wire candidate = start_step && req_bundle && req_gate;

  c_start_sei :
  cover property (@(posedge clk) disable iff (!rst_n) start_step && !can_follow && sei_later);
  c_start_reach :
  cover property (@(posedge clk) disable iff (!rst_n) start_step && !can_follow && !sei_later);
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

bind kd_tl kd_tl_chk u_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .mpcp_load     (mpcp_load),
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
    .tl_restart    (tl_restart),
    .rq_end_valid  (rq_end_valid),
    .evt_valid     (evt_valid),
    .evt_ready     (evt_ready),
    .evt_data      (evt_data),
    .start_step    (state_reg == ST_START),
    .commit_step   (state_reg == ST_COMMIT),
    .can_follow    (can_follow),
    .sei_later     (sei_later),
    .req_bundle    (req_bundle_reg),
    .req_gate      (req_type_reg == `KD_GT_GATE),
    .tail_same_onu (tail_valid_reg & tail_gate_reg & (tail_onu_reg == req_onu_reg)),
    .tail_reachable(tail_reachable),
    .lead_ok       (lead_ok_reg),
    .place         (place),
    .follower      (follower_reg),
    .presented     (presented_reg),
    .hold          (hold_reg),
    .window_start  (start_reg),
    .window_end    (end_reg),
    .reclaim       (reclaim),
    .last_valid    (last_valid_reg),
    .last_type     (last_type_reg),
    .last_link     (last_link_reg),
    .last_serial   (last_serial_reg)
);
