// Bound checker of the grant timeline: stream rules and window overlap.
`include "kd_defs.vh"

module kd_tl_chk #(
    parameter FRAMED = 0,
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
    input logic                tl_restart,
    input logic                rq_end_valid,
    input logic                evt_valid,
    input logic                evt_ready,
    input logic [        31:0] evt_data,
    input logic                ft_run,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [`KD_FT_W-1:0] ft,             // number not read
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                close_hold,
    input logic                m_mq_valid,
    input logic                m_mq_ready,
    input logic [`KD_MQ_W-1:0] m_mq_data,
    input logic                lw_valid,
    input logic [`KD_PW_W-1:0] lw_data,
    input logic [      TW-1:0] sei_reg,
    input logic [      TW-1:0] frame_len_reg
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
        from_grant <= !s_disc_valid;
        clear_ovh <= {1'b0, taken_op[`KD_OP_LOFF]} + {1'b0, taken_op[`KD_OP_GUARD]};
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
  wire rollback = FRAMED == 0 && cx_valid && !busy && prev_valid && cx_data[`KD_CX_TYPE] == prev_type &&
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

  // FRAMED PLACEMENT
  wire mq_window = m_mq_data[`KD_MQ_TYPE] != `KD_GT_REGISTER &&
      m_mq_data[`KD_MQ_TYPE] != `KD_GT_DEREGISTER;
  wire [TW-1:0] f_start = ft[`KD_FT_START];
  wire [TW-1:0] f_bound1 = f_start + ft[`KD_FT_LEN];
  wire [TW-1:0] f_bound2 = f_bound1 + ft[`KD_FT_NEXT_LEN];
  wire [TW-1:0] q_start = m_mq_data[`KD_MQ_START];
  wire [TW-1:0] q_stop = m_mq_data[`KD_MQ_STOP];
  wire [TW-1:0] f_low = m_mq_data[`KD_MQ_NEXT] ? f_bound1 : f_start;
  wire [TW-1:0] f_high = m_mq_data[`KD_MQ_NEXT] ? f_bound2 : f_bound1;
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

  a_mq_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_mq_valid && mq_window |-> !from_low[TW-1] && to_high[TW-1]);

  a_mq_more_at_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_mq_valid && mq_window && m_mq_data[`KD_MQ_MORE] |-> q_stop == f_high);

  // Only a part that starts on a frame start, or a discovery or ranging window longer
  // than FRAME_LEN, may run past its frame.
  a_mq_overrun :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_mq_valid && mq_window && overrun |->
      on_frame_start || (m_mq_data[`KD_MQ_TYPE] != `KD_GT_GATE && q_len > frame_len_reg));

  a_mq_split_gate :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_mq_valid && mq_window && m_mq_data[`KD_MQ_MORE] |-> m_mq_data[`KD_MQ_TYPE] == `KD_GT_GATE);

  // Parts of one window are handed over back to back, each starting where the last
  // ended or, when moved on, at a frame start.
  logic q_more;
  logic [TW-1:0] q_prev_stop;
  logic [`KD_LINK_W-1:0] q_prev_link;
  logic [`KD_SERIAL_W-1:0] q_prev_serial;
  always_ff @(posedge clk) begin
    if (!rst_n || tl_restart) begin
      q_more <= 1'b0;
    end else if (mq_fire && mq_window) begin
      q_more <= m_mq_data[`KD_MQ_MORE];
      q_prev_stop <= q_stop;
      q_prev_link <= m_mq_data[`KD_MQ_LINK];
      q_prev_serial <= m_mq_data[`KD_MQ_SERIAL];
    end
  end

  a_mq_continued :
  assert property (@(posedge clk) disable iff (!rst_n)
      mq_fire && mq_window |-> m_mq_data[`KD_MQ_CONT] == q_more);

  a_mq_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
      mq_fire && mq_window && q_more |-> (q_start == q_prev_stop || on_frame_start) &&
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

  // SEI only moves forward in the framed build, where nothing is reclaimed.
  logic [TW-1:0] sei_prev;
  logic sei_prev_valid;
  always_ff @(posedge clk) begin
    sei_prev <= sei_reg;
    sei_prev_valid <= rst_n && !mpcp_load;
  end

  wire [TW-1:0] sei_step = sei_reg - sei_prev;
  a_sei_forward :
  assert property (@(posedge clk) disable iff (!rst_n)
      FRAMED != 0 && sei_prev_valid |-> !sei_step[TW-1]);

endmodule

bind kd_tl kd_tl_chk #(
    .FRAMED(FRAMED)
) u_chk (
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
    .tl_restart   (tl_restart),
    .rq_end_valid (rq_end_valid),
    .evt_valid    (evt_valid),
    .evt_ready    (evt_ready),
    .evt_data     (evt_data),
    .ft_run       (ft_run),
    .ft           (ft),
    .close_hold   (close_hold),
    .m_mq_valid   (m_mq_valid),
    .m_mq_ready   (m_mq_ready),
    .m_mq_data    (m_mq_data),
    .lw_valid     (lw_valid),
    .lw_data      (lw_data),
    .sei_reg      (sei_reg),
    .frame_len_reg(frame_len_reg)
);
