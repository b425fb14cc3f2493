// Ranging and reranging attempts, one link at a time.
`include "kd_defs.vh"

module kd_disc_range #(
    parameter NLINK = `KD_NLINK
) (
    input wire clk,
    input wire rst_n,

    input wire [`KD_TIME_W-1:0] now,
    input wire                  time_jump,
    input wire                  commit_swap,
    input wire                  ctrl_enable,
    input wire [          15:0] random,

    // PARAMETERS OF THE CURRENT EPOCH
    input wire [`KD_RTT_W-1:0] rtt_min,
    input wire [`KD_RTT_W-1:0] rtt_max,
    input wire [         15:0] rx_tolerance,
    input wire [         15:0] miss_timeout,
    input wire [          3:0] range_retries,
    input wire [          4:0] backoff_log2,

    input wire [NLINK*`KD_ST_W-1:0] st_vec,
    input wire [         NLINK-1:0] await_vec,
    input wire [         NLINK-1:0] busy_vec,
    input wire [         NLINK-1:0] pending_vec,

    // REGISTER_ACK FROM THE RECORD INTAKE
    input wire                  ack_valid,
    input wire [`KD_LINK_W-1:0] ack_link,
    input wire [`KD_LLID_W-1:0] ack_llid,
    input wire                  ack_nack,
    input wire [`KD_TIME_W-1:0] ack_rx,
    input wire [`KD_TIME_W-1:0] ack_stamp,
    input wire [`KD_TIME_W-1:0] ack_meas,

    // PORT OWNERSHIP
    input  wire port_free,
    output wire uses_port,
    output wire swap_defer,

    // GRANT REQUESTS, EPOCH FIELD LEFT ZERO
    output wire                grant_valid,
    input  wire                grant_ready,
    output wire [`KD_GR_W-1:0] grant_data,

    // PLACED WINDOWS
    input wire pw_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // ONU and bundle fields of placed windows are not needed here
    input wire [`KD_PW_W-1:0] pw_data,
    /* verilator lint_on UNUSEDSIGNAL */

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

    // STATE WRITE
    output wire                  st_wr_valid,
    output wire [`KD_LINK_W-1:0] st_wr_link,
    output wire [  `KD_ST_W-1:0] st_wr_from,
    output wire [  `KD_ST_W-1:0] st_wr_to,

    output wire                  rp_start_valid,
    output wire [`KD_LINK_W-1:0] rp_start_link,

    output wire        evt_valid,
    input  wire        evt_ready,
    output wire [31:0] evt_data,

    output wire range_ok,
    output wire range_fail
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
  localparam [RS_W-1:0] RS_WR_WAIT = 5'd19;

  localparam ATTEMPT_W = 5;

  reg [RS_W-1:0] rng_state_reg;
  reg [RS_W-1:0] rng_state_next;

  // RANGING CONTEXT
  reg [`KD_LINK_W-1:0] link_reg;
  reg [`KD_LLID_W-1:0] llid_reg;
  reg [`KD_ONU_W-1:0] onu_reg;
  reg [`KD_OP_W-1:0] onu_param_reg;
  reg [`KD_SERIAL_W-1:0] serial_reg;
  reg [ATTEMPT_W-1:0] attempts_reg;
  reg [`KD_TIME_W-1:0] stamp_first_reg;  // S - RTT_MIN
  reg [`KD_TIME_W-1:0] stamp_last_reg;  // E - RTT_MIN
  reg [`KD_TIME_W-1:0] win_end_tol_reg;  // E + RX_TOLERANCE
  reg [`KD_TIME_W-1:0] win_expire_reg;  // E + MISS_TIMEOUT
  reg placed_reg;
  reg expired_reg;
  reg [`KD_TIME_W-1:0] backoff_end_reg;
  reg backoff_done_reg;
  reg ack_good_reg;
  reg ack_bad_reg;
  reg [`KD_RTT_W-1:0] ack_rtt_reg;

  // ATTEMPT VALUES, FROZEN AT THE REGISTER RECORD
  reg onu_stale_reg;  // a commit landed since the ONU word read was granted
  reg reread_reg;  // REGISTER taken with a stale ONU word, read again
  reg [`KD_RTT_W-1:0] att_rtt_min_reg;
  reg [`KD_RTT_W-1:0] att_rtt_max_reg;
  reg [`KD_RTT_W-1:0] att_span_reg;  // RTT_MAX - RTT_MIN
  reg [15:0] att_rx_tolerance_reg;
  reg [15:0] att_miss_timeout_reg;

  // LINK STATE VIEW
  // A QUARANTINED link waits for reranging until it holds no token, no request
  // and no pending re-poll.
  reg [NLINK-1:0] waiting_vec_reg;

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

  // BACKOFF
  // The LFSR gives at most 16 random bits, so BACKOFF above 16 draws from 0 to 2^16 - 1.
  reg [15:0] backoff_mask;
  integer b;

  always @(*) begin
    for (b = 0; b < 16; b = b + 1) begin
      backoff_mask[b] = backoff_log2 > b[4:0];
    end
  end

  wire [`KD_TIME_W-1:0] backoff_end = now + {16'd0, random & backoff_mask};

  // ACK CHECK, FIRST STAGE
  reg                   ack_valid_reg;
  reg                   ack_fields_ok_reg;
  reg                   ack_in_window_reg;
  reg                   ack_before_end_reg;
  reg  [`KD_TIME_W-1:0] ack_meas_reg;

  /* verilator lint_off UNUSEDSIGNAL */
  // Wrap-safe compares use only the sign of the difference
  wire [`KD_TIME_W-1:0] stamp_from_first = ack_stamp - stamp_first_reg;
  wire [`KD_TIME_W-1:0] stamp_to_last = stamp_last_reg - ack_stamp;
  wire [`KD_TIME_W-1:0] rx_to_end = win_end_tol_reg - ack_rx;
  /* verilator lint_on UNUSEDSIGNAL */

  // A window's bounds hold from the clock after it shows on pw, so an ACK in that clock would
  // be judged against the previous window. It is dropped like any ACK before the placement.
  always @(posedge clk) begin
    if (!rst_n) begin
      ack_valid_reg <= 1'b0;
    end else begin
      ack_valid_reg <= ack_valid && ack_link == link_reg && placed_reg;
    end
  end

  always @(posedge clk) begin
    ack_fields_ok_reg  <= ack_llid == llid_reg && !ack_nack;
    ack_in_window_reg  <= !stamp_from_first[`KD_TIME_W-1] && !stamp_to_last[`KD_TIME_W-1];
    ack_before_end_reg <= !rx_to_end[`KD_TIME_W-1];
    ack_meas_reg       <= ack_meas;
  end

  // ACK CHECK, SECOND STAGE
  wire meas_in_range = ~|ack_meas_reg[31:`KD_RTT_W] &&
                       ack_meas_reg[`KD_RTT_W-1:0] >= att_rtt_min_reg &&
                       ack_meas_reg[`KD_RTT_W-1:0] <= att_rtt_max_reg;
  // A timestamp inside the window and m of at least RTT_MIN put the receive time at or after S,
  // so S is not compared again.
  wire ack_good = ack_fields_ok_reg && ack_before_end_reg && meas_in_range;

  // Only an ACK that answers the placed window belongs to the attempt
  wire ack_counts = ack_valid_reg && ack_in_window_reg && placed_reg && rng_state_reg == RS_WAIT;

  // PORT OWNERSHIP
  assign uses_port = rng_state_reg == RS_RD_LC || rng_state_reg == RS_LC_WAIT ||
                     rng_state_reg == RS_RD_OP || rng_state_reg == RS_OP_WAIT ||
                     rng_state_reg == RS_SEND_REG || rng_state_reg == RS_SEND_RANGE ||
                     rng_state_reg == RS_SEND_DEREG || rng_state_reg == RS_WR_DYN ||
                     rng_state_reg == RS_WR_WAIT;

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
        end else if (port_free) begin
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
      // A word that a commit overtook before the REGISTER record is offered is read
      // again at once, which holds back no commit.
      RS_OP_WAIT: begin
        if (aux_rvalid) begin
          if (!link_ranging) begin
            rng_state_next = RS_IDLE;
          end else if (reread_reg) begin
            rng_state_next = RS_SEND_RANGE;
          end else if (onu_stale_reg || commit_swap) begin
            rng_state_next = RS_RD_OP;
          end else begin
            rng_state_next = RS_SEND_REG;
          end
        end
      end
      RS_SEND_REG: begin
        if (grant_ready) begin
          rng_state_next = onu_stale_reg ? RS_RD_OP : RS_SEND_RANGE;
        end
      end
      RS_SEND_RANGE: begin
        if (grant_ready) begin
          rng_state_next = RS_WAIT;
        end
      end
      RS_WAIT: begin
        if (!link_ranging) begin
          rng_state_next = RS_IDLE;
        end else if (ack_good_reg) begin
          if (ctrl_enable && port_free) begin
            rng_state_next = RS_WR_DYN;
          end
        end else if (ack_bad_reg || expired_reg || time_jump) begin
          rng_state_next = RS_FAILED;
        end
      end
      RS_WR_DYN: begin
        if (aux_ready) begin
          rng_state_next = RS_WR_WAIT;
        end
      end
      // kd_ctx answers a write as well, and the answer can come late when the dynamic RAM
      // is busy. The port is kept until it comes, so that no later read takes it.
      RS_WR_WAIT: begin
        if (aux_rvalid) begin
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
        end else if ((backoff_done_reg || time_jump) && ctrl_enable && port_free) begin
          rng_state_next = RS_RD_LC;
        end
      end
      // The ONU may have registered with every REGISTER_ACK lost, so it is
      // told to release the LLID before the link can be given to another ONU.
      RS_DEREG_WAIT: begin
        if (!link_ranging) begin
          rng_state_next = RS_IDLE;
        end else if (ctrl_enable && port_free) begin
          rng_state_next = RS_SEND_DEREG;
        end
      end
      RS_SEND_DEREG: begin
        if (grant_ready) begin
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

  // ONU WORD OF THE ATTEMPT
  // A commit that lands while the REGISTER record waits leaves the word read for
  // the wrong epoch. The word is then read again after the record is taken, and
  // kd_cfg lands no commit from the first stale clock until that read returns.
  wire onu_read_take = rng_state_reg == RS_RD_OP && aux_ready;
  wire register_take = rng_state_reg == RS_SEND_REG && grant_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      onu_stale_reg <= 1'b0;
      reread_reg    <= 1'b0;
    end else begin
      if (commit_swap) begin
        onu_stale_reg <= 1'b1;
      end else if (onu_read_take) begin
        onu_stale_reg <= 1'b0;
      end

      if (register_take && onu_stale_reg) begin
        reread_reg <= 1'b1;
      end else if (rng_state_reg == RS_OP_WAIT && aux_rvalid) begin
        reread_reg <= 1'b0;
      end
    end
  end

  assign swap_defer = (rng_state_reg == RS_SEND_REG && onu_stale_reg) || reread_reg;

  // ATTEMPT BOOKKEEPING
  wire pw_match = pw_valid && pw_data[`KD_PW_TYPE] == `KD_GT_RANGE &&
                  pw_data[`KD_PW_LINK] == link_reg && pw_data[`KD_PW_SERIAL] == serial_reg &&
                  (rng_state_reg == RS_SEND_RANGE || rng_state_reg == RS_WAIT);
  wire [`KD_TIME_W-1:0] pw_start = pw_data[`KD_PW_START];
  wire [`KD_TIME_W-1:0] pw_end = pw_data[`KD_PW_END];
  wire [`KD_TIME_W-1:0] att_rtt_min_time = {{(`KD_TIME_W - `KD_RTT_W) {1'b0}}, att_rtt_min_reg};
  wire [`KD_TIME_W-1:0] expire_left = now - win_expire_reg;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`KD_TIME_W-1:0] backoff_left = now - backoff_end_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  wire after_failure = rng_state_reg == RS_WAIT && !ack_good_reg && (ack_bad_reg || expired_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      link_reg         <= {`KD_LINK_W{1'b0}};
      serial_reg       <= {`KD_SERIAL_W{1'b0}};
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

      if (register_take) begin
        serial_reg <= serial_reg + 1'b1;
      end

      // New attempt
      if (rng_state_reg == RS_SEND_RANGE) begin
        placed_reg       <= 1'b0;
        expired_reg      <= 1'b0;
        ack_good_reg     <= 1'b0;
        ack_bad_reg      <= 1'b0;
        backoff_done_reg <= 1'b0;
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
        attempts_reg <= attempts_reg + 1'b1;
      end

      // The backoff starts with the failure, a few clocks before RS_BACKOFF, so a load after
      // the failure is kept from then on. The flag also holds the end while the retry waits
      // for CTRL.ENABLE and the port, because a load shows for one clock only and the compare
      // with now turns false again 2^31 TQ after the end.
      if (time_jump && (after_failure || rng_state_reg == RS_FAILED ||
                        rng_state_reg == RS_BACKOFF)) begin
        backoff_done_reg <= 1'b1;
      end
      if (rng_state_reg == RS_BACKOFF && !backoff_left[`KD_TIME_W-1]) begin
        backoff_done_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (pw_match) begin
      stamp_first_reg <= pw_start - att_rtt_min_time;
      stamp_last_reg  <= pw_end - att_rtt_min_time;
      win_end_tol_reg <= pw_end + {16'd0, att_rx_tolerance_reg};
      win_expire_reg  <= pw_end + {16'd0, att_miss_timeout_reg};
    end

    if (register_take) begin
      att_rtt_min_reg      <= rtt_min;
      att_rtt_max_reg      <= rtt_max;
      att_span_reg         <= rtt_max - rtt_min;
      att_rx_tolerance_reg <= rx_tolerance;
      att_miss_timeout_reg <= miss_timeout;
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

  assign aux_valid = rng_state_reg == RS_RD_LC || rng_state_reg == RS_RD_OP ||
                     rng_state_reg == RS_WR_DYN;
  assign aux_tgt = rng_aux_tgt;
  assign aux_write = rng_state_reg == RS_WR_DYN;
  assign aux_active = rng_state_reg != RS_WR_DYN;
  assign aux_index = rng_state_reg == RS_RD_OP ? {1'b0, onu_reg} : link_reg;
  assign aux_wdata = {{(`KD_AUX_DW - `KD_LD_W) {1'b0}}, dyn_word};

  // GRANT REQUESTS
  reg [`KD_GR_W-1:0] grant_word;

  always @(*) begin
    grant_word = {`KD_GR_W{1'b0}};
    grant_word[`KD_GR_LINK] = link_reg;
    grant_word[`KD_GR_ONU] = onu_reg;
    grant_word[`KD_GR_LLID] = llid_reg;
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

  assign grant_valid = rng_state_reg == RS_SEND_REG || rng_state_reg == RS_SEND_RANGE ||
                       rng_state_reg == RS_SEND_DEREG;
  assign grant_data = grant_word;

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

  assign range_ok = ranged_now;
  assign range_fail = give_up_now;

  // EVENTS
  wire [ 3:0] evt_code = rng_state_reg == RS_OK_EVT ? `KD_EVC_RANGED : `KD_EVC_RANGE_FAIL;
  wire [15:0] evt_info = rng_state_reg == RS_OK_EVT ? ack_rtt_reg : 16'd0;

  assign evt_valid = rng_state_reg == RS_OK_EVT || rng_state_reg == RS_FAIL_EVT;
  assign evt_data  = {evt_code, 4'd0, evt_info, link_reg};

endmodule
