// Discovery window schedule, collision backoff and the last discovery window placed.
`include "kd_defs.vh"

module kd_disc_win (
    input wire clk,
    input wire rst_n,

    input wire [ `KD_TIME_W-1:0] now,
    input wire                   time_jump,
    input wire [`KD_EPOCH_W-1:0] epoch,
    input wire                   ctrl_enable,

    // PARAMETERS OF THE CURRENT EPOCH
    input wire [`KD_TIME_W-1:0] disc_period,
    input wire [ `KD_RTT_W-1:0] rtt_min,
    input wire [ `KD_RTT_W-1:0] rtt_max,
    input wire [          15:0] disc_oh,
    input wire [          15:0] disc_spread,
    input wire [          15:0] rx_tolerance,

    // COLLISIONS
    input wire       disc_coll,
    input wire [1:0] backoff_bits,

    // WINDOW REQUEST
    input  wire                   port_free,
    output wire                   req_start,
    output wire                   req_valid,
    input  wire                   req_ready,
    output wire [`KD_EPOCH_W-1:0] req_epoch,
    output wire [    `KD_Q_W-1:0] req_grant,
    output wire [  `KD_RTT_W-1:0] req_rtt,

    // PLACED WINDOWS
    input wire pw_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // Link, ONU, serial and bundle fields of placed windows are not needed here
    input wire [`KD_PW_W-1:0] pw_data,
    /* verilator lint_on UNUSEDSIGNAL */

    output wire                  win_valid,
    output wire [`KD_TIME_W-1:0] win_start,
    output wire [`KD_TIME_W-1:0] win_end_tol,
    output wire                  win_placed
);

  localparam TW = `KD_TIME_W;
  localparam GAP_W = TW + 3;  // period times a factor of at most 5
  localparam SETTLE_W = 3;
  localparam [SETTLE_W-1:0] SETTLE = 3'd4;  // clocks from a schedule change to a valid due time
  localparam [TW-1:0] GAP_MAX = 32'h7fff_ffff;

  wire period_on = |disc_period;

  // SCHEDULE STATE
  reg [TW-1:0] last_req_reg;
  reg [2:0] factor_reg;  // next gap in periods, 1 or 2 to 5 after a collision
  reg coll_seen_reg;
  reg coll_sending_reg;  // collision taken once the next request has started
  reg period_on_reg;
  reg [`KD_EPOCH_W-1:0] epoch_prev_reg;
  reg [SETTLE_W-1:0] settle_reg;
  reg [GAP_W-1:0] gap_part_reg;
  reg [TW-1:0] gap_reg;
  reg [TW-1:0] due_time_reg;
  reg due_reg;
  reg send_reg;

  wire sent = send_reg & req_ready;
  wire coll_take = disc_coll & ~coll_seen_reg;
  wire [2:0] coll_factor = {1'b0, backoff_bits} + 3'd2;

  wire epoch_moved = epoch != epoch_prev_reg;
  wire period_started = period_on & ~period_on_reg;
  wire restart = sent | coll_take | epoch_moved | time_jump | period_started;

  // GAP AND DUE TIME
  // A gap is the period times the factor, cut to 2^31 - 1 TQ so that the
  // wrap-safe compare against now stays valid.
  wire [GAP_W-1:0] period_wide = {3'd0, disc_period};
  wire [GAP_W-1:0] gap_full = gap_part_reg + (factor_reg[0] ? period_wide : {GAP_W{1'b0}});
  wire [TW-1:0] due_left = now - due_time_reg;

  always @(posedge clk) begin
    gap_part_reg <= (factor_reg[2] ? {period_wide[GAP_W-3:0], 2'b00} : {GAP_W{1'b0}}) +
        (factor_reg[1] ? {period_wide[GAP_W-2:0], 1'b0} : {GAP_W{1'b0}});
    gap_reg <= |gap_full[GAP_W-1:TW-1] ? GAP_MAX : gap_full[TW-1:0];
    due_time_reg <= last_req_reg + gap_reg;
  end

  // SCHEDULE
  always @(posedge clk) begin
    if (!rst_n) begin
      last_req_reg     <= {TW{1'b0}};
      factor_reg       <= 3'd1;
      coll_seen_reg    <= 1'b0;
      coll_sending_reg <= 1'b0;
      period_on_reg    <= 1'b0;
      epoch_prev_reg   <= {`KD_EPOCH_W{1'b0}};
      settle_reg       <= SETTLE;
      due_reg          <= 1'b0;
    end else begin
      period_on_reg  <= period_on;
      epoch_prev_reg <= epoch;

      if (restart) begin
        settle_reg <= SETTLE;
      end else if (|settle_reg) begin
        settle_reg <= settle_reg - 1'b1;
      end

      // A request that has started cannot be delayed, so a collision reported from
      // its start to the clock the timeline takes it delays the next one.
      // A time load counts as a request, so no due time is left on the old timeline
      if (sent || time_jump) begin
        last_req_reg <= now;
      end

      if (sent) begin
        coll_seen_reg    <= disc_coll | coll_sending_reg;
        coll_sending_reg <= 1'b0;
        if (disc_coll) begin
          factor_reg <= coll_factor;
        end else if (!coll_sending_reg) begin
          factor_reg <= 3'd1;
        end
      end else if (coll_take) begin
        coll_seen_reg    <= 1'b1;
        coll_sending_reg <= send_reg | req_start;
        factor_reg       <= coll_factor;
      end

      if (!(|settle_reg) && !due_left[TW-1]) begin
        due_reg <= 1'b1;
      end
      if (sent || coll_take || !period_on) begin
        due_reg <= 1'b0;
      end
      if (period_started || (time_jump && period_on)) begin
        due_reg <= 1'b1;
      end
    end
  end

  // REQUEST
  // The window length is summed over two clocks, so a request starts only while the
  // parameters have been steady, and its fields are frozen until the timeline takes it.
  reg [`KD_EPOCH_W-1:0] epoch_reg;
  reg [`KD_RTT_W-1:0] span_reg;  // RTT_MAX - RTT_MIN
  reg [16:0] overhead_reg;  // DISC_OH + DISC_SPREAD
  reg [`KD_Q_W-1:0] grant_reg;
  reg [`KD_RTT_W-1:0] rtt_reg;

  assign req_start = due_reg & period_on & ctrl_enable & ~send_reg & port_free &
      ~(|settle_reg) & ~epoch_moved;

  always @(posedge clk) begin
    if (!rst_n) begin
      send_reg <= 1'b0;
    end else if (req_start) begin
      send_reg <= 1'b1;
    end else if (sent) begin
      send_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    span_reg <= rtt_max - rtt_min;
    overhead_reg <= {1'b0, disc_oh} + {1'b0, disc_spread};
    if (!send_reg) begin
      epoch_reg <= epoch;
      grant_reg <= {{(`KD_Q_W - `KD_RTT_W) {1'b0}}, span_reg} +
          {{(`KD_Q_W - 17) {1'b0}}, overhead_reg};
      rtt_reg <= rtt_min;
    end
  end

  assign req_valid = send_reg;
  assign req_epoch = epoch_reg;
  assign req_grant = grant_reg;
  assign req_rtt   = rtt_reg;

  // LAST DISCOVERY WINDOW PLACED
  reg win_valid_reg;
  reg [TW-1:0] win_start_reg;
  reg [TW-1:0] win_end_tol_reg;  // E + RX_TOLERANCE
  reg placed_reg;

  wire pw_disc = pw_valid && pw_data[`KD_PW_TYPE] == `KD_GT_DISC;

  always @(posedge clk) begin
    if (!rst_n) begin
      win_valid_reg <= 1'b0;
      placed_reg    <= 1'b0;
    end else begin
      placed_reg <= pw_disc;
      if (pw_disc) begin
        win_valid_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (pw_disc) begin
      win_start_reg   <= pw_data[`KD_PW_START];
      win_end_tol_reg <= pw_data[`KD_PW_END] + {16'd0, rx_tolerance};
    end
  end

  assign win_valid   = win_valid_reg;
  assign win_start   = win_start_reg;
  assign win_end_tol = win_end_tol_reg;
  assign win_placed  = placed_reg;

endmodule
