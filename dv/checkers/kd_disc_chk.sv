`include "kd_defs.vh"

module kd_disc_chk (
    input wire clk,
    input wire rst_n,

    input wire                 epoch_odd,
    input wire                 ctrl_enable,
    input wire [`KD_GP_VW-1:0] gp_bank0,
    input wire [`KD_GP_VW-1:0] gp_bank1,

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
  // Only the RTT bounds are checked here
  wire [`KD_GP_VW-1:0] gp = epoch_odd ? gp_bank1 : gp_bank0;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [`KD_RTT_W-1:0] rtt_min = `KD_GP(gp, `KD_GP_RTT_MIN, `KD_RTT_W);
  wire [`KD_RTT_W-1:0] rtt_max = `KD_GP(gp, `KD_GP_RTT_MAX, `KD_RTT_W);
  wire [`KD_GT_W-1:0] grant_type = m_grant_data[`KD_GR_TYPE];

  // TRACKERS
  reg reads_open_reg;
  reg register_sent_reg;
  reg [`KD_LINK_W-1:0] register_link_reg;
  reg release_owed_reg;  // REGISTER sent, neither ranged nor deregistered since
  reg rst_past_reg;

  wire grant_take = m_grant_valid && m_grant_ready;

  always @(posedge clk) begin
    rst_past_reg <= rst_n;
    if (!rst_n) begin
      reads_open_reg    <= 1'b0;
      register_sent_reg <= 1'b0;
      register_link_reg <= {`KD_LINK_W{1'b0}};
      release_owed_reg  <= 1'b0;
    end else begin
      if (aux_valid && aux_ready && !aux_write) begin
        reads_open_reg <= 1'b1;
      end else if (aux_rvalid) begin
        reads_open_reg <= 1'b0;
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
  a_one_read_open :
  assert property (@(posedge clk) disable iff (!rst_n) reads_open_reg |-> !aux_valid);
  a_write_only_dyn :
  assert property (@(posedge clk) disable iff (!rst_n)
      aux_valid && aux_write |-> aux_tgt == `KD_TGT_DYN && aux_wdata[`KD_LD_RTTVALID]);

  // GRANT REQUESTS
  a_grant_type :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_grant_valid |-> grant_type == `KD_GT_REGISTER || grant_type == `KD_GT_RANGE ||
      grant_type == `KD_GT_DEREGISTER);
  a_range_after_register :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_grant_valid && grant_type == `KD_GT_RANGE |->
      register_sent_reg && register_link_reg == m_grant_data[`KD_GR_LINK]);
  a_range_sizes :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_grant_valid && grant_type == `KD_GT_RANGE |->
      m_grant_data[`KD_GR_RTT] == rtt_min &&
      m_grant_data[`KD_GR_GRANT] == {{(`KD_Q_W - `KD_RTT_W) {1'b0}}, rtt_max - rtt_min} &&
      !m_grant_data[`KD_GR_BUNDLE]);
  a_no_grant_in_messages :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_grant_valid && grant_type != `KD_GT_RANGE |-> m_grant_data[`KD_GR_GRANT] == '0);

  // STATE WRITES
  a_state_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      st_wr_valid |-> st_wr_from == `KD_ST_RANGING &&
      (st_wr_to == `KD_ST_ACTIVE || st_wr_to == `KD_ST_FREE));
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

endmodule

bind kd_disc kd_disc_chk u_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .epoch_odd     (epoch[0]),
    .ctrl_enable   (ctrl_enable),
    .gp_bank0      (gp_bank0),
    .gp_bank1      (gp_bank1),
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
