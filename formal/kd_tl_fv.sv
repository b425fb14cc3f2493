// Formal harness of kd_tl: placed windows never overlap, at 4 links.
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
  initial started = 1'b0;
  always @(posedge clk) started <= 1'b1;

  reg [  15:0] lead_first;
  reg [  15:0] margin_first;
  reg [TW-1:0] lookahead_first;
  always @(posedge clk) begin
    lead_first <= gate_lead;
    margin_first <= mac_margin;
    lookahead_first <= lookahead;
  end

  always @(*) begin
    if (!started)
      assume (!rst_n);
      else begin
        assume (rst_n);
        assume (gate_lead == lead_first && mac_margin == margin_first);
        assume (lookahead == lookahead_first);
      end
    assume (gate_lead < 16'd32 && mac_margin + `KD_TL_OUT_LAT_TQ <= gate_lead);
    if (cx_valid) assume (cx_data[`KD_CX_LINK] < 8'd4 && cx_data[`KD_CX_SERIAL] < 8'd4);
    if (pr_valid) assume (pr_data[`KD_PR_LINK] < 8'd4 && pr_data[`KD_PR_SERIAL] < 8'd4);
  end

  // REQUESTS
  // Four links on two ONUs, with small overheads, grants and round trips.
  function automatic legal(input [`KD_GR_W-1:0] r);
    reg [`KD_OP_W-1:0] op;
    begin
      op = r[`KD_GR_OP];
      legal = r[`KD_GR_LINK] < 8'd4 && r[`KD_GR_ONU] == {1'b0, r[`KD_GR_LINK] >> 1} &&
          r[`KD_GR_GRANT] < 24'd16 && r[`KD_GR_RTT] < 16'd16 &&
          op[`KD_OP_GUARD] < 16'd4 && op[`KD_OP_RPT] < 16'd4 && op[`KD_OP_LON] < 16'd4 &&
          op[`KD_OP_LOFF] < 16'd4 && op[`KD_OP_SYNC] < 16'd4 && r[`KD_GR_TYPE] >= 4'd1 &&
          r[`KD_GR_TYPE] <= 4'd5 && r[`KD_GR_LLID] == 0 && r[`KD_GR_CYCLE] == 0 &&
          r[`KD_GR_SERIAL] < 8'd4;
    end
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

  // WINDOW HISTORY
  reg [`KD_OH_W:0] clear_ovh;
  wire taking_disc = s_disc_valid & s_disc_ready;
  wire [`KD_GR_W-1:0] taken = taking_disc ? s_disc_data : s_grant_data;
  wire [`KD_OP_W-1:0] taken_op = taken[`KD_GR_OP];
  wire take = taking_disc | (s_grant_valid & s_grant_ready);
  wire pw_fire = pw_valid & pw_ready;

  reg prev_valid;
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
  wire rollback = cx_valid & prev_valid & (cx_data[`KD_CX_TYPE] == prev_type) &
      (cx_data[`KD_CX_LINK] == prev_link) & (cx_data[`KD_CX_SERIAL] == prev_serial);

  always @(posedge clk) begin
    if (take) clear_ovh <= {1'b0, taken_op[`KD_OP_LOFF]} + {1'b0, taken_op[`KD_OP_GUARD]};
    if (!rst_n || mpcp_load || tl_restart) begin
      prev_valid  <= 1'b0;
      older_valid <= 1'b0;
    end else if (pw_fire) begin
      prev_valid <= 1'b1;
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
      prev_end <= older_end;
      prev_clear <= older_clear;
      older_valid <= 1'b0;
    end
  end

  // A reclaim notice names the window the previous clock rolled back.
  reg rollback_past;
  reg [`KD_CX_W-1:0] rollback_data;
  always @(posedge clk) begin
    rollback_past <= rst_n & rollback & ~mpcp_load & ~tl_restart & ~pw_fire;
    rollback_data <= cx_data;
  end

  // PROPERTIES
  always @(posedge clk) begin
    if (rst_n && started) begin
      if (rc_valid) assert (rollback_past && rc_data == rollback_data);
      if (pw_fire && prev_valid)
        assert (!gap_clear[TW-1] || (pw_data[`KD_PW_BUNDLE] && !gap_end[TW-1]));
      assert (!irq_overlap);
      if (m_gq_valid && m_gq_ready && m_gq_data[`KD_QG_TYPE] != `KD_GT_REGISTER &&
          m_gq_data[`KD_QG_TYPE] != `KD_GT_DEREGISTER)
        assert (m_gq_data[`KD_QG_LENGTH] == pw_data[`KD_PW_END] - pw_data[`KD_PW_START]);
    end
  end

endmodule
