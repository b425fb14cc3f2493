// Discovery, registration, ranging, reranging and deregistration handshakes with the ONUs.
`include "kd_defs.vh"

module kd_disc #(
    parameter NLINK = `KD_NLINK
) (
    input wire clk,
    input wire rst_n,

    input wire [ `KD_TIME_W-1:0] now,
    input wire                   mpcp_load,
    input wire [`KD_EPOCH_W-1:0] epoch,
    input wire                   ctrl_enable,
    input wire [  `KD_GP_VW-1:0] gp_bank0,
    input wire [  `KD_GP_VW-1:0] gp_bank1,

    // COMMIT
    input  wire commit_swap,
    output wire swap_defer,

    input wire [NLINK*`KD_ST_W-1:0] st_vec,
    input wire [         NLINK-1:0] await_vec,
    input wire [         NLINK-1:0] busy_vec,
    input wire [         NLINK-1:0] pending_vec,

    // COLLISION IN A DISCOVERY WINDOW
    input wire disc_coll,

    // REGISTRATION RECORDS
    input  wire                 s_drec_valid,
    output wire                 s_drec_ready,
    input  wire [`KD_REC_W-1:0] s_drec_data,

    // GRANT REQUESTS TO THE TIMELINE
    output wire                m_grant_valid,
    input  wire                m_grant_ready,
    output wire [`KD_GR_W-1:0] m_grant_data,

    // PLACED WINDOWS
    input wire                pw_valid,
    input wire [`KD_PW_W-1:0] pw_data,
    input wire [`KD_RTT_W-1:0] pw_rtt_max,

    // STATE WRITE
    output wire                  st_wr_valid,
    output wire [`KD_LINK_W-1:0] st_wr_link,
    output wire [  `KD_ST_W-1:0] st_wr_from,
    output wire [  `KD_ST_W-1:0] st_wr_to,

    output wire                  rp_start_valid,
    output wire [`KD_LINK_W-1:0] rp_start_link,

    // DRAIN DONE
    input  wire                  drain_valid,
    output wire                  drain_ready,
    input  wire [`KD_LINK_W-1:0] drain_link,

    // CONTEXT ACCESS
    output wire                  aux_valid,
    input  wire                  aux_ready,
    output wire [ `KD_TGT_W-1:0] aux_tgt,
    output wire                  aux_write,
    output wire                  aux_active,
    output wire [`KD_LINK_W-1:0] aux_index,
    output wire [`KD_AUX_DW-1:0] aux_wdata,
    input  wire                  aux_rvalid,
    input  wire [`KD_AUX_DW-1:0] aux_rdata,

    output wire        regf_valid,
    output wire [95:0] regf_data,

    output wire        evt_valid,
    input  wire        evt_ready,
    output wire [31:0] evt_data,

    // DROP_WINDOW and DROP_MALF strobes of the intake in this clock
    input  wire [         1:0] cnt_shared,
    output wire [`KD_NCNT-1:0] cnt_inc
);

  // DEREGISTRATION STATES
  localparam DS_W = 2;
  localparam [DS_W-1:0] DS_IDLE = 2'd0;
  localparam [DS_W-1:0] DS_RD_LC = 2'd1;
  localparam [DS_W-1:0] DS_LC_WAIT = 2'd2;
  localparam [DS_W-1:0] DS_SEND = 2'd3;

  localparam LFSR_SEED = 16'hace1;
  localparam LFSR_TAPS = 16'hb400;

  // GLOBALS OF THE CURRENT EPOCH
  /* verilator lint_off UNUSEDSIGNAL */
  // Most global parameters belong to other units
  wire [`KD_GP_VW-1:0] gp = epoch[0] ? gp_bank1 : gp_bank0;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [`KD_RTT_W-1:0] rtt_min = `KD_GP(gp, `KD_GP_RTT_MIN, `KD_RTT_W);
  wire [`KD_RTT_W-1:0] rtt_max = `KD_GP(gp, `KD_GP_RTT_MAX, `KD_RTT_W);
  wire [15:0] rx_tolerance = `KD_GP(gp, `KD_GP_RX_TOL, 16);
  wire [15:0] miss_timeout = `KD_GP(gp, `KD_GP_MISS_TMO, 16);
  wire [3:0] range_retries = `KD_GP(gp, `KD_GP_RETRIES, 4);
  wire [4:0] backoff_log2 = `KD_GP(gp, `KD_GP_BACKOFF, 5);
  wire [`KD_TIME_W-1:0] disc_period = `KD_GP(gp, `KD_GP_DISC_PERIOD, `KD_TIME_W);
  wire [15:0] disc_oh = `KD_GP(gp, `KD_GP_DISC_OH, 16);
  wire [15:0] disc_spread = `KD_GP(gp, `KD_GP_DISC_SPREAD, 16);
  wire disc_on = |disc_period;

  reg [DS_W-1:0] drg_state_reg;
  reg [DS_W-1:0] drg_state_next;

  // DEREGISTRATION CONTEXT
  reg [`KD_LINK_W-1:0] drain_link_reg;
  reg [`KD_LLID_W-1:0] drain_llid_reg;
  reg [`KD_ONU_W-1:0] drain_onu_reg;

  // A time load discards the ranging GATE if it has not left yet, also when
  // it loads the value now already holds. The attempt is failed at once so
  // that it does not wait on a window that was never sent.
  reg time_jump_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      time_jump_reg <= 1'b0;
    end else begin
      time_jump_reg <= mpcp_load;
    end
  end

  // LFSR FOR BACKOFFS
  reg  [15:0] lfsr_reg;
  wire [15:0] lfsr_next = {1'b0, lfsr_reg[15:1]} ^ (lfsr_reg[0] ? LFSR_TAPS : 16'h0000);

  always @(posedge clk) begin
    if (!rst_n) begin
      lfsr_reg <= LFSR_SEED;
    end else begin
      lfsr_reg <= lfsr_next;
    end
  end

  // DISCOVERY WINDOWS
  wire disc_port_free;
  wire disc_start;
  wire disc_req_valid;
  wire [`KD_EPOCH_W-1:0] disc_req_epoch;
  wire [`KD_Q_W-1:0] disc_req_grant;
  wire [`KD_RTT_W-1:0] disc_req_rtt;
  wire disc_placed;
  wire match_valid;
  wire [`KD_TIME_W-1:0] match_rx;
  wire match_hit;

  kd_disc_win u_win (
      .clk         (clk),
      .rst_n       (rst_n),
      .now         (now),
      .time_jump   (time_jump_reg),
      .epoch       (epoch),
      .ctrl_enable (ctrl_enable),
      .disc_period (disc_period),
      .rtt_min     (rtt_min),
      .rtt_max     (rtt_max),
      .disc_oh     (disc_oh),
      .disc_spread (disc_spread),
      .disc_coll   (disc_coll),
      .backoff_bits(lfsr_reg[15:14]),
      .port_free   (disc_port_free),
      .req_start   (disc_start),
      .req_valid   (disc_req_valid),
      .req_ready   (m_grant_ready),
      .req_epoch   (disc_req_epoch),
      .req_grant   (disc_req_grant),
      .req_rtt     (disc_req_rtt),
      .pw_valid    (pw_valid),
      .pw_data     (pw_data),
      .pw_rtt_max  (pw_rtt_max),
      .win_placed  (disc_placed),
      .match_valid (match_valid),
      .match_rx    (match_rx),
      .match_hit   (match_hit)
  );

  // RECORD INTAKE
  wire                  rec_ack;
  wire [`KD_LINK_W-1:0] rec_link;
  wire [`KD_LLID_W-1:0] rec_llid;
  wire                  rec_nack;
  wire [`KD_TIME_W-1:0] rec_rx;
  wire [`KD_TIME_W-1:0] rec_stamp;
  wire [`KD_TIME_W-1:0] rec_meas;
  wire [  `KD_NCNT-1:0] rec_cnt_inc;

  kd_disc_rec u_rec (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_drec_valid(s_drec_valid),
      .s_drec_ready(s_drec_ready),
      .s_drec_data (s_drec_data),
      .disc_on     (disc_on),
      .match_valid (match_valid),
      .match_rx    (match_rx),
      .match_hit   (match_hit),
      .ack_valid   (rec_ack),
      .ack_link    (rec_link),
      .ack_llid    (rec_llid),
      .ack_nack    (rec_nack),
      .ack_rx      (rec_rx),
      .ack_stamp   (rec_stamp),
      .ack_meas    (rec_meas),
      .regf_valid  (regf_valid),
      .regf_data   (regf_data),
      .cnt_shared  (cnt_shared),
      .cnt_inc     (rec_cnt_inc)
  );

  // RANGING
  wire                  rng_port_free;
  wire                  rng_uses_port;
  wire                  rng_swap_defer;
  wire                  rng_grant_valid;
  wire [  `KD_GR_W-1:0] rng_grant_data;
  wire                  rng_aux_valid;
  wire [ `KD_TGT_W-1:0] rng_aux_tgt;
  wire                  rng_aux_write;
  wire                  rng_aux_active;
  wire [`KD_LINK_W-1:0] rng_aux_index;
  wire [`KD_AUX_DW-1:0] rng_aux_wdata;
  wire                  range_ok;
  wire                  range_fail;

  kd_disc_range #(
      .NLINK(NLINK)
  ) u_range (
      .clk           (clk),
      .rst_n         (rst_n),
      .now           (now),
      .time_jump     (time_jump_reg),
      .commit_swap   (commit_swap),
      .ctrl_enable   (ctrl_enable),
      .random        (lfsr_reg),
      .rtt_min       (rtt_min),
      .rtt_max       (rtt_max),
      .rx_tolerance  (rx_tolerance),
      .miss_timeout  (miss_timeout),
      .range_retries (range_retries),
      .backoff_log2  (backoff_log2),
      .st_vec        (st_vec),
      .await_vec     (await_vec),
      .busy_vec      (busy_vec),
      .pending_vec   (pending_vec),
      .ack_valid     (rec_ack),
      .ack_link      (rec_link),
      .ack_llid      (rec_llid),
      .ack_nack      (rec_nack),
      .ack_rx        (rec_rx),
      .ack_stamp     (rec_stamp),
      .ack_meas      (rec_meas),
      .port_free     (rng_port_free),
      .uses_port     (rng_uses_port),
      .swap_defer    (rng_swap_defer),
      .grant_valid   (rng_grant_valid),
      .grant_ready   (m_grant_ready),
      .grant_data    (rng_grant_data),
      .pw_valid      (pw_valid),
      .pw_data       (pw_data),
      .aux_valid     (rng_aux_valid),
      .aux_ready     (aux_ready),
      .aux_tgt       (rng_aux_tgt),
      .aux_write     (rng_aux_write),
      .aux_active    (rng_aux_active),
      .aux_index     (rng_aux_index),
      .aux_wdata     (rng_aux_wdata),
      .aux_rvalid    (aux_rvalid),
      .aux_rdata     (aux_rdata),
      .st_wr_valid   (st_wr_valid),
      .st_wr_link    (st_wr_link),
      .st_wr_from    (st_wr_from),
      .st_wr_to      (st_wr_to),
      .rp_start_valid(rp_start_valid),
      .rp_start_link (rp_start_link),
      .evt_valid     (evt_valid),
      .evt_ready     (evt_ready),
      .evt_data      (evt_data),
      .range_ok      (range_ok),
      .range_fail    (range_fail)
  );

  // PORT OWNERSHIP
  wire drg_idle = drg_state_reg == DS_IDLE;

  // A discovery window request goes first, then a drain, then ranging
  assign disc_port_free = drg_idle && !rng_uses_port;
  assign drain_ready = drg_idle && ctrl_enable && !rng_uses_port && !disc_start && !disc_req_valid;

  wire drain_take = drain_valid && drain_ready;

  assign rng_port_free = drg_idle && !drain_take && !disc_start && !disc_req_valid;

  // DEREGISTRATION STATE MACHINE
  always @(*) begin
    drg_state_next = drg_state_reg;
    case (drg_state_reg)
      DS_IDLE: begin
        if (drain_take) begin
          drg_state_next = DS_RD_LC;
        end
      end
      DS_RD_LC: begin
        if (aux_ready) begin
          drg_state_next = DS_LC_WAIT;
        end
      end
      DS_LC_WAIT: begin
        if (aux_rvalid) begin
          drg_state_next = DS_SEND;
        end
      end
      DS_SEND: begin
        if (m_grant_ready) begin
          drg_state_next = DS_IDLE;
        end
      end
      default: drg_state_next = DS_IDLE;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      drg_state_reg <= DS_IDLE;
    end else begin
      drg_state_reg <= drg_state_next;
    end
  end

  always @(posedge clk) begin
    if (drain_take) begin
      drain_link_reg <= drain_link;
    end

    if (drg_state_reg == DS_LC_WAIT && aux_rvalid) begin
      drain_llid_reg <= aux_rdata[`KD_LC_LLID];
      drain_onu_reg  <= aux_rdata[`KD_LC_ONU];
    end
  end

  // kd_cfg frees a drained link in the clock of the take, and a commit that rebinds it can land
  // once it reads FREE. No commit lands from the clock after the take until the link's ONU and
  // LLID have been read, so the record carries the values of the link that drained.
  assign swap_defer = rng_swap_defer || drg_state_reg == DS_RD_LC || drg_state_reg == DS_LC_WAIT;

  // CONTEXT ACCESS
  wire drg_aux_valid = drg_state_reg == DS_RD_LC;

  assign aux_valid = drg_aux_valid || rng_aux_valid;
  assign aux_tgt = drg_aux_valid ? `KD_TGT_LINKCFG : rng_aux_tgt;
  assign aux_write = !drg_aux_valid && rng_aux_write;
  assign aux_active = drg_aux_valid || rng_aux_active;
  assign aux_index = drg_aux_valid ? drain_link_reg : rng_aux_index;
  assign aux_wdata = rng_aux_wdata;

  // GRANT REQUESTS
  // kd_tl takes the parameter bank of these records from its own epoch input and
  // reads no epoch from them. Their epoch field therefore comes from a register,
  // which keeps the epoch port off m_grant_data. The register holds while a
  // record waits for kd_tl, because a commit may land during the wait.
  reg [`KD_EPOCH_W-1:0] rec_epoch_reg;
  reg [`KD_GR_W-1:0] grant_word;

  always @(posedge clk) begin
    if (!m_grant_valid || m_grant_ready) begin
      rec_epoch_reg <= epoch;
    end
  end

  always @(*) begin
    grant_word = {`KD_GR_W{1'b0}};
    grant_word[`KD_GR_EPOCH] = rec_epoch_reg;
    if (drg_state_reg == DS_SEND) begin
      grant_word[`KD_GR_TYPE] = `KD_GT_DEREGISTER;
      grant_word[`KD_GR_LINK] = drain_link_reg;
      grant_word[`KD_GR_ONU]  = drain_onu_reg;
      grant_word[`KD_GR_LLID] = drain_llid_reg;
    end else if (disc_req_valid) begin
      grant_word[`KD_GR_TYPE]  = `KD_GT_DISC;
      grant_word[`KD_GR_EPOCH] = disc_req_epoch;
      grant_word[`KD_GR_LLID]  = `KD_LLID_BCAST;
      grant_word[`KD_GR_GRANT] = disc_req_grant;
      grant_word[`KD_GR_RTT]   = disc_req_rtt;
    end else begin
      grant_word = grant_word | rng_grant_data;
    end
  end

  assign m_grant_valid = drg_state_reg == DS_SEND || disc_req_valid || rng_grant_valid;
  assign m_grant_data  = grant_word;

  // COUNTERS
  reg [`KD_NCNT-1:0] cnt_inc_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      cnt_inc_reg <= {`KD_NCNT{1'b0}};
    end else begin
      cnt_inc_reg                   <= {`KD_NCNT{1'b0}};
      cnt_inc_reg[`KD_C_RANGE_OK]   <= range_ok;
      cnt_inc_reg[`KD_C_RANGE_FAIL] <= range_fail;
      cnt_inc_reg[`KD_C_DISC_OPEN]  <= disc_placed;
    end
  end

  assign cnt_inc = cnt_inc_reg | rec_cnt_inc;

endmodule
