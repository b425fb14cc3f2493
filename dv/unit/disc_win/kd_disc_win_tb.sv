// Unit testbench of kd_disc_win against the discovery schedule and open-window table rules.
`include "kd_defs.vh"

/* verilator lint_off UNUSEDSIGNAL */

module kd_disc_win_tb;

  localparam int START_BOUND = 10;  // clocks from a due request with a free port to its valid

  typedef bit [31:0] tq_t;

  logic clk;
  logic rst_n = 0;
  logic [31:0] now = 0;
  logic time_jump = 0;
  logic [7:0] epoch = 0;
  logic ctrl_enable = 0;
  logic [31:0] disc_period = 0;
  logic [15:0] rtt_min = 100;
  logic [15:0] rtt_max = 500;
  logic [15:0] disc_oh = 64;
  logic [15:0] disc_spread = 0;
  bit [15:0] rx_tolerance = 8;  // of the current epoch, carried by the records placed in it
  logic disc_coll = 0;
  logic [1:0] backoff_bits = 0;
  logic port_free = 0;
  wire req_start;
  wire req_valid;
  logic req_ready = 0;
  wire [7:0] req_epoch;
  wire [`KD_Q_W-1:0] req_grant;
  wire [15:0] req_rtt;
  logic pw_valid = 0;
  logic [`KD_PW_W-1:0] pw_data = '0;
  logic [15:0] pw_rtt_max = 0;
  wire win_placed;
  logic match_valid = 0;
  logic [31:0] match_rx = 0;
  wire match_hit;

  kd_disc_win dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .now         (now),
      .time_jump   (time_jump),
      .epoch       (epoch),
      .ctrl_enable (ctrl_enable),
      .disc_period (disc_period),
      .rtt_min     (rtt_min),
      .rtt_max     (rtt_max),
      .disc_oh     (disc_oh),
      .disc_spread (disc_spread),
      .disc_coll   (disc_coll),
      .backoff_bits(backoff_bits),
      .port_free   (port_free),
      .req_start   (req_start),
      .req_valid   (req_valid),
      .req_ready   (req_ready),
      .req_epoch   (req_epoch),
      .req_grant   (req_grant),
      .req_rtt     (req_rtt),
      .pw_valid    (pw_valid),
      .pw_data     (pw_data),
      .pw_rtt_max  (pw_rtt_max),
      .win_placed  (win_placed),
      .match_valid (match_valid),
      .match_rx    (match_rx),
      .match_hit   (match_hit)
  );

  initial clk = 0;
  always #5 clk = ~clk;

  `include "kd_unit_util.svh"

  function automatic int tdiff(tq_t a, tq_t b);
    return $signed(a - b);
  endfunction

  // SCHEDULE MODEL
  // The next request is due at the previous request time plus factor times the
  // period, the factor being 1, or 1 + k after the first collision since it.
  bit have_last;
  tq_t last_now;
  int factor;
  bit coll_seen;
  bit coll_offered;  // collision taken while a request was offered
  bit due_now;  // a request is due: first period, time load, or the due time reached
  int owed;  // clocks a due request has waited with everything free
  int n_requests;
  int n_collided;
  int n_coll_offered;
  int n_loads;
  int n_firsts;
  int n_late_ready;
  int n_windows;

  // previous clock, for the checks of a starting request
  bit valid_prev;
  bit wait_prev;  // offered and not taken
  bit [`KD_Q_W+8+16-1:0] fields_prev;
  bit enable_prev;
  tq_t period_prev;
  bit [7:0] epoch_prev;
  bit [`KD_Q_W-1:0] grant_prev;
  bit [15:0] rtt_min_prev;
  bit pw_disc_prev;

  // OPEN WINDOW TABLE MODEL
  // Cycle n is the view of the clock sampled at the edge that ends it. A window placed
  // in cycle p is in the table from cycle p + 2 at the latest and may be there from p.
  // It leaves from 0 to 4 cycles after now first passes E + RX_TOLERANCE + RTT_MAX.
  // A time load clears the windows placed two or more cycles before it.
  localparam int OPEN = `KD_DISC_OPEN;
  localparam int LEAVE_BOUND = 4;

  typedef struct {
    int  placed;  // cycle
    tq_t s;
    tq_t e_tol;
    tq_t expire;
    int  passed;  // first cycle in which now had passed expire, -1 before
    bit  cleared;
    int  cleared_at;  // cycle of the time load
  } entry_t;

  entry_t open_q[$];
  longint cycle;
  int starts;  // requests started
  int placements;  // discovery windows placed
  int matured;  // placed windows past the two cycles of their write
  bit table_sure_full;
  bit table_maybe_full;
  int newest_index;
  // match of the previous cycle: a certain hit, a possible hit
  bit match_prev;
  bit hit_sure_prev;
  bit hit_maybe_prev;
  int n_match_checked;
  int n_match_hit;
  int n_match_miss;
  int n_match_unsure;
  int n_older_hit;
  int n_edge_in;
  int n_edge_out;
  int n_full_waits;
  int n_max_open;
  int n_two_open;

  function automatic bit tq_in(tq_t t, tq_t lo, tq_t hi);
    return tdiff(t, lo) >= 0 && tdiff(hi, t) >= 0;
  endfunction

  task automatic table_reset();
    open_q.delete();
    cycle = 0;
    starts = 0;
    placements = 0;
    matured = 0;
    match_prev = 0;
    newest_index = -1;
  endtask

  // 0 absent, 1 present, 2 either
  function automatic int entry_state(entry_t e);
    if (e.cleared) return 0;
    if (cycle < e.placed + 2) return 2;
    if (e.passed < 0) return 1;
    if (cycle >= e.passed + LEAVE_BOUND) return 0;
    return 2;
  endfunction

  task automatic table_step();
    int sure = 0;
    int maybe = 0;
    bit pw_disc_now = pw_valid && pw_data[`KD_PW_TYPE] == `KD_GT_DISC;
    int pending;

    // check the hit of the previous cycle's request
    if (match_prev && rm_check_prev) begin
      if (match_hit != rm_check.expect_hit) n_rm_wrong++;
      if (rm_check.expect_hit) n_rm_hit++;
      if (match_hit != rm_check.expect_hit)
        fail($sformatf({"REGISTER_REQ %0d TQ from the expiry of a window placed with RTT_MAX %0d ",
                        "and taken with %0d: hit %b, expected %b"}, rm_check.offset,
                       rm_check.old_rtt, rm_check.new_rtt, match_hit, rm_check.expect_hit));
      n_rm_checked++;
    end
    rm_check_prev = match_valid && rm_probe_driven;
    rm_check = rm_probe;
    if (match_prev && tc_check_prev) begin
      if (match_hit != tc_check.expect_hit)
        fail($sformatf({"REGISTER_REQ %0d TQ from E of a window placed with RX_TOLERANCE %0d ",
                        "and taken with %0d: hit %b, expected %b"}, tc_check.offset,
                       tc_check.old_tol, tc_check.new_tol, match_hit, tc_check.expect_hit));
      n_tc_checked++;
      if (tc_check.telling) n_tc_telling++;
    end
    tc_check_prev = match_valid && tc_probe_driven;
    tc_check = tc_probe;
    if (match_prev) begin
      if (hit_sure_prev && !match_hit) fail("REGISTER_REQ inside an open window missed");
      if (!hit_maybe_prev && match_hit) fail("REGISTER_REQ outside every open window hit");
      if (hit_sure_prev || !hit_maybe_prev) n_match_checked++;
      else n_match_unsure++;
      if (match_hit) n_match_hit++;
      else n_match_miss++;
    end

    // time passes for every entry
    foreach (open_q[i]) begin
      if (open_q[i].passed < 0 && tdiff(now, open_q[i].expire) > 0) open_q[i].passed = int'(cycle);
    end

    // table occupancy for the request that may start in this cycle
    foreach (open_q[i]) begin
      if (cycle == open_q[i].placed + 2) matured++;
    end
    pending = starts - matured;
    foreach (open_q[i]) begin
      int st = entry_state(open_q[i]);
      if (st == 1) sure++;
      if (st != 0) maybe++;
    end
    if (maybe > n_max_open) n_max_open = maybe;
    if (sure >= 2) n_two_open++;
    table_sure_full  = sure + pending >= OPEN;
    table_maybe_full = maybe + pending >= OPEN;
    if (pending < 0) fail("discovery window placed without a request");
    if (req_start && table_sure_full) fail("discovery request started with the table full");
    if (req_start) starts++;

    // the request of this cycle
    match_prev = match_valid;
    if (match_valid) begin
      bit newest_hit = 0;
      bit other_hit = 0;
      hit_sure_prev  = 0;
      hit_maybe_prev = 0;
      foreach (open_q[i]) begin
        int st = entry_state(open_q[i]);
        bit in_win = tq_in(match_rx, open_q[i].s, open_q[i].e_tol);
        if (in_win && st == 1) hit_sure_prev = 1;
        if (in_win && st != 0) hit_maybe_prev = 1;
        if (in_win && st == 1 && i == newest_index) newest_hit = 1;
        if (in_win && st == 1 && i != newest_index) other_hit = 1;
        if (st == 1 && (match_rx == open_q[i].s || match_rx == open_q[i].e_tol)) n_edge_in++;
        if (open_q[i].cleared && in_win && open_q[i].passed < 0) n_cleared_probes++;
        if (st == 1 && !in_win && (match_rx == open_q[i].s - 1 || match_rx == open_q[i].e_tol + 1))
          n_edge_out++;
      end
      if (other_hit && !newest_hit) n_older_hit++;
    end

    // a time load clears what was placed before it
    if (time_jump) begin
      foreach (open_q[i]) begin
        if (open_q[i].placed <= cycle - 2 && !open_q[i].cleared) begin
          open_q[i].cleared = 1;
          open_q[i].cleared_at = int'(cycle);
        end
      end
    end

    // a window placed in this cycle
    if (pw_disc_now) begin
      entry_t e;
      e.placed = int'(cycle);
      e.s = pw_data[`KD_PW_START];
      e.e_tol = tq_t'(pw_data[`KD_PW_END]) + tq_t'(pw_data[`KD_PW_TOL]);
      e.expire = e.e_tol + tq_t'(pw_rtt_max);
      e.passed = -1;
      e.cleared = 0;
      open_q.push_back(e);
      newest_index = open_q.size() - 1;
      placements++;
    end

    // forget what can no longer matter
    // Windows cleared by a time load are kept a while, to be probed.
    while (open_q.size() > 0 && newest_index > 0 && entry_state(open_q[0]) == 0 &&
           cycle >= open_q[0].placed + 2 &&
           (!open_q[0].cleared || cycle > open_q[0].cleared_at + 3000)) begin
      void'(open_q.pop_front());
      newest_index--;
    end
    cycle++;
  endtask

  function automatic bit [`KD_Q_W-1:0] window_grant();
    return `KD_Q_W'(rtt_max - rtt_min) + `KD_Q_W'(disc_oh) + `KD_Q_W'(disc_spread);
  endfunction

  task automatic monitor_step();
    bit sent = req_valid && req_ready;
    bit [`KD_Q_W+8+16-1:0] fields = {req_grant, req_epoch, req_rtt};

    if (!rst_n) begin
      have_last = 0;
      factor = 1;
      coll_seen = 0;
      coll_offered = 0;
      due_now = 0;
      owed = 0;
      valid_prev = 0;
      wait_prev = 0;
      pw_disc_prev = 0;
      table_reset();
      return;
    end

    table_step();

    // request stream
    if (wait_prev && !req_valid) fail("request withdrawn before it was taken");
    if (wait_prev && fields != fields_prev) fail("request fields changed while offered");
    if (req_valid && !wait_prev) begin
      if (!enable_prev) fail("discovery request while CTRL.ENABLE is 0");
      if (period_prev == 0) fail("discovery request while DISC_PERIOD is 0");
      if (req_grant != grant_prev)
        fail($sformatf("discovery grant %0d, expected %0d", req_grant, grant_prev));
      if (req_rtt != rtt_min_prev) fail("discovery RTT is not RTT_MIN");
      if (req_epoch != epoch_prev) fail("discovery request epoch");
    end

    if (req_start && !due_now) fail($sformatf("request before it is due (factor %0d)", factor));

    // due tracking, with the period of this clock
    if (have_last && !due_now && disc_period != 0 && tdiff(
            now, last_now + tq_t'(factor) * disc_period
        ) >= 0)
      due_now = 1;

    // a full table holds a due request back
    if (due_now && ctrl_enable && disc_period != 0 && port_free && !req_valid && !table_maybe_full)
      owed++;
    else owed = 0;
    if (due_now && ctrl_enable && disc_period != 0 && !req_valid && table_sure_full) n_full_waits++;
    if (owed > START_BOUND) fail("due discovery request not started");

    if (sent) begin
      n_requests++;
      have_last = 1;
      last_now  = now;
      due_now   = 0;
      // a collision reported while this request was offered delays the next one
      if (disc_coll) factor = int'(backoff_bits) + 2;
      else if (!coll_offered) factor = 1;
      coll_seen = disc_coll || coll_offered;
      if (coll_offered) n_coll_offered++;
      coll_offered = 0;
    end else if (disc_coll && !coll_seen) begin
      coll_seen = 1;
      coll_offered = req_valid || req_start;
      factor = int'(backoff_bits) + 2;
      due_now = 0;
      n_collided++;
    end
    // a time load counts as a request and makes the next one due at once
    if (time_jump) begin
      have_last = 1;
      last_now  = now;
      due_now   = disc_period != 0;
    end
    if (disc_period == 0) due_now = 0;

    // placed discovery windows
    if (win_placed !== pw_disc_prev)
      fail("DISC_OPEN strobe does not follow a placed discovery window");
    if (pw_disc_prev) n_windows++;

    valid_prev = req_valid;
    wait_prev = req_valid && !req_ready;
    fields_prev = fields;
    enable_prev = ctrl_enable;
    period_prev = disc_period;
    epoch_prev = epoch;
    grant_prev = window_grant();
    rtt_min_prev = rtt_min;
    pw_disc_prev = pw_valid && pw_data[`KD_PW_TYPE] == `KD_GT_DISC;
  endtask

  // DRIVERS
  int tick_phase = 0;
  int coll_pct = 0;
  bit coll_offered_only = 0;  // collisions only while a request is offered
  int free_pct = 70;
  int ready_pct = 40;
  int load_permille = 0;
  int disable_permille = 0;
  int commit_pct = 30;
  bit jump_next = 0;
  int match_pct = 20;
  int start_spread = 600;  // window start ahead of now, TQ
  bit tl_busy = 0;  // the timeline holds a request
  int tl_left = 0;  // cycles until its window is placed
  int place_min = 2;
  int place_max = 40;
  int len_max = 0;  // window length cut, 0 keeps the requested grant
  bit [`KD_Q_W-1:0] tl_grant;
  tq_t edge_q[$];  // directed receive times, one per cycle
  int edge_every = 0;  // cycles between directed sweeps over the table, 0 for none
  int edge_count = 0;

  // Every edge of every window in the table, and one step either side
  task automatic queue_edges();
    foreach (open_q[i]) begin
      if (entry_state(open_q[i]) != 1) continue;
      edge_q.push_back(open_q[i].s - 1);
      edge_q.push_back(open_q[i].s);
      edge_q.push_back(open_q[i].s + 1);
      edge_q.push_back(open_q[i].e_tol - 1);
      edge_q.push_back(open_q[i].e_tol);
      edge_q.push_back(open_q[i].e_tol + 1);
    end
  endtask

  // A receive time near an edge of a window in the table, or anywhere
  function automatic tq_t pick_rx();
    int n = open_q.size();
    if (n > 0 && $urandom_range(9, 0) < 8) begin
      entry_t e = open_q[$urandom_range(n - 1, 0)];
      case ($urandom_range(7, 0))
        0: return e.s - 1;
        1: return e.s;
        2: return e.s + 1;
        3: return e.e_tol - 1;
        4: return e.e_tol;
        5: return e.e_tol + 1;
        6: return e.s + tq_t'($urandom_range(2000, 0));
        default: return e.e_tol + tq_t'($urandom_range(2000, 0));
      endcase
    end
    return now + tq_t'($urandom_range(4000, 0)) - 2000;
  endfunction

  int n_cleared_probes;

  // PLACEMENT CLOCK
  // A record is taken one to three clocks after its placement and carries RX_TOLERANCE and
  // RTT_MAX of the placement clock. tol_hist[k] and rtt_hist[k] are the values k clocks
  // before the coming one, rtt_hist being sampled at the clock edge.
  bit tol_random = 1;
  bit [15:0] tol_hist[4] = '{8, 8, 8, 8};
  bit [15:0] rtt_hist[4] = '{500, 500, 500, 500};

  // COMMIT BETWEEN PLACEMENT AND TAKE
  // In this mode a commit changing RX_TOLERANCE lands at the end of every discovery
  // window's placement clock, and the record is taken one or two clocks later. Receive
  // times around E plus either tolerance are then probed where no other window covers
  // them, and the window must keep the tolerance of its placement.
  typedef struct {
    tq_t rx;
    bit expect_hit;
    bit telling;  // the two tolerances give different answers
    int offset;
    bit [15:0] old_tol;
    bit [15:0] new_tol;
  } tc_probe_t;

  bit tc_mode = 0;
  int tc_stage = 0;  // 1: placement clock driven, 2: commit driven
  int tc_take_after;  // clocks from the placement clock to the take
  int tc_windows = 0;
  bit [15:0] tc_old;
  bit [15:0] tc_new;
  tc_probe_t tc_probe_q[$];
  int tc_probe_wait = 0;
  bit tc_probe_driven = 0;  // the match input holds a directed probe
  tc_probe_t tc_probe;
  bit tc_check_prev = 0;  // the hit of this cycle answers that probe
  tc_probe_t tc_check;
  int n_tc_checked = 0;
  int n_tc_telling = 0;
  int n_tc_skipped = 0;

  // COMMIT CHANGING RTT_MAX BETWEEN PLACEMENT AND TAKE
  // With tc_rtt set, the commit after each placement clock changes RTT_MAX instead. One
  // REGISTER_REQ at the window's start is sent when now is halfway between the expiries
  // that the two values give, so it is taken only if the entry expires with the value
  // of the placement clock and that value is the larger.
  typedef struct {
    tq_t at;  // now at which it is sent
    tq_t rx;
    bit expect_hit;
    int offset;  // now less the expiry of the placement value, TQ
    bit [15:0] old_rtt;
    bit [15:0] new_rtt;
  } rm_probe_t;

  bit tc_rtt = 0;
  bit [15:0] rm_old;
  bit [15:0] rm_new;
  rm_probe_t rm_probe_q[$];
  bit rm_probe_driven = 0;
  rm_probe_t rm_probe;
  bit rm_check_prev = 0;
  rm_probe_t rm_check;
  int n_rm_checked = 0;
  int n_rm_hit = 0;  // checked probes that expect a hit
  int n_rm_wrong = 0;
  int n_rm_skipped = 0;

  task automatic rm_queue_probe(tq_t s, tq_t e_tol);
    rm_probe_t p;
    tq_t expire_place = e_tol + tq_t'(rm_old);
    tq_t expire_take = e_tol + tq_t'(rm_new);
    p.at = expire_take + tq_t'(tdiff(expire_place, expire_take) / 2);
    p.rx = s;
    p.expect_hit = rm_old > rm_new;
    p.offset = tdiff(p.at, expire_place);
    p.old_rtt = rm_old;
    p.new_rtt = rm_new;
    rm_probe_q.push_back(p);
  endtask

  task automatic tc_queue_probes(tq_t s, tq_t e);
    int offsets[6] = '{0, 0, 0, 0, 0, 0};
    offsets[0] = int'(tc_old);
    offsets[1] = int'(tc_old) + 1;
    offsets[2] = int'(tc_new);
    offsets[3] = int'(tc_new) + 1;
    offsets[4] = (int'(tc_old) + int'(tc_new)) / 2;
    offsets[5] = -1;
    foreach (offsets[i]) begin
      tc_probe_t p;
      p.rx = e + tq_t'(offsets[i]);
      p.offset = offsets[i];
      p.expect_hit = tq_in(p.rx, s, e + tq_t'(tc_old));
      p.telling = p.expect_hit != tq_in(p.rx, s, e + tq_t'(tc_new));
      p.old_tol = tc_old;
      p.new_tol = tc_new;
      tc_probe_q.push_back(p);
    end
    tc_probe_wait = 4;
  endtask

  // Another window in the table around rx would hide the answer of the new one.
  function automatic bit tc_other_covers(tq_t rx);
    foreach (open_q[i]) begin
      if (i == newest_index || entry_state(open_q[i]) == 0) continue;
      if (tq_in(rx, open_q[i].s, open_q[i].e_tol)) return 1;
    end
    return 0;
  endfunction

  task automatic drive_step(bit after_sent);
    bit [15:0] tol_next = tol_hist[0];
    tick_phase = (tick_phase + 1) % 16;
    time_jump <= jump_next;
    jump_next = 0;
    if (load_permille > 0 && $urandom_range(999, 0) < load_permille) begin
      // forward or back, so that windows from before the load are still ahead of now
      if ($urandom_range(1, 0) == 1) now <= now + 32'($urandom_range(1 << 20, 2));
      else now <= now - 32'($urandom_range(4000, 1));
      jump_next = 1;
      n_loads++;
    end else if (tick_phase == 0 || tick_phase == 5 || tick_phase == 10) begin
      now <= now + 1;
    end

    port_free <= $urandom_range(99, 0) < free_pct;

    // RX_TOLERANCE of the coming clock, changed in the commit mode only by the commit
    // after a placement clock
    if (tc_stage == 1) begin
      tc_old = tol_hist[0];
      tc_new = tc_old;
      rm_old = rtt_max;
      if (tc_rtt) begin
        if (tc_windows % 2 == 0) rm_new = rm_old + 16'($urandom_range(300, 40));
        else rm_new = 16'($urandom_range(int'(rm_old) - 40, 0));
        rtt_max <= rm_new;
      end else begin
        if (tc_windows % 2 == 0) tc_new = tc_old + 16'($urandom_range(300, 20));
        else tc_new = 16'($urandom_range(int'(tc_old) - 1, 0));
      end
      tol_next = tc_new;
      epoch <= epoch + 1;
      tc_stage = 2;
    end else if (tol_random) begin
      tol_next = 16'($urandom_range(20, 0));
    end
    rx_tolerance = tol_next;
    tol_hist[3] = tol_hist[2];
    tol_hist[2] = tol_hist[1];
    tol_hist[1] = tol_hist[0];
    tol_hist[0] = tol_next;

    // Timeline: one request at a time, its window placed a few cycles after it is taken
    pw_valid <= 0;
    pw_data  <= '0;
    if (after_sent) begin
      tl_busy = 1;
      tl_left = $urandom_range(place_max, place_min);
      tl_grant = req_grant;
    end
    if (tl_busy) begin
      if (tl_left == 0 && tc_mode && tc_stage == 0) begin
        tc_stage = 1;
        tc_take_after = $urandom_range(2, 1);
      end else if (tl_left == 0 && tc_stage != 0 && tc_take_after > 1) begin
        tc_take_after--;
      end else if (tl_left == 0) begin
        tq_t s = now + 32'($urandom_range(start_spread, 0));
        tq_t e = s + 32'(len_max > 0 ? $urandom_range(len_max, 0) : int'(tl_grant));
        int lag = $urandom_range(3, 1);
        pw_valid <= 1;
        pw_data[`KD_PW_TYPE] <= `KD_GT_DISC;
        pw_data[`KD_PW_START] <= s;
        pw_data[`KD_PW_END] <= e;
        if (tc_stage != 0) begin
          pw_data[`KD_PW_TOL] <= tc_old;
          pw_rtt_max <= rm_old;
          if (tc_rtt) rm_queue_probe(s, e + tq_t'(tc_old));
          else tc_queue_probes(s, e);
          tc_windows++;
          tc_stage = 0;
        end else begin
          pw_data[`KD_PW_TOL] <= tol_hist[lag];
          pw_rtt_max <= rtt_hist[lag];
        end
        tl_busy = 0;
      end else begin
        tl_left--;
      end
    end else if ($urandom_range(99, 0) < 5) begin
      pw_valid <= 1;
      pw_data[`KD_PW_TYPE] <= $urandom_range(1, 0) == 1 ? `KD_GT_GATE : `KD_GT_RANGE;
      pw_data[`KD_PW_START] <= now + 32'($urandom_range(5000, 0));
      pw_data[`KD_PW_END] <= now + 32'($urandom_range(10000, 5000));
    end
    req_ready <= !tl_busy && !after_sent && $urandom_range(99, 0) < ready_pct;

    if (edge_every > 0 && ++edge_count >= edge_every) begin
      edge_count = 0;
      queue_edges();
    end
    tc_probe_driven = 0;
    rm_probe_driven = 0;
    if (tc_probe_wait > 0) tc_probe_wait--;
    if (rm_probe_q.size() > 0 && tdiff(now, rm_probe_q[0].at) >= 0) begin
      rm_probe = rm_probe_q.pop_front();
      match_valid <= 1;
      match_rx <= rm_probe.rx;
      if (tc_other_covers(rm_probe.rx)) n_rm_skipped++;
      else rm_probe_driven = 1;
    end else if (tc_probe_wait == 0 && tc_probe_q.size() > 0) begin
      tc_probe = tc_probe_q.pop_front();
      match_valid <= 1;
      match_rx <= tc_probe.rx;
      if (tc_other_covers(tc_probe.rx)) n_tc_skipped++;
      else tc_probe_driven = 1;
    end else if (edge_q.size() > 0) begin
      match_valid <= 1;
      match_rx <= edge_q.pop_front();
    end else begin
      match_valid <= $urandom_range(99, 0) < match_pct;
      match_rx <= pick_rx();
    end
    disc_coll <= coll_pct > 0 && $urandom_range(
        999, 0
    ) < coll_pct && (!coll_offered_only || req_valid);
    backoff_bits <= 2'($urandom);

    // A commit lands just after a request, so the new period counts from it.
    if (after_sent && $urandom_range(99, 0) < commit_pct) begin
      epoch <= epoch + 1;
      disc_period <= 32'($urandom_range(400, 60));
      rtt_min <= 16'($urandom_range(300, 0));
      rtt_max <= 16'($urandom_range(1000, 300));
      disc_oh <= 16'($urandom_range(100, 0));
      disc_spread <= 16'($urandom_range(100, 0));
    end

    if (disable_permille > 0 && $urandom_range(999, 0) < disable_permille)
      ctrl_enable <= !ctrl_enable;
  endtask

  task automatic run_clocks(int clocks);
    repeat (clocks) begin
      bit sent;
      @(posedge clk);
      sent = req_valid && req_ready;
      rtt_hist[3] = rtt_hist[2];
      rtt_hist[2] = rtt_hist[1];
      rtt_hist[1] = rtt_max;
      monitor_step();
      #1;
      drive_step(sent);
    end
  endtask

  task automatic run_phase(string name, int clocks);
    int first = n_requests;
    run_clocks(clocks);
    $display("phase %s: %0d requests", name, n_requests - first);
    if (n_requests == first && ctrl_enable && disc_period != 0)
      fail($sformatf("no request in phase %s", name));
  endtask

  initial begin
    int seed;
    if ($value$plusargs("SEED=%d", seed)) void'($urandom(seed));

    repeat (4) @(posedge clk);
    #1;
    rst_n = 1;
    ctrl_enable = 1;

    // off: nothing is requested
    run_phase("off", 2000);

    // short windows, so the schedule rather than the table sets the pace
    len_max = 40;
    start_spread = 50;

    // first window when the period turns nonzero, then one per period
    epoch = epoch + 1;
    disc_period = 100;
    n_firsts++;
    due_now = 1;
    run_phase("steady", 60000);

    // collisions delay the next window by k periods
    coll_pct = 3;
    run_phase("collisions", 80000);
    coll_pct = 0;

    // collisions while a request waits for a slow timeline
    coll_pct = 100;
    coll_offered_only = 1;
    ready_pct = 3;
    run_phase("slow timeline", 40000);
    coll_pct = 0;
    coll_offered_only = 0;
    ready_pct = 40;

    // CTRL.ENABLE toggles
    disable_permille = 2;
    run_phase("enable", 60000);
    disable_permille = 0;
    ctrl_enable = 1;

    // time loads restart the period
    load_permille = 1;
    run_phase("time loads", 60000);
    load_permille = 0;

    // everything at once, with a slow timeline
    coll_pct = 2;
    disable_permille = 1;
    load_permille = 1;
    ready_pct = 10;
    run_phase("mixed", 80000);
    coll_pct = 0;
    disable_permille = 0;
    ctrl_enable = 1;
    load_permille = 0;
    ready_pct = 40;

    // TABLE
    // Long windows under a short period fill the table, and requests wait for an entry.
    commit_pct = 0;
    len_max = 0;
    start_spread = 600;
    epoch = epoch + 1;
    disc_period = 50;
    rtt_min = 0;
    rtt_max = 1500;
    disc_oh = 100;
    run_phase("full table", 60000);

    // The timeline holds each request for a long time, so two are in flight at once
    place_min = 300;
    place_max = 1500;
    run_phase("slow placement", 60000);
    place_min = 2;
    place_max = 40;

    // A sweep over both edges of every open window, several windows open
    edge_every = 400;
    disc_period = 400;
    rtt_max = 900;
    run_phase("edges", 60000);

    // Few windows open, far apart
    epoch = epoch + 1;
    disc_period = 3000;
    rtt_max = 200;
    disc_oh = 20;
    run_phase("sparse", 60000);

    // A commit changing RX_TOLERANCE between each window's placement and its take
    disc_period = 1500;
    tol_random = 0;
    tc_mode = 1;
    run_phase("commit before the take", 60000);
    tc_mode = 0;
    while (tc_stage != 0 || tc_probe_q.size() > 0) run_clocks(1);

    // The same with commits changing RTT_MAX
    tc_rtt = 1;
    tc_mode = 1;
    run_phase("RTT_MAX commit before the take", 60000);
    tc_mode = 0;
    while (tc_stage != 0 || tc_probe_q.size() > 0 || rm_probe_q.size() > 0) run_clocks(1);
    tc_rtt = 0;
    tol_random = 1;

    // Random periods, lengths, time loads and commits against the table
    edge_every = 0;
    match_pct = 50;
    commit_pct = 30;
    load_permille = 1;
    coll_pct = 2;
    ready_pct = 20;
    place_max = 200;
    run_phase("table mixed", 100000);

    $display("requests %0d collisions applied %0d time loads %0d windows %0d", n_requests,
             n_collided, n_loads, n_windows);
    $display("collisions while a request was offered %0d", n_coll_offered);
    if (n_collided == 0) fail("no collision applied");
    if (n_coll_offered == 0) fail("no collision while a request was offered");
    if (n_loads == 0) fail("no time load");
    if (n_windows == 0) fail("no discovery window placed");
    $display("table: most open %0d, cycles with two open %0d, requests held by a full table %0d",
             n_max_open, n_two_open, n_full_waits);
    $display("matches: %0d checked, %0d unsure, %0d hit, %0d missed, %0d by an older window",
             n_match_checked, n_match_unsure, n_match_hit, n_match_miss, n_older_hit);
    $display("edges probed: %0d on an edge, %0d one step outside", n_edge_in, n_edge_out);
    if (n_max_open < OPEN) fail("table never full");
    if (n_two_open == 0) fail("never two windows open");
    if (n_full_waits == 0) fail("no request held by a full table");
    if (n_older_hit == 0) fail("no REGISTER_REQ taken by an older window");
    if (n_edge_in == 0 || n_edge_out == 0) fail("window edges not probed");
    if (n_match_hit == 0 || n_match_miss == 0) fail("no hit or no miss");
    $display("commits before the take %0d, probes checked %0d (%0d telling the tolerances %s",
             tc_windows, n_tc_checked, n_tc_telling,
             $sformatf("apart, %0d hidden by another window)", n_tc_skipped));
    if (n_tc_telling == 0) fail("no probe told the tolerance of the placement from that of the take");
    $display("RTT_MAX commits before the take: probes checked %0d (%0d expecting a hit, %s",
             n_rm_checked, n_rm_hit, $sformatf("%0d wrong), %0d hidden by another window",
                                                n_rm_wrong, n_rm_skipped));
    if (n_rm_checked == 0) fail("no probe told the RTT_MAX of the placement from that of the take");
    $display("probes of windows cleared by a time load %0d", n_cleared_probes);
    if (n_cleared_probes == 0) fail("no probe of a window cleared by a time load");
    finish_unit("kd_disc_win_unit");
  end

endmodule
