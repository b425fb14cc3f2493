// SPACING BOUND UNDER TINY BUNDLES
// Idle links of one ONU form bundles of 2 TQ followers, with a second ONU's
// windows among them at the reset RX_TOLERANCE. Every segment is sent at an
// edge of its tolerance, and in some rounds one follower's segment is lost.
// The second run adds idle links to the first ONU, 16 in all or every link
// that ONU 1 leaves free with +SPACING_LINKS=254.
class kd_test_bmon_spacing extends kd_test_disc_base;
  int          first_links = 10;    // idle links of ONU 0 in the first run
  int          second_links = 16;   // and in the second, up to KD_NLINK - 2 with +SPACING_LINKS
  int          neighbour_links[$] = '{`KD_NLINK - 2, `KD_NLINK - 1};
  int unsigned rounds = 4;
  int unsigned round_tq = 2_500;
  bit          shifting;
  int          shift_edge = 8;     // segments move this far early or late, 0 to 2 TQ less
  int unsigned shifted;
  int unsigned edge_shifts;
  int          drop_link = -1;     // a follower's next segment is lost
  int unsigned drops;
  int unsigned dropped_total;
  bit          own_edges;          // each segment moves to an edge of its own window's T
  kd_expected  lose[$];            // windows whose segment is lost
  kd_expected  send_early[$];      // windows whose segment comes exactly the old T early
  int unsigned moved_at[int];      // segments moved, by the T of their window
  kd_expected  moved_windows[$];   // the latest moved segments and their windows
  kd_upstream  moved_items[$];
  bit          changing;           // a commit of RX_TOLERANCE is on its way
  bit [31:0]   settled_by;         // and every window seen before this may carry the older value
  int unsigned smaller;            // the smaller of the two values
  int unsigned moved_mixed[int];   // of those, sent while a window of another T was listed
  kd_upstream  unsent_items[$];    // moved segments not yet sent, and the T of their windows
  int unsigned unsent_tolerance[$];

  function new(kd_env env);
    super.new(env);
    watchdog_cycles = 20_000_000;
    if ($value$plusargs("SPACING_LINKS=%d", second_links))
      second_links = (second_links > `KD_NLINK - 2) ? `KD_NLINK - 2 : (second_links < first_links) ? first_links : second_links;
    onu_params = '{guard: 1, report: 2, laser_on: 2, laser_off: 1, sync: 2};
  endfunction

  // LINKS
  task automatic add_links(int from, int to);
    for (int i = from; i < to; i++) begin
      kd_source source = new(rand_stream(test_seed, 1000 + i), KD_SRC_SILENT);
      env.onus[0].add_link(i, 15'h100 + i, source);
      sw.write_link(i, link_entry(i, 0));
    end
  endtask

  task automatic bring_up_links();
    kd_onu_entry_t neighbour = onu_params;
    neighbour.sync = 1;
    set_timing(200, 700, 128, 64);
    sw.set_param(`KD_GP_GMAX, 400);
    sw.set_param(`KD_GP_MISS_TMO, 300);
    if (framed_build) begin
      sw.set_param(`KD_GP_FRAME_LEN, `KD_FRAME_LEN_MIN);
      sw.set_param(`KD_GP_MAP_LEAD, 900);
    end
    void'(env.onu(0, 400, onu_params));
    void'(env.onu(1, 409, neighbour));
    sw.write_onu(0, onu_params);
    sw.write_onu(1, neighbour);
    foreach (neighbour_links[k]) begin
      kd_source source = new(rand_stream(test_seed, 1000 + neighbour_links[k]), KD_SRC_SILENT);
      env.onus[1].add_link(neighbour_links[k], 15'h100 + neighbour_links[k], source);
      sw.write_link(neighbour_links[k], link_entry(neighbour_links[k], 1));
    end
    add_links(0, first_links);
    // the frame timer starts with the frame length of the test
    if (framed_build) begin
      commit_ok();
      enable();
    end else begin
      enable();
      commit_ok();
    end
    wait_active(first_links + neighbour_links.size(), 4_000_000);
  endtask

  // SEGMENT EDGES
  // Every new segment moves to an edge of its tolerance, early or late at
  // random, and goes back into the queue in receive order.
  function kd_expected window_of(kd_upstream item);
    foreach (env.scoreboard.bmon.list[i]) begin
      kd_expected x = env.scoreboard.bmon.list[i];
      if (x.kind != `KD_GT_DISC && !x.matched && x.link == item.record[`KD_B_LINK] && x.s == item.arrival) return x;
    end
    return null;
  endfunction

  function bit mixed_list(int unsigned tolerance);
    foreach (env.scoreboard.bmon.list[i])
      if (env.scoreboard.bmon.list[i].tol != tolerance) return 1;
    return 0;
  endfunction

  // A segment has been sent once it has left the receiver queue.
  function void note_sent();
    for (int i = 0; i < unsent_items.size(); i++) begin
      bit queued = 0;
      foreach (env.mac.bursts[j]) if (env.mac.bursts[j] == unsent_items[i]) queued = 1;
      if (queued) continue;
      if (mixed_list(unsent_tolerance[i])) moved_mixed[unsent_tolerance[i]]++;
      unsent_items.delete(i);
      unsent_tolerance.delete(i);
      i--;
    end
  endfunction

  task automatic shift_segments();
    kd_rand rng = rand_stream(test_seed, 77);
    forever begin
      kd_upstream moved[$];
      kd_expected windows[$];
      @(negedge env.tb.clk);
      note_sent();
      if (!shifting) continue;
      for (int i = 0; i < env.mac.bursts.size(); i++) begin
        kd_upstream item = env.mac.bursts[i];
        if (item.injected || item.record[`KD_B_TYPE] != `KD_BT_BURST) continue;
        env.mac.bursts.delete(i);
        i--;
        if (drop_link >= 0 && item.record[`KD_B_LINK] == drop_link && item.record[`KD_B_CONT]) begin
          drop_link = -1;
          drops++;
          continue;
        end
        moved.push_back(item);
        windows.push_back(window_of(item));
      end
      foreach (moved[k]) begin
        int limit = shift_edge;
        int shift;
        if (own_edges && windows[k] != null) begin
          // T is uncertain for a window seen around a landing, so its segment keeps to the smaller value
          limit = (changing || tdiff(env.tb.now, settled_by) < 0) ? int'(umin(windows[k].tol, smaller)) : windows[k].tol;
          moved_at[windows[k].tol]++;
          unsent_items.push_back(moved[k]);
          unsent_tolerance.push_back(windows[k].tol);
        end
        shift = (limit > 0) ? limit - int'(rng.range(0, 2)) : 0;
        if (limit > 0 && shift == limit) edge_shifts++;
        if (rng.chance(500)) shift = -shift;
        moved[k].arrival += shift;
        moved[k].burst_end += shift;
        moved[k].record[`KD_B_START] = moved[k].arrival;
        moved[k].record[`KD_B_END] = moved[k].burst_end;
        moved[k].injected = 1;
        shifted++;
        env.mac.push_burst(moved[k]);
        if (windows[k] != null) begin
          moved_windows.push_back(windows[k]);
          moved_items.push_back(moved[k]);
          if (moved_windows.size() > 256) begin
            void'(moved_windows.pop_front());
            void'(moved_items.pop_front());
          end
        end
      end
    end
  endtask

  // Picks a follower of ONU 0 whose next segment is lost, deep in its bundle
  // when the last one showed one.
  function int pick_follower();
    kd_expected list[$] = env.scoreboard.bmon.list;
    int run = 0;
    int pick = -1;
    foreach (list[i]) begin
      if (list[i].kind != `KD_GT_GATE || list[i].onu != 0) begin
        run = 0;
        continue;
      end
      run = list[i].bundle ? run + 1 : 0;
      if (run >= 3 && list[i].link != pick) pick = list[i].link;
    end
    return pick;
  endfunction

  // COUNTERS
  task automatic check_quiet(string label, int unsigned ok_from, int unsigned sent_from, int unsigned miss_from);
    int indices[$] = '{`KD_C_BURST_OK, `KD_C_BURST_MISS, `KD_C_BURST_EARLY, `KD_C_BURST_LATE, `KD_C_ROGUE,
                       `KD_C_OVERLAP, `KD_C_MISS_QUAR};
    bit [127:0] blocked;
    bit [31:0] status;
    bit [31:0] ok;
    bit [31:0] missed;
    env.mac.burst_hold = 1;
    env.clocks(30);
    foreach (indices[i]) expect_counter(indices[i], model.count[indices[i]], label);
    read_counter(`KD_C_BURST_OK, ok);
    read_counter(`KD_C_BURST_MISS, missed);
    if (ok - ok_from != env.mac.segments_sent - sent_from)
      tb_error($sformatf("%s: %0d BURST_OK for %0d segments, all on time", label, ok - ok_from,
                         env.mac.segments_sent - sent_from));
    if (missed - miss_from != dropped_total)
      tb_error($sformatf("%s: %0d BURST_MISS for %0d lost segments", label, missed - miss_from, dropped_total));
    read_blocked(blocked);
    if (blocked != 0) tb_error($sformatf("%s: ONU_BLOCKED reads 0x%032x", label, blocked));
    sw.read(`KD_A_IRQ_STATUS, status);
    if (status[`KD_IRQ_ROGUE] || sw.irq_seen[`KD_IRQ_ROGUE] != 0) tb_error($sformatf("%s: IRQ_STATUS.ROGUE raised", label));
    env.mac.burst_hold = 0;
  endtask

  // ROUNDS
  // Each round moves every segment to an edge, and every other round loses
  // one follower's segment. The round ends once the lost window has retired.
  task automatic run_rounds(string label);
    bit [31:0] ok_from;
    bit [31:0] miss_from;
    int unsigned sent_from;
    int unsigned leaders_from = model.spacing_leaders;
    int unsigned starts_from = model.spacing_starts;
    int unsigned parts_from = model.spacing_parts;
    env.mac.burst_hold = 1;
    env.clocks(30);
    read_counter(`KD_C_BURST_OK, ok_from);
    read_counter(`KD_C_BURST_MISS, miss_from);
    sent_from = env.mac.segments_sent;
    dropped_total = 0;
    shifted = 0;
    edge_shifts = 0;
    env.mac.burst_hold = 0;
    shifting = 1;
    for (int round = 0; round < rounds && !test_done; round++) begin
      int link = -1;
      int unsigned drops_from = drops;
      if (round % 2 == 1) begin
        link = pick_follower();
        drop_link = link;
      end
      env.clocks(round_tq * 16 / 3);
      if (link >= 0) begin
        bit [31:0] settle = env.tb.now + model.gp(`KD_GP_MISS_TMO) + 2_000;
        while (drops == drops_from && tdiff(env.tb.now, settle) < 0) env.clocks(50);
        if (drops == drops_from) tb_error($sformatf("%s round %0d: no segment of link %0d was lost", label, round, link));
        drop_link = -1;
        dropped_total += drops - drops_from;
        settle = env.tb.now + model.gp(`KD_GP_MISS_TMO) + 1_000;
        while (tdiff(env.tb.now, settle) < 0) env.clocks(50);
      end
      check_quiet($sformatf("%s round %0d", label, round), ok_from, sent_from, miss_from);
      if (link >= 0) expect_link_state(link, `KD_ST_ACTIVE, $sformatf("%s round %0d", label, round));
    end
    shifting = 0;
    tb_info($sformatf("%s: %0d segments moved, %0d to the very edge, %0d lost, %0d candidates made leaders, %0d starts and %0d later parts set by the bound",
                      label, shifted, edge_shifts, dropped_total, model.spacing_leaders - leaders_from,
                      model.spacing_starts - starts_from, model.spacing_parts - parts_from));
    if (model.spacing_leaders == leaders_from) tb_error($sformatf("%s: the bound never ended a bundle", label));
    if (dropped_total == 0) tb_error($sformatf("%s: no follower's segment was lost", label));
  endtask

  task automatic body();
    bring_up_links();
    fork
      shift_segments();
    join_none
    env.clocks(5_000);
    run_rounds($sformatf("%0d links on ONU 0", first_links));

    // more idle links join ONU 0
    add_links(first_links, second_links);
    commit_ok();
    wait_active(second_links + neighbour_links.size(), 40_000_000);
    env.clocks(5_000);
    run_rounds($sformatf("%0d links on ONU 0", second_links));
    for (int i = 0; i < second_links; i++)
      if (model.state[i] != `KD_ST_ACTIVE) tb_error($sformatf("link %0d in state %0d", i, model.state[i]));
    foreach (neighbour_links[k])
      if (model.state[neighbour_links[k]] != `KD_ST_ACTIVE)
        tb_error($sformatf("link %0d in state %0d", neighbour_links[k], model.state[neighbour_links[k]]));
  endtask
endclass

// RX_TOLERANCE RAISED AND LOWERED UNDER TRAFFIC
// Each segment moves to an edge of the T of its own window, so after a
// commit the windows placed before it are met at the old value and those
// placed after it at the new one, both kinds in the list at once. Around the
// raise, an old window is lost where the window eight places after it starts
// within the new value of its end, and that later window's segment comes
// exactly the old value early. Judged with the new value, the lost window
// would stay the cursor and hide the later one.
class kd_test_bmon_spacing_raise extends kd_test_bmon_spacing;
  int unsigned raised = 12;
  int unsigned hazards_most = 2;

  function new(kd_env env);
    super.new(env);
  endfunction

  // Takes the queued segment of window x off the receiver queue, or returns null.
  function kd_upstream take_queued(kd_expected x);
    foreach (moved_windows[i])
      if (moved_windows[i] == x)
        foreach (env.mac.bursts[j])
          if (env.mac.bursts[j] == moved_items[i]) begin
            env.mac.bursts.delete(j);
            return moved_items[i];
          end
    return null;
  endfunction

  // Unmatched old windows a little ahead, each with an old window eight
  // places later that starts within reach of it under the wider value
  // A window seen around the landing carries the value active when it was
  // seen, which may be the newer one. Such a pair is still a pair of old
  // windows, because the spacing rule keeps every other mix of values apart.
  function int pick_hazards(int unsigned old_value, int unsigned new_value);
    kd_bmon_model bmon = env.scoreboard.bmon;
    int unsigned wide = 32'(umax(old_value, new_value));
    int links_used[$];
    for (int i = 0; i + 8 < bmon.list.size() && lose.size() < hazards_most; i++) begin
      kd_expected x = bmon.list[i];
      kd_expected y = bmon.list[i + 8];
      kd_upstream lost;
      kd_upstream early;
      if (x.kind != `KD_GT_GATE || y.kind != `KD_GT_GATE || x.matched || y.matched) continue;
      if (tdiff(x.s, env.tb.now + 40) < 0 || x.link == y.link) continue;
      if (x.tol != old_value || y.tol != old_value) continue;
      if (tdiff(y.s - old_value, x.e + wide) > 0) continue;
      if (x.link inside {links_used} || y.link inside {links_used}) continue;
      lost = take_queued(x);
      if (lost == null) continue;
      foreach (unsent_items[j])
        if (unsent_items[j] == lost) begin
          unsent_items.delete(j);
          unsent_tolerance.delete(j);
          break;
        end
      early = take_queued(y);
      if (early == null) begin
        env.mac.push_burst(lost);
        continue;
      end
      drops++;
      early.burst_end = early.burst_end - early.arrival + y.s - old_value;
      early.arrival = y.s - old_value;
      early.record[`KD_B_START] = early.arrival;
      early.record[`KD_B_END] = early.burst_end;
      env.mac.push_burst(early);
      lose.push_back(x);
      send_early.push_back(y);
      links_used.push_back(x.link);
      links_used.push_back(y.link);
      tb_info($sformatf("link %0d loses [%0d, %0d), link %0d sends [%0d, %0d) %0d TQ early", x.link, x.s, x.e, y.link,
                        y.s, y.e, old_value));
      i += 8;
    end
    return lose.size();
  endfunction

  // A commit moves RX_TOLERANCE to value while every segment keeps to its
  // own window's T. The phase ends once the windows of the old value have
  // retired, and every segment must then have been on time.
  task automatic change_tolerance(int unsigned value, bit hazards);
    int unsigned old_value = model.gp(`KD_GP_RX_TOL);
    string label = $sformatf("RX_TOLERANCE %0d to %0d", old_value, value);
    bit [31:0] ok_from;
    bit [31:0] miss_from;
    int unsigned sent_from;
    int unsigned drops_from;
    bit [31:0] retired_by = env.tb.now;
    bit old_left;

    env.mac.burst_hold = 1;
    env.clocks(30);
    read_counter(`KD_C_BURST_OK, ok_from);
    read_counter(`KD_C_BURST_MISS, miss_from);
    sent_from = env.mac.segments_sent;
    dropped_total = 0;
    drops_from = drops;
    moved_at.delete();
    moved_mixed.delete();
    unsent_items.delete();
    unsent_tolerance.delete();
    lose.delete();
    send_early.delete();
    own_edges = 1;
    shifting = 1;
    env.mac.burst_hold = 0;
    env.clocks(2_000);

    smaller = 32'(umin(old_value, value));
    changing = 1;
    sw.set_param(`KD_GP_RX_TOL, value);
    commit_ok();
    changing = 0;
    // a request accepted before the landing can be seen after it
    settled_by = env.tb.now + model.gp(`KD_GP_GATE_LEAD) + 200;
    if (hazards && pick_hazards(old_value, value) == 0)
      tb_error($sformatf("%s: no lost window could hide a later one", label));

    // every window of the old value retires
    do begin
      old_left = 0;
      foreach (env.scoreboard.bmon.list[i])
        if (env.scoreboard.bmon.list[i].tol == old_value) begin
          old_left = 1;
          retired_by = env.scoreboard.bmon.list[i].e + model.gp(`KD_GP_MISS_TMO) + 200;
        end
      env.clocks(50);
    end while (old_left && !test_done);
    while (tdiff(env.tb.now, retired_by) < 0) env.clocks(50);

    dropped_total = drops - drops_from;
    if (dropped_total != lose.size())
      tb_error($sformatf("%s: %0d segments lost, %0d windows picked", label, dropped_total, lose.size()));
    check_quiet(label, ok_from, sent_from, miss_from);
    tb_info($sformatf("%s: %0d and %0d segments moved at T %0d and %0d, %0d and %0d of them beside a window of the other T, %0d lost, %0d windows of unsure T",
                      label, moved_at.exists(old_value) ? moved_at[old_value] : 0, moved_at.exists(value) ? moved_at[value] : 0,
                      old_value, value, moved_mixed.exists(old_value) ? moved_mixed[old_value] : 0,
                      moved_mixed.exists(value) ? moved_mixed[value] : 0, dropped_total, env.scoreboard.bmon.tolerance_unsure));
    if (!moved_mixed.exists(old_value) || !moved_mixed.exists(value))
      tb_error($sformatf("%s: no segment of one value was judged while windows of the other were listed", label));
    lose.delete();
    send_early.delete();
    own_edges = 0;
  endtask

  task automatic body();
    int unsigned reset_value;
    bring_up_links();
    reset_value = model.gp(`KD_GP_RX_TOL);
    fork
      shift_segments();
    join_none
    env.clocks(5_000);
    run_rounds($sformatf("RX_TOLERANCE %0d", reset_value));

    change_tolerance(raised, 1);
    shift_edge = raised;
    run_rounds($sformatf("RX_TOLERANCE raised to %0d", raised));

    change_tolerance(reset_value, 0);
    shifting = 0;
  endtask
endclass

// TEST SELECTION
function automatic kd_test_base create_test_spacing(string name, kd_env env);
  case (name)
    "bmon_spacing":       begin kd_test_bmon_spacing t = new(env); return t; end
    "bmon_spacing_raise": begin kd_test_bmon_spacing_raise t = new(env); return t; end
    default:              return null;
  endcase
endfunction
