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
    input wire pw_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // ONU and bundle fields of placed windows are not needed here
    input wire [`KD_PW_W-1:0] pw_data,
    /* verilator lint_on UNUSEDSIGNAL */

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
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the LLID, ONU and parameter fields are read back
    input  wire [`KD_AUX_DW-1:0] aux_rdata,
    /* verilator lint_on UNUSEDSIGNAL */

    output wire        regf_valid,
    output wire [95:0] regf_data,

    output wire        evt_valid,
    input  wire        evt_ready,
    output wire [31:0] evt_data,

    // DROP_WINDOW and DROP_MALF strobes of the intake in this clock
    input  wire [         1:0] cnt_shared,
    output wire [`KD_NCNT-1:0] cnt_inc
);

  // RANGING STATES
  localparam RS_W = 5;
  localparam [RS_W-1:0] RS_IDLE = 5'd0;
  localparam [RS_W-1:0] RS_START = 5'd1;
  localparam [RS_W-1:0] RS_RD_LC = 5'd2;
  localparam [RS_W-1:0] RS_LC_WAIT = 5'd3;
  localparam [RS_W-1:0] RS_RD_OP = 5'd4;
  localparam [RS_W-1:0] RS_OP_WAIT = 5'd5;
  localparam [RS_W-1:0] RS_SEND_REG = 5'd6;
  localparam [RS_W-1:0] RS_SEND_RANGE = 5'd7;
  localparam [RS_W-1:0] RS_WAIT = 5'd8;
  localparam [RS_W-1:0] RS_WR_DYN = 5'd9;
  localparam [RS_W-1:0] RS_RANGED = 5'd10;
  localparam [RS_W-1:0] RS_OK_EVT = 5'd11;
  localparam [RS_W-1:0] RS_FAILED = 5'd12;
  localparam [RS_W-1:0] RS_BACKOFF = 5'd13;
  localparam [RS_W-1:0] RS_GIVE_UP = 5'd14;
  localparam [RS_W-1:0] RS_FAIL_EVT = 5'd15;
  localparam [RS_W-1:0] RS_DEREG_WAIT = 5'd16;
  localparam [RS_W-1:0] RS_SEND_DEREG = 5'd17;
  localparam [RS_W-1:0] RS_RERANGE = 5'd18;

  // DEREGISTRATION STATES
  localparam DS_W = 2;
  localparam [DS_W-1:0] DS_IDLE = 2'd0;
  localparam [DS_W-1:0] DS_RD_LC = 2'd1;
  localparam [DS_W-1:0] DS_LC_WAIT = 2'd2;
  localparam [DS_W-1:0] DS_SEND = 2'd3;

  localparam ATTEMPT_W = 5;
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

  reg [RS_W-1:0] rng_state_reg;
  reg [RS_W-1:0] rng_state_next;
  reg [DS_W-1:0] drg_state_reg;
  reg [DS_W-1:0] drg_state_next;

  // RANGING CONTEXT
  reg [`KD_LINK_W-1:0] link_reg;
  reg [`KD_LLID_W-1:0] llid_reg;
  reg [`KD_ONU_W-1:0] onu_reg;
  reg [`KD_OP_W-1:0] onu_param_reg;
  reg [`KD_SERIAL_W-1:0] serial_reg;
  reg [ATTEMPT_W-1:0] attempts_reg;
  reg [`KD_TIME_W-1:0] win_start_reg;
  reg [`KD_TIME_W-1:0] win_end_tol_reg;  // E + RX_TOLERANCE
  reg [`KD_TIME_W-1:0] win_expire_reg;  // E + MISS_TIMEOUT
  reg placed_reg;
  reg expired_reg;
  reg [`KD_TIME_W-1:0] backoff_end_reg;
  reg backoff_done_reg;
  reg ack_good_reg;
  reg ack_bad_reg;
  reg [`KD_RTT_W-1:0] ack_rtt_reg;
  reg [15:0] lfsr_reg;

  // ATTEMPT VALUES, FROZEN AT THE REGISTER RECORD
  reg [`KD_EPOCH_W-1:0] op_epoch_reg;  // epoch in which the ONU entry was read
  reg registered_reg;  // REGISTER taken, ONU entry read again for its epoch
  reg [`KD_RTT_W-1:0] att_rtt_min_reg;
  reg [`KD_RTT_W-1:0] att_rtt_max_reg;
  reg [`KD_RTT_W-1:0] att_span_reg;  // RTT_MAX - RTT_MIN
  reg [15:0] att_rx_tolerance_reg;
  reg [15:0] att_miss_timeout_reg;

  // DEREGISTRATION CONTEXT
  reg [`KD_LINK_W-1:0] drain_link_reg;
  reg [`KD_LLID_W-1:0] drain_llid_reg;
  reg [`KD_ONU_W-1:0] drain_onu_reg;

  // LINK STATE VIEW
  // A QUARANTINED link waits for reranging until it holds no token, no request
  // and no pending re-poll.
  reg [NLINK-1:0] waiting_vec_reg;
  reg time_jump_reg;

  genvar g;

  generate
    for (g = 0; g < NLINK; g = g + 1) begin : g_waiting
      always @(posedge clk) begin
        if (!rst_n) begin
          waiting_vec_reg[g] <= 1'b0;
        end else begin
          waiting_vec_reg[g] <= st_vec[g*`KD_ST_W+:`KD_ST_W] == `KD_ST_RANGING ||
              (st_vec[g*`KD_ST_W+:`KD_ST_W] == `KD_ST_QUARANTINED &&
               !await_vec[g] && !busy_vec[g] && !pending_vec[g]);
        end
      end
    end
  endgenerate

  wire [`KD_ST_W-1:0] link_state = st_vec[link_reg*`KD_ST_W+:`KD_ST_W];
  wire link_ranging = link_state == `KD_ST_RANGING;
  wire link_quarantined = link_state == `KD_ST_QUARANTINED;
  wire link_idle = !await_vec[link_reg] && !busy_vec[link_reg] && !pending_vec[link_reg];
  wire rerange_ok = ctrl_enable && link_quarantined && link_idle;

  // Lowest waiting link first
  reg [`KD_LINK_W-1:0] first_waiting;
  integer i;

  always @(*) begin
    first_waiting = {`KD_LINK_W{1'b0}};
    for (i = NLINK - 1; i >= 0; i = i - 1) begin
      if (waiting_vec_reg[i]) begin
        first_waiting = i[`KD_LINK_W-1:0];
      end
    end
  end

  // A time load discards the ranging GATE if it has not left yet, also when
  // it loads the value now already holds. The attempt is failed at once so
  // that it does not wait on a window that was never sent.
  always @(posedge clk) begin
    if (!rst_n) begin
      time_jump_reg <= 1'b0;
    end else begin
      time_jump_reg <= mpcp_load;
    end
  end

  // BACKOFF LFSR
  wire [15:0] lfsr_next = {1'b0, lfsr_reg[15:1]} ^ (lfsr_reg[0] ? LFSR_TAPS : 16'h0000);

  always @(posedge clk) begin
    if (!rst_n) begin
      lfsr_reg <= LFSR_SEED;
    end else begin
      lfsr_reg <= lfsr_next;
    end
  end

  // The LFSR gives at most 16 random bits, so BACKOFF above 16 draws from 0 to 2^16 - 1.
  reg [15:0] backoff_mask;
  integer b;

  always @(*) begin
    for (b = 0; b < 16; b = b + 1) begin
      backoff_mask[b] = backoff_log2 > b[4:0];
    end
  end

  wire [`KD_TIME_W-1:0] backoff_end = now + {16'd0, lfsr_reg & backoff_mask};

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
      .rx_tolerance(rx_tolerance),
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
      .ack_meas    (rec_meas),
      .regf_valid  (regf_valid),
      .regf_data   (regf_data),
      .cnt_shared  (cnt_shared),
      .cnt_inc     (rec_cnt_inc)
  );

  // ACK CHECK, FIRST STAGE
  reg                   ack_valid_reg;
  reg                   ack_fields_ok_reg;
  reg                   ack_after_start_reg;
  reg                   ack_before_end_reg;
  reg  [`KD_TIME_W-1:0] ack_meas_reg;

  /* verilator lint_off UNUSEDSIGNAL */
  // Wrap-safe compares use only the sign of the difference
  wire [`KD_TIME_W-1:0] rx_from_start = rec_rx - win_start_reg;
  wire [`KD_TIME_W-1:0] rx_to_end = win_end_tol_reg - rec_rx;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (!rst_n) begin
      ack_valid_reg <= 1'b0;
    end else begin
      ack_valid_reg <= rec_ack && rec_link == link_reg;
    end
  end

  always @(posedge clk) begin
    ack_fields_ok_reg   <= rec_llid == llid_reg && !rec_nack;
    ack_after_start_reg <= !rx_from_start[`KD_TIME_W-1];
    ack_before_end_reg  <= !rx_to_end[`KD_TIME_W-1];
    ack_meas_reg        <= rec_meas;
  end

  // ACK CHECK, SECOND STAGE
  wire meas_in_range = ~|ack_meas_reg[31:`KD_RTT_W] &&
                       ack_meas_reg[`KD_RTT_W-1:0] >= att_rtt_min_reg &&
                       ack_meas_reg[`KD_RTT_W-1:0] <= att_rtt_max_reg;
  wire ack_good = ack_fields_ok_reg && ack_after_start_reg && ack_before_end_reg && meas_in_range;

  // Only an ACK that arrives after the window is placed belongs to the attempt
  wire ack_counts = ack_valid_reg && placed_reg && rng_state_reg == RS_WAIT;

  // PORT OWNERSHIP
  wire rng_uses_port = rng_state_reg == RS_RD_LC || rng_state_reg == RS_LC_WAIT ||
                       rng_state_reg == RS_RD_OP || rng_state_reg == RS_OP_WAIT ||
                       rng_state_reg == RS_SEND_REG || rng_state_reg == RS_SEND_RANGE ||
                       rng_state_reg == RS_SEND_DEREG || rng_state_reg == RS_WR_DYN;
  wire drg_idle = drg_state_reg == DS_IDLE;

  // A discovery window request goes first, then a drain, then ranging
  assign disc_port_free = drg_idle && !rng_uses_port;
  assign drain_ready = drg_idle && ctrl_enable && !rng_uses_port && !disc_start && !disc_req_valid;

  wire drain_take = drain_valid && drain_ready;

  // Ranging may start a port access only when no deregistration or discovery owns the ports
  wire rng_port_free = drg_idle && !drain_take && !disc_start && !disc_req_valid;

  // RANGING STATE MACHINE
  wire attempts_left = attempts_reg + 1'b1 < {1'b0, range_retries} + 1'b1;

  always @(*) begin
    rng_state_next = rng_state_reg;
    case (rng_state_reg)
      RS_IDLE: begin
        if (ctrl_enable && |waiting_vec_reg) begin
          rng_state_next = RS_START;
        end
      end
      RS_START: begin
        if (link_quarantined) begin
          rng_state_next = rerange_ok ? RS_RERANGE : RS_IDLE;
        end else if (!link_ranging) begin
          rng_state_next = RS_IDLE;
        end else if (rng_port_free) begin
          rng_state_next = RS_RD_LC;
        end
      end
      // The state write names QUARANTINED, so RS_START sees whether it took
      RS_RERANGE: begin
        rng_state_next = RS_START;
      end
      RS_RD_LC: begin
        if (aux_ready) begin
          rng_state_next = RS_LC_WAIT;
        end
      end
      RS_LC_WAIT: begin
        if (aux_rvalid) begin
          rng_state_next = RS_RD_OP;
        end
      end
      RS_RD_OP: begin
        if (aux_ready) begin
          rng_state_next = RS_OP_WAIT;
        end
      end
      RS_OP_WAIT: begin
        if (aux_rvalid) begin
          if (!link_ranging) begin
            rng_state_next = RS_IDLE;
          end else begin
            rng_state_next = registered_reg ? RS_SEND_RANGE : RS_SEND_REG;
          end
        end
      end
      // A commit that landed after the ONU entry was read makes the entry of the
      // REGISTER record's epoch the one to use, so it is read again.
      RS_SEND_REG: begin
        if (m_grant_ready) begin
          rng_state_next = epoch == op_epoch_reg ? RS_SEND_RANGE : RS_RD_OP;
        end
      end
      RS_SEND_RANGE: begin
        if (m_grant_ready) begin
          rng_state_next = RS_WAIT;
        end
      end
      RS_WAIT: begin
        if (!link_ranging) begin
          rng_state_next = RS_IDLE;
        end else if (ack_good_reg) begin
          if (ctrl_enable && rng_port_free) begin
            rng_state_next = RS_WR_DYN;
          end
        end else if (ack_bad_reg || expired_reg || time_jump_reg) begin
          rng_state_next = RS_FAILED;
        end
      end
      RS_WR_DYN: begin
        if (aux_ready) begin
          rng_state_next = RS_RANGED;
        end
      end
      RS_RANGED: begin
        rng_state_next = link_ranging ? RS_OK_EVT : RS_IDLE;
      end
      RS_OK_EVT: begin
        if (evt_ready) begin
          rng_state_next = RS_IDLE;
        end
      end
      RS_FAILED: begin
        rng_state_next = attempts_left ? RS_BACKOFF : RS_DEREG_WAIT;
      end
      RS_BACKOFF: begin
        if (!link_ranging) begin
          rng_state_next = RS_IDLE;
        end else if ((backoff_done_reg || time_jump_reg) && ctrl_enable && rng_port_free) begin
          rng_state_next = RS_RD_LC;
        end
      end
      // The ONU may have registered with every REGISTER_ACK lost, so it is
      // told to release the LLID before the link can be given to another ONU.
      RS_DEREG_WAIT: begin
        if (!link_ranging) begin
          rng_state_next = RS_IDLE;
        end else if (ctrl_enable && rng_port_free) begin
          rng_state_next = RS_SEND_DEREG;
        end
      end
      RS_SEND_DEREG: begin
        if (m_grant_ready) begin
          rng_state_next = RS_GIVE_UP;
        end
      end
      RS_GIVE_UP: begin
        rng_state_next = link_ranging ? RS_FAIL_EVT : RS_IDLE;
      end
      RS_FAIL_EVT: begin
        if (evt_ready) begin
          rng_state_next = RS_IDLE;
        end
      end
      default: rng_state_next = RS_IDLE;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rng_state_reg <= RS_IDLE;
    end else begin
      rng_state_reg <= rng_state_next;
    end
  end

  // ATTEMPT BOOKKEEPING
  wire pw_match = pw_valid && pw_data[`KD_PW_TYPE] == `KD_GT_RANGE &&
                  pw_data[`KD_PW_LINK] == link_reg && pw_data[`KD_PW_SERIAL] == serial_reg &&
                  (rng_state_reg == RS_SEND_RANGE || rng_state_reg == RS_WAIT);
  wire [`KD_TIME_W-1:0] pw_end = pw_data[`KD_PW_END];
  wire [`KD_TIME_W-1:0] expire_left = now - win_expire_reg;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`KD_TIME_W-1:0] backoff_left = now - backoff_end_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (!rst_n) begin
      link_reg         <= {`KD_LINK_W{1'b0}};
      serial_reg       <= {`KD_SERIAL_W{1'b0}};
      registered_reg   <= 1'b0;
      attempts_reg     <= {ATTEMPT_W{1'b0}};
      placed_reg       <= 1'b0;
      expired_reg      <= 1'b0;
      backoff_done_reg <= 1'b0;
      ack_good_reg     <= 1'b0;
      ack_bad_reg      <= 1'b0;
    end else begin
      if (rng_state_reg == RS_IDLE && rng_state_next == RS_START) begin
        link_reg     <= first_waiting;
        attempts_reg <= {ATTEMPT_W{1'b0}};
      end

      if (rng_state_reg == RS_SEND_REG && m_grant_ready) begin
        serial_reg <= serial_reg + 1'b1;
      end

      if (rng_state_reg == RS_SEND_REG && m_grant_ready) begin
        registered_reg <= 1'b1;
      end else if (rng_state_reg == RS_SEND_RANGE || rng_state_reg == RS_IDLE) begin
        registered_reg <= 1'b0;
      end

      // New attempt
      if (rng_state_reg == RS_SEND_RANGE) begin
        placed_reg   <= 1'b0;
        expired_reg  <= 1'b0;
        ack_good_reg <= 1'b0;
        ack_bad_reg  <= 1'b0;
      end

      if (pw_match) begin
        placed_reg <= 1'b1;
      end

      if (rng_state_reg == RS_WAIT && placed_reg) begin
        expired_reg <= !expire_left[`KD_TIME_W-1] && |expire_left;
      end

      if (ack_counts && !ack_good_reg && !ack_bad_reg) begin
        ack_good_reg <= ack_good;
        ack_bad_reg  <= !ack_good;
      end

      if (rng_state_reg == RS_FAILED) begin
        attempts_reg     <= attempts_reg + 1'b1;
        backoff_done_reg <= 1'b0;
      end

      if (rng_state_reg == RS_BACKOFF) begin
        backoff_done_reg <= !backoff_left[`KD_TIME_W-1];
      end
    end
  end

  always @(posedge clk) begin
    if (pw_match) begin
      win_start_reg   <= pw_data[`KD_PW_START];
      win_end_tol_reg <= pw_end + {16'd0, att_rx_tolerance_reg};
      win_expire_reg  <= pw_end + {16'd0, att_miss_timeout_reg};
    end

    if (rng_state_reg == RS_SEND_REG && m_grant_ready) begin
      att_rtt_min_reg      <= rtt_min;
      att_rtt_max_reg      <= rtt_max;
      att_span_reg         <= rtt_max - rtt_min;
      att_rx_tolerance_reg <= rx_tolerance;
      att_miss_timeout_reg <= miss_timeout;
    end

    if (rng_state_reg == RS_RD_OP && aux_ready) begin
      op_epoch_reg <= epoch;
    end

    if (ack_counts && ack_good && !ack_good_reg && !ack_bad_reg) begin
      ack_rtt_reg <= ack_meas_reg[`KD_RTT_W-1:0];
    end

    if (rng_state_reg == RS_FAILED) begin
      backoff_end_reg <= backoff_end;
    end

    if (rng_state_reg == RS_LC_WAIT && aux_rvalid) begin
      llid_reg <= aux_rdata[`KD_LC_LLID];
      onu_reg  <= aux_rdata[`KD_LC_ONU];
    end

    if (rng_state_reg == RS_OP_WAIT && aux_rvalid) begin
      onu_param_reg <= aux_rdata[`KD_OP_W-1:0];
    end
  end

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

  // CONTEXT ACCESS
  reg [`KD_TGT_W-1:0] rng_aux_tgt;

  always @(*) begin
    case (rng_state_reg)
      RS_RD_OP:  rng_aux_tgt = `KD_TGT_ONU;
      RS_WR_DYN: rng_aux_tgt = `KD_TGT_DYN;
      default:   rng_aux_tgt = `KD_TGT_LINKCFG;
    endcase
  end

  wire [`KD_LD_W-1:0] dyn_word;

  assign dyn_word[`KD_LD_RTT] = ack_rtt_reg;
  assign dyn_word[`KD_LD_DEMAND] = {`KD_Q_W{1'b0}};
  assign dyn_word[`KD_LD_RTTVALID] = 1'b1;
  assign dyn_word[`KD_LD_W-1:`KD_LD_RTTVALID+1] = {(`KD_LD_W - `KD_LD_RTTVALID - 1) {1'b0}};

  wire drg_aux_valid = drg_state_reg == DS_RD_LC;
  wire rng_aux_valid = rng_state_reg == RS_RD_LC || rng_state_reg == RS_RD_OP ||
                       rng_state_reg == RS_WR_DYN;

  assign aux_valid = drg_aux_valid || rng_aux_valid;
  assign aux_tgt = drg_aux_valid ? `KD_TGT_LINKCFG : rng_aux_tgt;
  assign aux_write = !drg_aux_valid && rng_state_reg == RS_WR_DYN;
  assign aux_active = drg_aux_valid || rng_state_reg != RS_WR_DYN;
  assign aux_index = drg_aux_valid ? drain_link_reg :
                     rng_state_reg == RS_RD_OP ? {1'b0, onu_reg} : link_reg;
  assign aux_wdata = {{(`KD_AUX_DW - `KD_LD_W) {1'b0}}, dyn_word};

  // GRANT REQUESTS
  // kd_tl takes the parameter bank of these records from its own epoch input and
  // reads no epoch from them. Their epoch field therefore comes from a register,
  // which keeps the epoch port off m_grant_data.
  reg [`KD_EPOCH_W-1:0] rec_epoch_reg;
  reg [`KD_GR_W-1:0] grant_word;

  always @(posedge clk) begin
    rec_epoch_reg <= epoch;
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
      grant_word[`KD_GR_LINK]   = link_reg;
      grant_word[`KD_GR_ONU]    = onu_reg;
      grant_word[`KD_GR_LLID]   = llid_reg;
      grant_word[`KD_GR_SERIAL] = serial_reg;
      if (rng_state_reg == RS_SEND_RANGE) begin
        grant_word[`KD_GR_TYPE]  = `KD_GT_RANGE;
        grant_word[`KD_GR_GRANT] = {{(`KD_Q_W - `KD_RTT_W) {1'b0}}, att_span_reg};
        grant_word[`KD_GR_RTT]   = att_rtt_min_reg;
        grant_word[`KD_GR_OP]    = onu_param_reg;
      end else if (rng_state_reg == RS_SEND_DEREG) begin
        grant_word[`KD_GR_TYPE]   = `KD_GT_DEREGISTER;
        grant_word[`KD_GR_SERIAL] = {`KD_SERIAL_W{1'b0}};
      end else begin
        grant_word[`KD_GR_TYPE] = `KD_GT_REGISTER;
      end
    end
  end

  assign m_grant_valid = drg_state_reg == DS_SEND || disc_req_valid || rng_state_reg == RS_SEND_REG ||
                         rng_state_reg == RS_SEND_RANGE || rng_state_reg == RS_SEND_DEREG;
  assign m_grant_data = grant_word;

  // STATE WRITE AND RE-POLL
  wire ranged_now = rng_state_reg == RS_RANGED && link_ranging;
  wire give_up_now = rng_state_reg == RS_GIVE_UP && link_ranging;
  wire rerange_now = rng_state_reg == RS_RERANGE && rerange_ok;

  assign st_wr_valid = ranged_now || give_up_now || rerange_now;
  assign st_wr_link = link_reg;
  assign st_wr_from = rerange_now ? `KD_ST_QUARANTINED : `KD_ST_RANGING;
  assign st_wr_to = rerange_now ? `KD_ST_RANGING : ranged_now ? `KD_ST_ACTIVE : `KD_ST_FREE;

  assign rp_start_valid = ranged_now;
  assign rp_start_link = link_reg;

  // EVENTS AND COUNTERS
  wire [ 3:0] evt_code = rng_state_reg == RS_OK_EVT ? `KD_EVC_RANGED : `KD_EVC_RANGE_FAIL;
  wire [15:0] evt_info = rng_state_reg == RS_OK_EVT ? ack_rtt_reg : 16'd0;

  assign evt_valid = rng_state_reg == RS_OK_EVT || rng_state_reg == RS_FAIL_EVT;
  assign evt_data  = {evt_code, 4'd0, evt_info, link_reg};

  reg [`KD_NCNT-1:0] cnt_inc_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      cnt_inc_reg <= {`KD_NCNT{1'b0}};
    end else begin
      cnt_inc_reg                   <= {`KD_NCNT{1'b0}};
      cnt_inc_reg[`KD_C_RANGE_OK]   <= ranged_now;
      cnt_inc_reg[`KD_C_RANGE_FAIL] <= give_up_now;
      cnt_inc_reg[`KD_C_DISC_OPEN]  <= disc_placed;
    end
  end

  assign cnt_inc = cnt_inc_reg | rec_cnt_inc;

endmodule
