`include "kd_defs.vh"

module kd_disc_chk #(
    parameter NLINK = `KD_NLINK
) (
    input wire clk,
    input wire rst_n,

    input wire [`KD_TIME_W-1:0] now,
    input wire                  mpcp_load,

    input wire [`KD_EPOCH_W-1:0] epoch,
    input wire                   epoch_odd,
    input wire                   swap_defer,
    input wire                 ctrl_enable,
    input wire [`KD_GP_VW-1:0] gp_bank0,
    input wire [`KD_GP_VW-1:0] gp_bank1,

    input wire [NLINK-1:0] await_vec,
    input wire [NLINK-1:0] busy_vec,
    input wire [NLINK-1:0] pending_vec,

    input wire s_drec_valid,
    input wire s_drec_ready,

    input wire                m_grant_valid,
    input wire                m_grant_ready,
    input wire [`KD_GR_W-1:0] m_grant_data,

    input wire                  st_wr_valid,
    input wire [`KD_LINK_W-1:0] st_wr_link,
    input wire [  `KD_ST_W-1:0] st_wr_from,
    input wire [  `KD_ST_W-1:0] st_wr_to,

    input wire                  rp_start_valid,
    input wire [`KD_LINK_W-1:0] rp_start_link,

    input wire drain_valid,
    input wire drain_ready,

    input wire                  aux_valid,
    input wire                  aux_ready,
    input wire [ `KD_TGT_W-1:0] aux_tgt,
    input wire                  aux_write,
    input wire                  aux_active,
    input wire [`KD_LINK_W-1:0] aux_index,
    input wire [`KD_AUX_DW-1:0] aux_wdata,
    input wire                  aux_rvalid,

    input wire        evt_valid,
    input wire        evt_ready,
    input wire [31:0] evt_data
);

  /* verilator lint_off UNUSEDSIGNAL */
  // Only the RTT bounds and the discovery parameters are checked here
  wire [`KD_GP_VW-1:0] gp = epoch_odd ? gp_bank1 : gp_bank0;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [`KD_RTT_W-1:0] rtt_min = `KD_GP(gp, `KD_GP_RTT_MIN, `KD_RTT_W);
  wire [`KD_RTT_W-1:0] rtt_max = `KD_GP(gp, `KD_GP_RTT_MAX, `KD_RTT_W);
  wire [`KD_TIME_W-1:0] disc_period = `KD_GP(gp, `KD_GP_DISC_PERIOD, `KD_TIME_W);
  wire [15:0] disc_oh = `KD_GP(gp, `KD_GP_DISC_OH, 16);
  wire [15:0] disc_spread = `KD_GP(gp, `KD_GP_DISC_SPREAD, 16);
  wire [`KD_GT_W-1:0] grant_type = m_grant_data[`KD_GR_TYPE];
  wire disc_valid = m_grant_valid && grant_type == `KD_GT_DISC;

  // TRACKERS
  reg requests_open_reg;  // a read or write taken and not yet answered
  reg register_sent_reg;
  reg [`KD_LINK_W-1:0] register_link_reg;
  reg release_owed_reg;  // REGISTER sent, neither ranged nor deregistered since
  reg drain_read_reg;  // a drained link taken, its configuration read not yet answered
  reg rst_past_reg;

  // Values of the attempt, taken with its REGISTER record
  reg attempt_open_reg;  // from the REGISTER record to the next one or the link's state write
  reg [`KD_EPOCH_W-1:0] take_epoch_reg;
  reg [`KD_RTT_W-1:0] take_rtt_min_reg;
  reg [`KD_RTT_W-1:0] take_rtt_max_reg;

  wire grant_take = m_grant_valid && m_grant_ready;

  // ONU WORD READS
  // The word's bank is picked between the grant and the answer, so every epoch seen
  // from the grant through the answer must be the one of the grant.
  reg onu_read_open_reg;
  reg [`KD_EPOCH_W-1:0] onu_read_epoch_reg;
  reg [`KD_LINK_W-1:0] onu_read_index_reg;
  reg onu_read_moved_reg;
  reg onu_word_valid_reg;
  reg onu_word_mixed_reg;
  reg [`KD_EPOCH_W-1:0] onu_word_epoch_reg;
  reg [`KD_LINK_W-1:0] onu_word_index_reg;

  wire onu_read_take = aux_valid && aux_ready && !aux_write && aux_tgt == `KD_TGT_ONU;

  // DISCOVERY TRACKERS
  // A discovery request is judged in its first clock against the parameters of the
  // clock before, because its fields are frozen from there on.
  reg grant_wait_reg;
  reg enable_past_reg;
  reg [`KD_TIME_W-1:0] period_past_reg;
  reg [`KD_Q_W-1:0] disc_grant_past_reg;
  reg [`KD_RTT_W-1:0] rtt_min_past_reg;
  reg load_past_reg;
  reg disc_last_valid_reg;
  reg [`KD_TIME_W-1:0] disc_last_reg;
  reg [`KD_TIME_W-1:0] disc_last_period_reg;

  wire disc_first = disc_valid && !grant_wait_reg;
  wire disc_take = grant_take && grant_type == `KD_GT_DISC;
  wire time_loaded = load_past_reg;
  wire [`KD_TIME_W-1:0] disc_since = now - disc_last_reg;
  wire [`KD_TIME_W-1:0] disc_gap_min = disc_period < disc_last_period_reg ? disc_period :
      disc_last_period_reg;

  always @(posedge clk) begin
    grant_wait_reg <= rst_n && m_grant_valid && !m_grant_ready;
    enable_past_reg <= ctrl_enable;
    period_past_reg <= disc_period;
    disc_grant_past_reg <= {{(`KD_Q_W - `KD_RTT_W) {1'b0}}, rtt_max - rtt_min} +
        {{(`KD_Q_W - 16) {1'b0}}, disc_oh} + {{(`KD_Q_W - 16) {1'b0}}, disc_spread};
    rtt_min_past_reg <= rtt_min;
    load_past_reg <= mpcp_load;
    if (!rst_n || disc_period == '0 || time_loaded) begin
      disc_last_valid_reg <= 1'b0;
    end else if (disc_take) begin
      disc_last_valid_reg <= 1'b1;
    end
    if (disc_take) begin
      disc_last_reg <= now;
      disc_last_period_reg <= disc_period;
    end
  end

  always @(posedge clk) begin
    rst_past_reg <= rst_n;
    if (!rst_n) begin
      requests_open_reg <= 1'b0;
      register_sent_reg <= 1'b0;
      register_link_reg <= {`KD_LINK_W{1'b0}};
      release_owed_reg  <= 1'b0;
      attempt_open_reg  <= 1'b0;
      drain_read_reg    <= 1'b0;
    end else begin
      if (drain_valid && drain_ready) begin
        drain_read_reg <= 1'b1;
      end else if (aux_rvalid) begin
        drain_read_reg <= 1'b0;
      end

      if (aux_valid && aux_ready) begin
        requests_open_reg <= 1'b1;
      end else if (aux_rvalid) begin
        requests_open_reg <= 1'b0;
      end

      if (grant_take && grant_type == `KD_GT_REGISTER) begin
        attempt_open_reg <= 1'b1;
      end else if (st_wr_valid && st_wr_link == register_link_reg) begin
        attempt_open_reg <= 1'b0;
      end

      if (m_grant_valid && m_grant_ready && grant_type == `KD_GT_REGISTER) begin
        register_sent_reg <= 1'b1;
        register_link_reg <= m_grant_data[`KD_GR_LINK];
      end else if (m_grant_valid && m_grant_ready && grant_type == `KD_GT_RANGE) begin
        register_sent_reg <= 1'b0;
      end

      if (grant_take && grant_type == `KD_GT_REGISTER) begin
        release_owed_reg <= 1'b1;
      end else if (grant_take && grant_type == `KD_GT_DEREGISTER &&
                   m_grant_data[`KD_GR_LINK] == register_link_reg) begin
        release_owed_reg <= 1'b0;
      end else if (st_wr_valid && st_wr_to == `KD_ST_ACTIVE && st_wr_link == register_link_reg) begin
        release_owed_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      onu_read_open_reg  <= 1'b0;
      onu_word_valid_reg <= 1'b0;
    end else begin
      if (onu_read_take) begin
        onu_read_open_reg  <= 1'b1;
        onu_read_epoch_reg <= epoch;
        onu_read_index_reg <= aux_index;
        onu_read_moved_reg <= 1'b0;
      end else if (onu_read_open_reg && aux_rvalid) begin
        onu_read_open_reg  <= 1'b0;
        onu_word_valid_reg <= 1'b1;
        onu_word_mixed_reg <= onu_read_moved_reg || epoch != onu_read_epoch_reg;
        onu_word_epoch_reg <= onu_read_epoch_reg;
        onu_word_index_reg <= onu_read_index_reg;
      end else if (onu_read_open_reg && epoch != onu_read_epoch_reg) begin
        onu_read_moved_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (grant_take && grant_type == `KD_GT_REGISTER) begin
      take_epoch_reg   <= epoch;
      take_rtt_min_reg <= rtt_min;
      take_rtt_max_reg <= rtt_max;
    end
  end

  // RESET
  a_drec_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_drec_ready);
  a_drec_ready_after_reset :
  assert property (@(posedge clk) rst_n && !rst_past_reg |-> !s_drec_ready);

  // HANDSHAKES HOLD
  a_grant_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_grant_valid && !m_grant_ready |=> m_grant_valid && $stable(
      m_grant_data
  ));
  a_aux_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      aux_valid && !aux_ready |=> aux_valid &&
      $stable(
      {aux_tgt, aux_write, aux_active, aux_index, aux_wdata}
  ));
  a_evt_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      evt_valid && !evt_ready |=> evt_valid && $stable(
      evt_data
  ));

  // CONTEXT ACCESS
  // kd_ctx answers writes too, so a request made before the last answer could take it
  a_one_request_open :
  assert property (@(posedge clk) disable iff (!rst_n) requests_open_reg |-> !aux_valid);
  a_write_only_dyn :
  assert property (@(posedge clk) disable iff (!rst_n)
      aux_valid && aux_write |-> aux_tgt == `KD_TGT_DYN && aux_wdata[`KD_LD_RTTVALID]);

  // GRANT REQUESTS
  a_grant_type :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_grant_valid |-> grant_type == `KD_GT_REGISTER || grant_type == `KD_GT_RANGE ||
      grant_type == `KD_GT_DEREGISTER || grant_type == `KD_GT_DISC);
  a_range_after_register :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_grant_valid && grant_type == `KD_GT_RANGE |->
      register_sent_reg && register_link_reg == m_grant_data[`KD_GR_LINK]);
  a_range_sizes :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_grant_valid && grant_type == `KD_GT_RANGE |->
      m_grant_data[`KD_GR_RTT] == take_rtt_min_reg &&
      m_grant_data[`KD_GR_GRANT] ==
      {{(`KD_Q_W - `KD_RTT_W) {1'b0}}, take_rtt_max_reg - take_rtt_min_reg} &&
      !m_grant_data[`KD_GR_BUNDLE]);
  // The last ONU word read before a ranging request is its ONU's, read whole in the
  // epoch of the REGISTER record
  a_range_onu_epoch :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_grant_valid && grant_type == `KD_GT_RANGE |-> onu_word_valid_reg && !onu_word_mixed_reg &&
      onu_word_epoch_reg == take_epoch_reg &&
      onu_word_index_reg == {1'b0, m_grant_data[`KD_GR_ONU]});
  a_defer_for_register :
  assert property (@(posedge clk) disable iff (!rst_n)
      swap_defer |-> register_sent_reg || m_grant_valid && grant_type == `KD_GT_REGISTER ||
      drain_read_reg);
  // From the clock after a drain's take until its configuration read is answered
  a_defer_for_drain :
  assert property (@(posedge clk) disable iff (!rst_n) drain_read_reg |-> swap_defer);
  a_no_grant_in_messages :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_grant_valid && grant_type != `KD_GT_RANGE && grant_type != `KD_GT_DISC |->
      m_grant_data[`KD_GR_GRANT] == '0);

  // DISCOVERY WINDOWS
  a_disc_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      disc_valid |-> m_grant_data[`KD_GR_LINK] == '0 && m_grant_data[`KD_GR_ONU] == '0 &&
      m_grant_data[`KD_GR_LLID] == `KD_LLID_BCAST && m_grant_data[`KD_GR_SERIAL] == '0 &&
      m_grant_data[`KD_GR_CYCLE] == '0 && !m_grant_data[`KD_GR_BUNDLE] &&
      m_grant_data[`KD_GR_OP] == '0);
  a_disc_sizes :
  assert property (@(posedge clk) disable iff (!rst_n)
      disc_first && rst_past_reg |-> m_grant_data[`KD_GR_RTT] == rtt_min_past_reg &&
      m_grant_data[`KD_GR_GRANT] == disc_grant_past_reg);
  a_disc_enabled :
  assert property (@(posedge clk) disable iff (!rst_n)
      disc_first && rst_past_reg |-> enable_past_reg && period_past_reg != '0);
  a_disc_once_per_period :
  assert property (@(posedge clk) disable iff (!rst_n)
      disc_take && disc_last_valid_reg && !time_loaded |->
      !disc_since[`KD_TIME_W-1] && disc_since >= disc_gap_min);

  // STATE WRITES
  a_state_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      st_wr_valid |-> st_wr_from == `KD_ST_RANGING &&
      (st_wr_to == `KD_ST_ACTIVE || st_wr_to == `KD_ST_FREE) ||
      st_wr_from == `KD_ST_QUARANTINED && st_wr_to == `KD_ST_RANGING);
  a_rerange_without_token :
  assert property (@(posedge clk) disable iff (!rst_n)
      st_wr_valid && st_wr_from == `KD_ST_QUARANTINED |-> ctrl_enable &&
      !await_vec[st_wr_link] && !busy_vec[st_wr_link] && !pending_vec[st_wr_link]);
  a_deregister_before_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      st_wr_valid && st_wr_to == `KD_ST_FREE |->
      !(release_owed_reg && register_link_reg == st_wr_link));
  a_start_with_active :
  assert property (@(posedge clk) disable iff (!rst_n)
      rp_start_valid |-> st_wr_valid && st_wr_to == `KD_ST_ACTIVE && st_wr_link == rp_start_link);
  a_drain_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) drain_ready |-> ctrl_enable);

  // EVENTS
  a_event_code :
  assert property (@(posedge clk) disable iff (!rst_n)
      evt_valid |-> evt_data[`KD_EV_CODE] == `KD_EVC_RANGED ||
      evt_data[`KD_EV_CODE] == `KD_EVC_RANGE_FAIL);

  // COVER
  c_ranged :
  cover property (@(posedge clk) disable iff (!rst_n) st_wr_valid && st_wr_to == `KD_ST_ACTIVE);
  c_gave_up :
  cover property (@(posedge clk) disable iff (!rst_n) st_wr_valid && st_wr_to == `KD_ST_FREE);
  c_give_up_deregister :
  cover property (@(posedge clk) disable iff (!rst_n)
      grant_take && grant_type == `KD_GT_DEREGISTER && release_owed_reg);
  c_drec_stalled_by_reset :
  cover property (@(posedge clk) s_drec_valid && !s_drec_ready);
  c_drain :
  cover property (@(posedge clk) disable iff (!rst_n) drain_valid && drain_ready);
  c_disc_sent :
  cover property (@(posedge clk) disable iff (!rst_n) disc_take);
  c_disc_waits :
  cover property (@(posedge clk) disable iff (!rst_n) disc_valid && !m_grant_ready);
  c_rerange :
  cover property (@(posedge clk) disable iff (!rst_n)
      st_wr_valid && st_wr_from == `KD_ST_QUARANTINED);
  c_commit_in_attempt :
  cover property (@(posedge clk) disable iff (!rst_n) attempt_open_reg && epoch != $past(epoch));
  c_commit_before_range :
  cover property (@(posedge clk) disable iff (!rst_n) register_sent_reg && epoch != $past(epoch));
  c_onu_read_again :
  cover property (@(posedge clk) disable iff (!rst_n) swap_defer && onu_read_take);

endmodule

bind kd_disc kd_disc_chk #(
    .NLINK(NLINK)
) u_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .now           (now),
    .mpcp_load     (mpcp_load),
    .epoch         (epoch),
    .epoch_odd     (epoch[0]),
    .swap_defer    (swap_defer),
    .ctrl_enable   (ctrl_enable),
    .gp_bank0      (gp_bank0),
    .gp_bank1      (gp_bank1),
    .await_vec     (await_vec),
    .busy_vec      (busy_vec),
    .pending_vec   (pending_vec),
    .s_drec_valid  (s_drec_valid),
    .s_drec_ready  (s_drec_ready),
    .m_grant_valid (m_grant_valid),
    .m_grant_ready (m_grant_ready),
    .m_grant_data  (m_grant_data),
    .st_wr_valid   (st_wr_valid),
    .st_wr_link    (st_wr_link),
    .st_wr_from    (st_wr_from),
    .st_wr_to      (st_wr_to),
    .rp_start_valid(rp_start_valid),
    .rp_start_link (rp_start_link),
    .drain_valid   (drain_valid),
    .drain_ready   (drain_ready),
    .aux_valid     (aux_valid),
    .aux_ready     (aux_ready),
    .aux_tgt       (aux_tgt),
    .aux_write     (aux_write),
    .aux_active    (aux_active),
    .aux_index     (aux_index),
    .aux_wdata     (aux_wdata),
    .aux_rvalid    (aux_rvalid),
    .evt_valid     (evt_valid),
    .evt_ready     (evt_ready),
    .evt_data      (evt_data)
);
