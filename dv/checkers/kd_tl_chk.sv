// Bound checker of the grant timeline: stream rules and window overlap.
`include "kd_defs.vh"

module kd_tl_chk #(
    parameter TW = `KD_TIME_W
) (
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
    input logic                rc_valid,
    input logic [`KD_CX_W-1:0] rc_data,
    input logic                tl_restart,
    input logic                rq_end_valid,
    input logic                evt_valid,
    input logic                evt_ready,
    input logic [        31:0] evt_data,
    input logic [      TW-1:0] sei_reg,
    input logic                place,
    input logic [      TW-1:0] sei_new
);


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

  a_one_window :
  assert property (@(posedge clk) disable iff (!rst_n) pw_valid |-> !announced);

  a_rq_end_grant :
  assert property (@(posedge clk) disable iff (!rst_n) rq_end_valid |-> gq_fire && from_grant);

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
  wire rollback = cx_valid && !busy && prev_named && cx_data[`KD_CX_TYPE] == prev_type &&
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

  a_no_overlap :
  assert property (@(posedge clk) disable iff (!rst_n)
      pw_fire && prev_valid |->
      !gap_clear[TW-1] || (pw_data[`KD_PW_BUNDLE] && !gap_end[TW-1]));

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
  // forces SEI back to provoke the overlap guard. Ageing only moves SEI up to now.
  wire [TW-1:0] sei_step = sei_new - sei_reg;

  a_sei_forward :
  assert property (@(posedge clk) disable iff (!rst_n) place |-> !sei_step[TW-1]);

endmodule

bind kd_tl kd_tl_chk u_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .mpcp_load    (mpcp_load),
    .s_grant_valid(s_grant_valid),
    .s_grant_ready(s_grant_ready),
    .s_grant_data (s_grant_data),
    .s_disc_valid (s_disc_valid),
    .s_disc_ready (s_disc_ready),
    .s_disc_data  (s_disc_data),
    .m_gq_valid   (m_gq_valid),
    .m_gq_ready   (m_gq_ready),
    .m_gq_data    (m_gq_data),
    .pw_valid     (pw_valid),
    .pw_ready     (pw_ready),
    .pw_data      (pw_data),
    .cx_valid     (cx_valid),
    .cx_data      (cx_data),
    .rc_valid     (rc_valid),
    .rc_data      (rc_data),
    .tl_restart   (tl_restart),
    .rq_end_valid (rq_end_valid),
    .evt_valid    (evt_valid),
    .evt_ready    (evt_ready),
    .evt_data     (evt_data),
    .sei_reg      (sei_reg),
    .place        (place),
    .sei_new      (sei_new)
);
