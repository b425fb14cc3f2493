// Bound checker of the burst monitor: handshakes, list order and occupancy, retirement and reclaim.
`include "kd_defs.vh"

module kd_bmon_chk #(
    parameter DEPTH   = `KD_BMON_DEPTH,
    parameter JUDGE   = `KD_BMON_JUDGE,
    parameter PW      = $clog2(DEPTH) + 1,
    parameter JUDGE_W = $clog2(JUDGE)
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [`KD_TIME_W-1:0] now,
    input logic                  tl_restart,
    input logic [          15:0] timeout,

    input logic                 s_burst_tvalid,
    input logic                 s_burst_tready,
    input logic [`KD_REC_W-1:0] s_burst_tdata,

    input logic                pw_valid,
    input logic                pw_ready,
    input logic [`KD_PW_W-1:0] pw_data,
    input logic                rc_valid,
    input logic [`KD_CX_W-1:0] rc_data,

    input logic [PW-1:0] head,
    input logic          list_push,
    input logic [PW-1:0] write_ptr,
    input logic [PW-1:0] cur,
    input logic [PW-1:0] tail,
    input logic [PW-1:0] count,

    input logic                      head_pop,
    input logic                      h_valid,
    input logic [      `KD_PW_W-1:0] h_data,
    input logic                      h_cancelled,
    input logic [         JUDGE-1:0] win_exists,
    input logic [         JUDGE-1:0] win_valid,
    input logic [JUDGE*`KD_PW_W-1:0] win_data,
    input logic                      seek_done,
    input logic                      judging,
    input logic                      picking,
    input logic [         JUDGE-1:0] own,
    input logic [         JUDGE-1:0] own_ontime,
    input logic [       JUDGE_W-1:0] pick,
    input logic [       JUDGE_W-1:0] match_pick,

    input logic                h_matched,
    input logic                match_valid,
    input logic                match_gate,
    input logic [ `KD_Q_W-1:0] match_grant,
    input logic                us_valid,
    input logic [`KD_US_W-1:0] us_data,

    input logic                    rp_retire_valid,
    input logic [  `KD_LINK_W-1:0] rp_retire_link,
    input logic [`KD_SERIAL_W-1:0] rp_retire_serial,

    input logic       miss_op,
    input logic       miss_inc,
    input logic [7:0] miss_old,
    input logic [7:0] miss_new,

    input logic        evq_push,
    input logic        evq_full,
    input logic        evt_valid,
    input logic        evt_ready,
    input logic [31:0] evt_data
);

  localparam TW = `KD_TIME_W;
  localparam [PW:0] FULL = DEPTH;

  logic past_valid;
  always_ff @(posedge clk) past_valid <= rst_n;

  // HANDSHAKES
  a_burst_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_burst_tready);

  a_burst_quiet_after_reset :
  assert property (@(posedge clk) rst_n && !past_valid |-> !s_burst_tready && !pw_ready);

  a_burst_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_burst_tvalid && !s_burst_tready |=> s_burst_tvalid && $stable(
      s_burst_tdata
  ));

  a_pw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      pw_valid && !pw_ready && !tl_restart |=> pw_valid && $stable(
      pw_data
  ));

  a_evt_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      evt_valid && !evt_ready |=> evt_valid && $stable(
      evt_data
  ));

  // Every event raised finds room in the unit's own queue.
  a_event_kept :
  assert property (@(posedge clk) disable iff (!rst_n) evq_push |-> !evq_full);

  // OCCUPANCY
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) {1'b0, count} <= FULL);

  a_count_pointers :
  assert property (@(posedge clk) disable iff (!rst_n) count == PW'(tail - head));

  a_full_refuses :
  assert property (@(posedge clk) disable iff (!rst_n) {1'b0, count} == FULL |-> !pw_ready);

  c_full_waiting :
  cover property (@(posedge clk) disable iff (!rst_n) {1'b0, count} == FULL && pw_valid);

  a_cursor_inside :
  assert property (@(posedge clk) disable iff (!rst_n) PW'(cur - head) <= count);

  // LIST ORDER
  // The last two pushes are kept so that a reclaimed tail can be rolled back.
  logic last_valid;
  logic [TW-1:0] last_start;
  logic [`KD_GT_W-1:0] last_type;
  logic [`KD_LINK_W-1:0] last_link;
  logic [`KD_SERIAL_W-1:0] last_serial;
  logic older_valid;
  logic [TW-1:0] older_start;
  wire pw_fire = pw_valid && pw_ready;
  wire [TW-1:0] start_step = pw_data[`KD_PW_START] - last_start;
  wire rc_names_last = last_valid && rc_data[`KD_CX_TYPE] == last_type &&
      rc_data[`KD_CX_LINK] == last_link && rc_data[`KD_CX_SERIAL] == last_serial;

  always_ff @(posedge clk) begin
    if (!rst_n || tl_restart) begin
      last_valid  <= 1'b0;
      older_valid <= 1'b0;
    end else if (pw_fire) begin
      last_valid  <= 1'b1;
      last_start  <= pw_data[`KD_PW_START];
      last_type   <= pw_data[`KD_PW_TYPE];
      last_link   <= pw_data[`KD_PW_LINK];
      last_serial <= pw_data[`KD_PW_SERIAL];
      older_valid <= last_valid && count != 0;
      older_start <= last_start;
    end else if (rc_valid) begin
      last_valid  <= 1'b0;
      older_valid <= 1'b0;
      if (older_valid) last_start <= older_start;
    end
  end

  a_start_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      pw_fire && last_valid && count != 0 |-> !start_step[TW-1]);

  // SPACING
  // Judging reads no window more than seven places after the cursor, which is enough only
  // while every window m eight or more places after window n has S_m - T_m after E_n + T_n.
  // A reclaimed window stays counted, as in the timeline, which only makes the check stricter.
  logic [TW-1:0] reach[8];
  logic [TW-1:0] reach_newest;
  logic [2:0] reach_next;
  logic [3:0] reach_count;
  wire [TW-1:0] push_reach = pw_data[`KD_PW_END] + TW'(pw_data[`KD_PW_TOL]);
  wire [TW-1:0] push_early = pw_data[`KD_PW_START] - TW'(pw_data[`KD_PW_TOL]);
  wire [TW-1:0] newest_ahead = reach_newest - push_reach;
  wire keep_newest = reach_count != '0 && !newest_ahead[TW-1];
  wire [TW-1:0] spacing_gap = push_early - reach[reach_next];

  always_ff @(posedge clk) begin
    if (!rst_n || tl_restart) begin
      reach_next  <= '0;
      reach_count <= '0;
    end else if (pw_fire) begin
      reach[reach_next] <= keep_newest ? reach_newest : push_reach;
      reach_newest <= keep_newest ? reach_newest : push_reach;
      reach_next <= reach_next + 1'b1;
      if (reach_count != 4'd8) reach_count <= reach_count + 1'b1;
    end
  end

  a_spacing_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      pw_fire && reach_count == 4'd8 |-> !spacing_gap[TW-1] && spacing_gap != '0);

  wire [`KD_PW_W-1:0] cursor_window = win_data[0+:`KD_PW_W];
  wire [`KD_PW_W-1:0] second_window = win_data[`KD_PW_W+:`KD_PW_W];

  c_judged_mixed_tolerance :
  cover property (@(posedge clk) disable iff (!rst_n)
      judging && win_valid[0] && win_valid[1] &&
      cursor_window[`KD_PW_TOL] != second_window[`KD_PW_TOL]);

  // The timeline reclaims only the window it announced last, once.
  a_reclaim_tail :
  assert property (@(posedge clk) disable iff (!rst_n) rc_valid && !tl_restart |-> rc_names_last);

  a_reclaim_pops :
  assert property (@(posedge clk) disable iff (!rst_n)
      rc_valid && !tl_restart && !pw_fire && count != 0 && !head_pop |=> count == $past(
      count
  ) - 1'b1);

  // WINDOW CACHE
  // Slot k holds the window k places after the cursor, so held slots follow the tail and keep
  // start order, and the judgement starts only with every existing slot held.
  genvar k;
  generate
    for (k = 0; k < JUDGE; k = k + 1) begin : g_cache
      a_slot_exists :
      assert property (@(posedge clk) disable iff (!rst_n) win_valid[k] |-> win_exists[k]);

      a_slot_behind_tail :
      assert property (@(posedge clk) disable iff (!rst_n)
          win_exists[k] |-> PW'(tail - cur) > PW'(k));

      if (k + 1 < JUDGE) begin : g_next
        wire [`KD_PW_W-1:0] this_window = win_data[k*`KD_PW_W+:`KD_PW_W];
        wire [`KD_PW_W-1:0] next_window = win_data[(k+1)*`KD_PW_W+:`KD_PW_W];
        wire [TW-1:0] step = next_window[`KD_PW_START] - this_window[`KD_PW_START];

        a_slot_order :
        assert property (@(posedge clk) disable iff (!rst_n)
            win_valid[k] && win_valid[k+1] |-> !step[TW-1]);

        a_slots_contiguous :
        assert property (@(posedge clk) disable iff (!rst_n) win_exists[k+1] |-> win_exists[k]);
      end
    end
  endgenerate

  // Every held window equals the entry last written at its list position.
  logic [`KD_PW_W-1:0] shadow[DEPTH];

  always_ff @(posedge clk) if (list_push) shadow[write_ptr[PW-2:0]] <= pw_data;

  generate
    for (k = 0; k < JUDGE; k = k + 1) begin : g_shadow
      wire [PW-1:0] slot_ptr = cur + PW'(k);

      a_slot_data :
      assert property (@(posedge clk) disable iff (!rst_n)
          win_valid[k] |-> win_data[k*`KD_PW_W+:`KD_PW_W] == shadow[slot_ptr[PW-2:0]]);
    end
  endgenerate

  a_head_data :
  assert property (@(posedge clk) disable iff (!rst_n) h_valid |-> h_data == shadow[head[PW-2:0]]);

  a_judge_all_held :
  assert property (@(posedge clk) disable iff (!rst_n) judging && past_valid |-> $past(seek_done));

  // PICK
  // The window picked is own, it is the first own window on time, and without one on time it
  // is the first own window.
  a_pick_own :
  assert property (@(posedge clk) disable iff (!rst_n) picking && own != '0 |-> own[pick]);

  a_pick_first_ontime :
  assert property (@(posedge clk) disable iff (!rst_n)
      picking && own_ontime != '0 |-> own_ontime[pick] &&
      (own_ontime & JUDGE'((1 << pick) - 1)) == '0);

  a_pick_first_own :
  assert property (@(posedge clk) disable iff (!rst_n)
      picking && own != '0 && own_ontime == '0 |-> (own & JUDGE'((1 << pick) - 1)) == '0);

  c_judged_beyond_two :
  cover property (@(posedge clk) disable iff (!rst_n) match_valid && match_pick >= JUDGE_W'(2));

  c_picked_second_on_time :
  cover property (@(posedge clk) disable iff (!rst_n)
      picking && own_ontime != '0 && (own & ~own_ontime & JUDGE'((1 << pick) - 1)) != '0);

  // MISS COUNT
  a_miss_saturates :
  assert property (@(posedge clk) disable iff (!rst_n)
      miss_op && miss_inc && miss_old == 8'hff |-> miss_new == 8'hff);

  a_miss_steps :
  assert property (@(posedge clk) disable iff (!rst_n)
      miss_op && miss_inc && miss_old != 8'hff |-> miss_new == miss_old + 8'd1);

  a_miss_clears :
  assert property (@(posedge clk) disable iff (!rst_n) miss_op && !miss_inc |-> miss_new == 8'd0);

  c_miss_at_255 :
  cover property (@(posedge clk) disable iff (!rst_n) miss_op && miss_inc && miss_old == 8'hff);

  // RETIREMENT
  wire [TW-1:0] head_age = now - h_data[`KD_PW_END];
  wire head_gate = h_data[`KD_PW_TYPE] == `KD_GT_GATE;
  wire head_repolls = head_gate && !h_cancelled && !h_data[`KD_PW_MORE];

  a_retire_known :
  assert property (@(posedge clk) disable iff (!rst_n) head_pop |-> h_valid && count != 0);

  a_retire_late :
  assert property (@(posedge clk) disable iff (!rst_n) head_pop |-> $signed(
      head_age
  ) > $signed(
      {16'd0, timeout}
  ));

  a_retire_repoll :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_pop && head_repolls |=> rp_retire_valid &&
      rp_retire_link == $past(
      h_data[`KD_PW_LINK]
  ) && rp_retire_serial == $past(
      h_data[`KD_PW_SERIAL]
  ));

  a_repoll_retired :
  assert property (@(posedge clk) disable iff (!rst_n) rp_retire_valid && past_valid |-> $past(
      head_pop && head_repolls
  ));

  // WINDOW USE
  // A use record follows a matched GATE window or an unmatched one that retires, and its used
  // and wasted quanta add up to the window's grant.
  logic [`KD_Q_W-1:0] use_grant;

  always_ff @(posedge clk) begin
    if (head_pop) use_grant <= h_data[`KD_PW_GRANT];
    else if (match_valid) use_grant <= match_grant;
  end

  a_use_source :
  assert property (@(posedge clk) disable iff (!rst_n) us_valid && past_valid |-> $past(
      (head_pop && head_gate && !h_cancelled && !h_matched) || (match_valid && match_gate)
  ));

  a_use_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
      us_valid && past_valid |-> (`KD_Q_W + 1)'(us_data[`KD_US_USED]) + (`KD_Q_W + 1)'(us_data[`KD_US_WASTED]) ==
      (`KD_Q_W + 1)'(use_grant));

  a_use_retired :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_pop && head_gate && !h_cancelled && !h_matched |=> us_valid &&
      us_data[`KD_US_USED] == '0 && us_data[`KD_US_LINK] == $past(
      h_data[`KD_PW_LINK]
  ));

endmodule

bind kd_bmon kd_bmon_chk #(
    .DEPTH(DEPTH),
    .JUDGE(JUDGE)
) u_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .now             (now),
    .tl_restart      (tl_restart),
    .timeout         (timeout_reg),
    .s_burst_tvalid  (s_burst_tvalid),
    .s_burst_tready  (s_burst_tready),
    .s_burst_tdata   (s_burst_tdata),
    .pw_valid        (pw_valid),
    .pw_ready        (pw_ready),
    .pw_data         (pw_data),
    .rc_valid        (rc_valid),
    .rc_data         (rc_data),
    .head            (u_list.head_reg),
    .list_push       (u_list.push),
    .write_ptr       (u_list.write_ptr),
    .cur             (u_list.cur_reg),
    .tail            (u_list.tail_reg),
    .count           (list_count),
    .head_pop        (head_pop),
    .h_valid         (h_valid),
    .h_data          (h_data),
    .h_cancelled     (h_cancelled),
    .h_matched       (h_matched),
    .match_valid     (act_matched),
    .match_gate      (outcome_gate_reg),
    .match_grant     (outcome_grant_reg),
    .us_valid        (us_valid),
    .us_data         (us_data),
    .win_exists      (win_exists),
    .win_valid       (win_valid),
    .win_data        (win_data),
    .seek_done       (seek_done_reg),
    .judging         (state_reg == ST_DIFF),
    .picking         (state_reg == ST_PICK),
    .own             (t_own_reg),
    .own_ontime      (own_ontime),
    .pick            (pick),
    .match_pick      (outcome_pick_reg),
    .miss_op         (miss_op_reg),
    .miss_inc        (miss_inc_reg),
    .miss_old        (miss_old),
    .miss_new        (miss_new),
    .rp_retire_valid (rp_retire_valid),
    .rp_retire_link  (rp_retire_link),
    .rp_retire_serial(rp_retire_serial),
    .evq_push        (evq_push),
    .evq_full        (evq_full),
    .evt_valid       (evt_valid),
    .evt_ready       (evt_ready),
    .evt_data        (evt_data)
);
