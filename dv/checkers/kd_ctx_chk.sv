`include "kd_defs.vh"

module kd_ctx_chk #(
    parameter NLINK        = `KD_NLINK,
    parameter NONU         = `KD_NONU,
    parameter AUX_WAIT_MAX = 4096        // clocks an accepted aux request may wait for its answer
) (
    input logic clk,
    input logic rst_n,

    input logic [ NLINK*`KD_ST_W-1:0] st_vec,
    input logic [          NLINK-1:0] active_vec,
    input logic [          NLINK-1:0] await_vec,
    input logic [          NLINK-1:0] busy_vec,
    input logic [          NLINK-1:0] lc_bank_vec,
    input logic [           NONU-1:0] blocked_vec,
    input logic [NLINK*`KD_ONU_W-1:0] lc_onu0_w,
    input logic [NLINK*`KD_ONU_W-1:0] lc_onu1_w,
    input logic [          NLINK-1:0] lc_blk0_w,
    input logic [          NLINK-1:0] lc_blk1_w,

    input logic                  tk_accept_valid,
    input logic [`KD_LINK_W-1:0] tk_accept_link,
    input logic                  tk_accept_drain,
    input logic                  pw_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [  `KD_PW_W-1:0] pw_data,          // type and link only
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                  tl_restart,
    input logic                  block_valid,
    input logic [ `KD_ONU_W-1:0] block_onu,
    input logic                  bmn_st_valid,
    input logic [`KD_LINK_W-1:0] bmn_st_link,
    input logic [  `KD_ST_W-1:0] bmn_st_to,
    input logic                  bmn_st_taken,
    input logic                  rd_ld_valid,
    input logic                  wr_ld_valid,

    input logic                  reg_aux_valid,
    input logic                  reg_aux_ready,
    input logic [ `KD_TGT_W-1:0] reg_aux_tgt,
    input logic                  reg_aux_write,
    input logic                  reg_aux_active,
    input logic [`KD_LINK_W-1:0] reg_aux_index,
    input logic [`KD_AUX_DW-1:0] reg_aux_wdata,
    input logic                  reg_aux_rvalid,

    input logic                  cfg_aux_valid,
    input logic                  cfg_aux_ready,
    input logic [ `KD_TGT_W-1:0] cfg_aux_tgt,
    input logic                  cfg_aux_write,
    input logic                  cfg_aux_active,
    input logic [`KD_LINK_W-1:0] cfg_aux_index,
    input logic [`KD_AUX_DW-1:0] cfg_aux_wdata,
    input logic                  cfg_aux_rvalid,

    input logic                  dsc_aux_valid,
    input logic                  dsc_aux_ready,
    input logic [ `KD_TGT_W-1:0] dsc_aux_tgt,
    input logic                  dsc_aux_write,
    input logic                  dsc_aux_active,
    input logic [`KD_LINK_W-1:0] dsc_aux_index,
    input logic [`KD_AUX_DW-1:0] dsc_aux_wdata,
    input logic                  dsc_aux_rvalid
);

  localparam NCLIENT = 3;

  // AUX CLIENTS
  logic [NCLIENT-1:0] cl_valid;
  logic [NCLIENT-1:0] cl_ready;
  logic [NCLIENT-1:0] cl_rvalid;
  logic [NCLIENT-1:0] cl_write;
  logic [NCLIENT-1:0][`KD_TGT_W-1:0] cl_tgt;
  logic [NCLIENT-1:0][`KD_TGT_W+1+1+`KD_LINK_W+`KD_AUX_DW-1:0] cl_request;

  assign cl_valid = {dsc_aux_valid, cfg_aux_valid, reg_aux_valid};
  assign cl_ready = {dsc_aux_ready, cfg_aux_ready, reg_aux_ready};
  assign cl_rvalid = {dsc_aux_rvalid, cfg_aux_rvalid, reg_aux_rvalid};
  assign cl_write = {dsc_aux_write, cfg_aux_write, reg_aux_write};
  assign cl_tgt = {dsc_aux_tgt, cfg_aux_tgt, reg_aux_tgt};
  assign cl_request[0] = {reg_aux_tgt, reg_aux_write, reg_aux_active, reg_aux_index, reg_aux_wdata};
  assign cl_request[1] = {cfg_aux_tgt, cfg_aux_write, cfg_aux_active, cfg_aux_index, cfg_aux_wdata};
  assign cl_request[2] = {dsc_aux_tgt, dsc_aux_write, dsc_aux_active, dsc_aux_index, dsc_aux_wdata};

  // Outstanding requests and their wait
  logic [3:0] outstanding_reg[NCLIENT];
  logic [31:0] wait_reg[NCLIENT];

  always_ff @(posedge clk) begin
    for (int c = 0; c < NCLIENT; c++) begin
      if (!rst_n) begin
        outstanding_reg[c] <= '0;
        wait_reg[c] <= '0;
      end else begin
        outstanding_reg[c] <= outstanding_reg[c] + 4'(cl_valid[c] && cl_ready[c]) - 4'(cl_rvalid[c]);
        if (cl_rvalid[c] || outstanding_reg[c] == 0) begin
          wait_reg[c] <= '0;
        end else begin
          wait_reg[c] <= wait_reg[c] + 1;
        end
      end
    end
  end

  genvar c;
  generate
    for (c = 0; c < NCLIENT; c++) begin : g_client
      a_aux_stable :
      assert property (@(posedge clk) disable iff (!rst_n)
          cl_valid[c] && !cl_ready[c] |=> cl_valid[c] && $stable(
          cl_request[c]
      ))
      else $error("kd_ctx_chk: aux client %0d changed a waiting request", c);

      a_aux_no_win_write :
      assert property (@(posedge clk) disable iff (!rst_n)
          cl_valid[c] && cl_write[c] |-> cl_tgt[c] != `KD_TGT_WIN)
      else $error("kd_ctx_chk: aux client %0d writes the window table", c);

      a_aux_no_spurious :
      assert property (@(posedge clk) disable iff (!rst_n) cl_rvalid[c] |-> outstanding_reg[c] != 0)
      else $error("kd_ctx_chk: aux client %0d answered without a request", c);

      a_aux_answered :
      assert property (@(posedge clk) disable iff (!rst_n) wait_reg[c] < AUX_WAIT_MAX)
      else $error("kd_ctx_chk: aux client %0d request not answered in %0d clocks", c, AUX_WAIT_MAX);
    end
  endgenerate

  // TOKENS
  wire place_gate = pw_valid && pw_data[`KD_PW_TYPE] == `KD_GT_GATE;

  a_token_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) (await_vec & busy_vec) == '0)
  else $error("kd_ctx_chk: a link is both awaiting and busy");

  a_place_busy :
  assert property (@(posedge clk) disable iff (!rst_n) place_gate |-> busy_vec[pw_data[`KD_PW_LINK]])
  else $error("kd_ctx_chk: window placed for link %0d, which is not busy", pw_data[`KD_PW_LINK]);

  // A window placed in the clock of a time load would lose its await, and its GATE would then
  // be a second grant next to the one the START re-poll brings.
  a_no_place_on_restart :
  assert property (@(posedge clk) disable iff (!rst_n) !(place_gate && tl_restart))
  else $error("kd_ctx_chk: window placed in the clock of a time load");

  // A START re-poll takes the token of an idle link, so only a close without a grant needs await
  a_accept_not_busy :
  assert property (@(posedge clk) disable iff (!rst_n) tk_accept_valid |-> !busy_vec[tk_accept_link])
  else $error("kd_ctx_chk: token accept for busy link %0d", tk_accept_link);

  a_close_awaiting :
  assert property (@(posedge clk) disable iff (!rst_n)
      tk_accept_valid && tk_accept_drain |-> await_vec[tk_accept_link])
  else $error("kd_ctx_chk: token close for link %0d, which is not awaiting", tk_accept_link);

  // DYNAMIC RAM PORT
  a_ld_one_access :
  assert property (@(posedge clk) disable iff (!rst_n) !(rd_ld_valid && wr_ld_valid))
  else $error("kd_ctx_chk: dynamic word read and written in one clock");

  // STATE INVARIANTS
  logic [NLINK-1:0] state_legal;
  logic [NLINK-1:0] active_expect;
  logic [NLINK-1:0] blk_copy_ok;

  always_comb begin
    for (int l = 0; l < NLINK; l++) begin
      logic [ `KD_ST_W-1:0] state;
      logic [`KD_ONU_W-1:0] onu0;
      logic [`KD_ONU_W-1:0] onu1;
      state = st_vec[`KD_ST_W*l+:`KD_ST_W];
      onu0 = lc_onu0_w[`KD_ONU_W*l+:`KD_ONU_W];
      onu1 = lc_onu1_w[`KD_ONU_W*l+:`KD_ONU_W];
      state_legal[l] = state <= `KD_ST_QUARANTINED;
      active_expect[l] = state == `KD_ST_ACTIVE && !blocked_vec[lc_bank_vec[l]?onu1 : onu0];
      blk_copy_ok[l] = lc_blk0_w[l] == blocked_vec[onu0] && lc_blk1_w[l] == blocked_vec[onu1];
    end
  end

  a_state_legal :
  assert property (@(posedge clk) disable iff (!rst_n) &state_legal)
  else $error("kd_ctx_chk: illegal link state code");

  a_active_vec :
  assert property (@(posedge clk) disable iff (!rst_n) active_vec == active_expect)
  else $error("kd_ctx_chk: active_vec does not match state and blocked ONU");

  a_blocked_copy :
  assert property (@(posedge clk) disable iff (!rst_n) &blk_copy_ok)
  else $error("kd_ctx_chk: per-link blocked copy out of step with the ONU bit");

  // ROGUE BLOCK AND BURST-MONITOR STATE WRITE
  logic [`KD_ONU_W:0] block_index;
  always_comb block_index = {1'b0, block_onu};

  a_block_sets :
  assert property (@(posedge clk) disable iff (!rst_n)
      block_valid && block_index < NONU |=> blocked_vec[$past(
      block_onu
  )])
  else $error("kd_ctx_chk: a rogue block did not set the ONU's blocked bit");

  // A taken write lands unless the commit or the intake wins the link in the same clock.
  a_bmn_taken_lands :
  assert property (@(posedge clk) disable iff (!rst_n)
      bmn_st_taken |=> st_vec[`KD_ST_W*$past(
      bmn_st_link
  )+:`KD_ST_W] == $past(
      bmn_st_to
  ))
  else $error("kd_ctx_chk: a taken burst-monitor state write did not land");

  a_bmn_taken_valid :
  assert property (@(posedge clk) disable iff (!rst_n) bmn_st_taken |-> bmn_st_valid)
  else $error("kd_ctx_chk: burst-monitor write taken without a request");

  // COVER STATE TRANSITIONS
  // Bit from * 8 + to is set in a clock where some link moved between those states.
  logic [NLINK*`KD_ST_W-1:0] st_prev;
  logic st_prev_valid;  // sampled out of reset
  /* verilator lint_off UNUSEDSIGNAL */
  logic [63:0] moved;  // the table's nine transitions only
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk) begin
    st_prev <= st_vec;
    st_prev_valid <= rst_n;
    moved <= '0;
    if (rst_n && st_prev_valid && st_vec != st_prev) begin
      for (int l = 0; l < NLINK; l++) begin
        if (st_vec[l*`KD_ST_W+:`KD_ST_W] != st_prev[l*`KD_ST_W+:`KD_ST_W])
          moved[{st_prev[l*`KD_ST_W+:`KD_ST_W], st_vec[l*`KD_ST_W+:`KD_ST_W]}] <= 1'b1;
      end
    end
  end

  c_free_to_ranging :
  cover property (@(posedge clk) disable iff (!rst_n) moved[{`KD_ST_FREE, `KD_ST_RANGING}]);
  c_ranging_to_draining :
  cover property (@(posedge clk) disable iff (!rst_n) moved[{`KD_ST_RANGING, `KD_ST_DRAINING}]);
  c_active_to_draining :
  cover property (@(posedge clk) disable iff (!rst_n) moved[{`KD_ST_ACTIVE, `KD_ST_DRAINING}]);
  c_quarantined_to_draining :
  cover property (@(posedge clk) disable iff (!rst_n) moved[{`KD_ST_QUARANTINED, `KD_ST_DRAINING}]);
  c_ranging_to_active :
  cover property (@(posedge clk) disable iff (!rst_n) moved[{`KD_ST_RANGING, `KD_ST_ACTIVE}]);
  c_ranging_to_free :
  cover property (@(posedge clk) disable iff (!rst_n) moved[{`KD_ST_RANGING, `KD_ST_FREE}]);
  c_active_to_quarantined :
  cover property (@(posedge clk) disable iff (!rst_n) moved[{`KD_ST_ACTIVE, `KD_ST_QUARANTINED}]);
  c_quarantined_to_ranging :
  cover property (@(posedge clk) disable iff (!rst_n) moved[{`KD_ST_QUARANTINED, `KD_ST_RANGING}]);
  c_draining_to_free :
  cover property (@(posedge clk) disable iff (!rst_n) moved[{`KD_ST_DRAINING, `KD_ST_FREE}]);

endmodule

bind kd_ctx kd_ctx_chk #(
    .NLINK(NLINK),
    .NONU (NONU)
) u_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .st_vec         (st_vec),
    .active_vec     (active_vec),
    .await_vec      (await_vec),
    .busy_vec       (busy_vec),
    .lc_bank_vec    (lc_bank_vec),
    .blocked_vec    (blocked_vec),
    .lc_onu0_w      (lc_onu0_w),
    .lc_onu1_w      (lc_onu1_w),
    .lc_blk0_w      (lc_blk0_w),
    .lc_blk1_w      (lc_blk1_w),
    .tk_accept_valid(tk_accept_valid),
    .tk_accept_link (tk_accept_link),
    .tk_accept_drain(tk_accept_drain),
    .pw_valid       (pw_valid),
    .pw_data        (pw_data),
    .tl_restart     (tl_restart),
    .block_valid    (block_valid),
    .block_onu      (block_onu),
    .bmn_st_valid   (bmn_st_valid),
    .bmn_st_link    (bmn_st_link),
    .bmn_st_to      (bmn_st_to),
    .bmn_st_taken   (bmn_st_taken),
    .rd_ld_valid    (rd_ld_valid),
    .wr_ld_valid    (wr_ld_valid),
    .reg_aux_valid  (reg_aux_valid),
    .reg_aux_ready  (reg_aux_ready),
    .reg_aux_tgt    (reg_aux_tgt),
    .reg_aux_write  (reg_aux_write),
    .reg_aux_active (reg_aux_active),
    .reg_aux_index  (reg_aux_index),
    .reg_aux_wdata  (reg_aux_wdata),
    .reg_aux_rvalid (reg_aux_rvalid),
    .cfg_aux_valid  (cfg_aux_valid),
    .cfg_aux_ready  (cfg_aux_ready),
    .cfg_aux_tgt    (cfg_aux_tgt),
    .cfg_aux_write  (cfg_aux_write),
    .cfg_aux_active (cfg_aux_active),
    .cfg_aux_index  (cfg_aux_index),
    .cfg_aux_wdata  (cfg_aux_wdata),
    .cfg_aux_rvalid (cfg_aux_rvalid),
    .dsc_aux_valid  (dsc_aux_valid),
    .dsc_aux_ready  (dsc_aux_ready),
    .dsc_aux_tgt    (dsc_aux_tgt),
    .dsc_aux_write  (dsc_aux_write),
    .dsc_aux_active (dsc_aux_active),
    .dsc_aux_index  (dsc_aux_index),
    .dsc_aux_wdata  (dsc_aux_wdata),
    .dsc_aux_rvalid (dsc_aux_rvalid)
);
