`include "kd_defs.vh"

module kd_disc_win_chk (
    input wire clk,
    input wire rst_n,

    input wire [`KD_TIME_W-1:0] now,
    input wire                  time_jump,

    input wire req_start,
    input wire req_valid,
    input wire req_ready,
    input wire due_reg,
    input wire period_on,
    input wire ctrl_enable,
    input wire table_room,

    input wire                                 place_reg,
    input wire [                          2:0] free_slot,
    input wire [              `KD_DISC_OPEN-1:0] open_valid_reg,
    input wire [`KD_DISC_OPEN*`KD_TIME_W-1:0] open_start_reg,
    input wire [`KD_DISC_OPEN*`KD_TIME_W-1:0] open_end_tol_reg,
    input wire [`KD_DISC_OPEN*`KD_TIME_W-1:0] open_expire_reg,
    input wire [                          1:0] pending_reg,

    input wire                     match_valid,
    input wire [`KD_DISC_OPEN-1:0] hit_reg,
    input wire                     match_hit
);

  localparam OPEN = `KD_DISC_OPEN;
  localparam TW = `KD_TIME_W;

  // TRACKERS
  reg [TW-1:0] now_prev_reg;
  reg [2:0] newest_reg;
  reg newest_valid_reg;
  reg match_prev_reg;
  reg rst_past_reg;

  wire now_step = now == now_prev_reg || now == now_prev_reg + 1'b1;

  always @(posedge clk) begin
    now_prev_reg   <= now;
    match_prev_reg <= rst_n && match_valid;
    rst_past_reg   <= rst_n;
    if (!rst_n) begin
      newest_valid_reg <= 1'b0;
    end else if (place_reg) begin
      newest_valid_reg <= 1'b1;
    end
    if (place_reg) begin
      newest_reg <= free_slot;
    end
  end

  // TABLE
  a_place_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) place_reg |-> !(&open_valid_reg));
  a_place_was_requested :
  assert property (@(posedge clk) disable iff (!rst_n) place_reg |-> pending_reg != 2'd0);
  a_pending_bound :
  assert property (@(posedge clk) disable iff (!rst_n) pending_reg != 2'd3);
  a_occupancy :
  assert property (@(posedge clk) disable iff (!rst_n)
      $countones(open_valid_reg) + pending_reg <= OPEN);
  a_start_with_room :
  assert property (@(posedge clk) disable iff (!rst_n) req_start |-> table_room);
  a_hit_from_request :
  assert property (@(posedge clk) disable iff (!rst_n) match_hit |-> match_prev_reg);

  genvar g;

  generate
    for (g = 0; g < OPEN; g = g + 1) begin : g_entry
      wire [TW-1:0] expire = open_expire_reg[g*TW+:TW];
      wire [TW-1:0] past = now - expire;
      wire passed = !past[TW-1] && past != '0;

      // An entry stays, unchanged, until its time has passed or time is loaded
      a_entry_kept :
      assert property (@(posedge clk) disable iff (!rst_n)
          open_valid_reg[g] && !passed && now_step && !time_jump |=>
          open_valid_reg[g] && $stable(
          {open_start_reg[g*TW+:TW], open_end_tol_reg[g*TW+:TW], expire}
      ));
      // The slot can take a new window in the clock after it is cleared, so the check ends at
      // the first clock without the entry.
      a_entry_leaves :
      assert property (@(posedge clk) disable iff (!rst_n)
          open_valid_reg[g] && passed |-> ##[1:2] !open_valid_reg[g]);
      a_hit_open :
      assert property (@(posedge clk) disable iff (!rst_n)
          hit_reg[g] && rst_past_reg |-> $past(open_valid_reg[g]));
    end
  endgenerate

  // COVER
  c_two_open :
  cover property (@(posedge clk) disable iff (!rst_n) $countones(open_valid_reg) >= 2);
  c_table_full :
  cover property (@(posedge clk) disable iff (!rst_n) &open_valid_reg);
  c_wait_on_full :
  cover property (@(posedge clk) disable iff (!rst_n)
      due_reg && period_on && ctrl_enable && !req_valid && !table_room);
  c_older_window_hit :
  cover property (@(posedge clk) disable iff (!rst_n)
      match_hit && newest_valid_reg && !hit_reg[newest_reg]);
  c_place_at_load :
  cover property (@(posedge clk) disable iff (!rst_n) place_reg && time_jump);
  c_two_pending :
  cover property (@(posedge clk) disable iff (!rst_n) pending_reg == 2'd2);

endmodule

bind kd_disc_win kd_disc_win_chk u_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .now             (now),
    .time_jump       (time_jump),
    .req_start       (req_start),
    .req_valid       (req_valid),
    .req_ready       (req_ready),
    .due_reg         (due_reg),
    .period_on       (period_on),
    .ctrl_enable     (ctrl_enable),
    .table_room      (table_room),
    .place_reg       (place_reg),
    .free_slot       (free_slot),
    .open_valid_reg  (open_valid_reg),
    .open_start_reg  (open_start_reg),
    .open_end_tol_reg(open_end_tol_reg),
    .open_expire_reg (open_expire_reg),
    .pending_reg     (pending_reg),
    .match_valid     (match_valid),
    .hit_reg         (hit_reg),
    .match_hit       (match_hit)
);
