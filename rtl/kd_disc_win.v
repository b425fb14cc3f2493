// Discovery window schedule, collision backoff and the table of open discovery windows.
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
    input wire [`KD_RTT_W-1:0] pw_rtt_max,

    output wire win_placed,

    // REGISTER_REQ CHECK, HIT ONE CLOCK AFTER THE RECEIVE TIME
    input  wire                  match_valid,
    input  wire [`KD_TIME_W-1:0] match_rx,
    output wire                  match_hit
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

      // A time load counts as a request, so no due time is left on the old timeline
      if (sent || time_jump) begin
        last_req_reg <= now;
      end

      // A request that has started cannot be delayed, so a collision reported from
      // its start to the clock the timeline takes it delays the next one.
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

  wire table_room;

  assign req_start = due_reg & period_on & ctrl_enable & ~send_reg & port_free &
      ~(|settle_reg) & ~epoch_moved & table_room;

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

  // OPEN WINDOW TABLE
  // A request holds an entry from its start until its window is placed, so a placed
  // window always finds a free one.
  localparam OPEN = `KD_DISC_OPEN;
  localparam SLOT_W = 3;
  localparam COUNT_W = 4;
  localparam PEND_W = 2;

  reg [OPEN-1:0] open_valid_reg;
  reg [OPEN*TW-1:0] open_start_reg;
  reg [OPEN*TW-1:0] open_end_tol_reg;  // E + RX_TOLERANCE
  reg [OPEN*TW-1:0] open_expire_reg;  // E + RX_TOLERANCE + RTT_MAX
  reg [OPEN-1:0] open_gone_reg;
  reg [OPEN-1:0] hit_reg;
  reg [PEND_W-1:0] pending_reg;

  // Placement, written one clock later with the expiry
  reg place_reg;
  reg [TW-1:0] place_start_reg;
  reg [TW-1:0] place_end_tol_reg;
  reg [`KD_RTT_W-1:0] place_rtt_max_reg;

  wire pw_disc = pw_valid && pw_data[`KD_PW_TYPE] == `KD_GT_DISC;

  always @(posedge clk) begin
    if (!rst_n) begin
      place_reg <= 1'b0;
    end else begin
      place_reg <= pw_disc;
    end
  end

  // The record is taken several clocks after its placement clock, so the tolerance and
  // RTT_MAX come with the record rather than from the bank of the take.
  always @(posedge clk) begin
    if (pw_disc) begin
      place_start_reg   <= pw_data[`KD_PW_START];
      place_end_tol_reg <= pw_data[`KD_PW_END] + {16'd0, pw_data[`KD_PW_TOL]};
      place_rtt_max_reg <= pw_rtt_max;
    end
  end

  wire [TW-1:0] place_expire = place_end_tol_reg + {{(TW - `KD_RTT_W) {1'b0}}, place_rtt_max_reg};

  // Lowest free entry and occupancy
  reg [SLOT_W-1:0] free_slot;
  reg [COUNT_W-1:0] open_count;
  integer k;

  always @(*) begin
    free_slot  = {SLOT_W{1'b0}};
    open_count = {COUNT_W{1'b0}};
    for (k = OPEN - 1; k >= 0; k = k - 1) begin
      if (!open_valid_reg[k]) begin
        free_slot = k[SLOT_W-1:0];
      end
      open_count = open_count + {{(COUNT_W - 1) {1'b0}}, open_valid_reg[k]};
    end
  end

  assign table_room = open_count + {{(COUNT_W - PEND_W) {1'b0}}, pending_reg} < OPEN;

  always @(posedge clk) begin
    if (!rst_n) begin
      pending_reg <= {PEND_W{1'b0}};
    end else begin
      pending_reg <= pending_reg + {{(PEND_W - 1) {1'b0}}, req_start} -
          {{(PEND_W - 1) {1'b0}}, place_reg};
    end
  end

  // Entries
  // A time load clears the table, but a window placed after it is written in the same
  // clock and wins.
  genvar g;

  generate
    for (g = 0; g < OPEN; g = g + 1) begin : g_open
      wire write = place_reg && free_slot == g;
      wire [TW-1:0] expire = open_expire_reg[g*TW+:TW];
      /* verilator lint_off UNUSEDSIGNAL */
      // Wrap-safe compares use only the sign of the difference
      wire [TW-1:0] past_expire = now - expire;
      wire [TW-1:0] rx_from_start = match_rx - open_start_reg[g*TW+:TW];
      wire [TW-1:0] rx_to_end = open_end_tol_reg[g*TW+:TW] - match_rx;
      /* verilator lint_on UNUSEDSIGNAL */

      always @(posedge clk) begin
        if (!rst_n) begin
          open_valid_reg[g] <= 1'b0;
          open_gone_reg[g]  <= 1'b0;
          hit_reg[g]        <= 1'b0;
        end else begin
          open_gone_reg[g] <= open_valid_reg[g] && !past_expire[TW-1] && |past_expire;
          hit_reg[g] <= match_valid && open_valid_reg[g] && !rx_from_start[TW-1] &&
              !rx_to_end[TW-1];
          if (write) begin
            open_valid_reg[g] <= 1'b1;
          end else if (time_jump || open_gone_reg[g]) begin
            open_valid_reg[g] <= 1'b0;
          end
        end
      end

      always @(posedge clk) begin
        if (write) begin
          open_start_reg[g*TW+:TW]   <= place_start_reg;
          open_end_tol_reg[g*TW+:TW] <= place_end_tol_reg;
          open_expire_reg[g*TW+:TW]  <= place_expire;
        end
      end
    end
  endgenerate

  assign match_hit  = |hit_reg;
  assign win_placed = place_reg;

endmodule
