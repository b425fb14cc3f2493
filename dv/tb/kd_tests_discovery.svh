// DISCOVERY, RANGING AND BURST MONITOR TEST BASE
// Adds registration FIFO checks and directed REGISTER_REQs to the recovery
// base.
class kd_test_disc_base extends kd_test_recovery;
  int unsigned seeker_entries;   // FIFO entries sent by discovering ONUs
  int unsigned injected_entries; // FIFO entries of the test's own REGISTER_REQs
  int unsigned injected_older;   // of those, taken by a window older than the last

  function new(kd_env env);
    super.new(env);
  endfunction

  function kd_upstream register_request(bit [47:0] mac, bit [31:0] stamp, bit [31:0] receive);
    kd_upstream item = new();
    item.record = 0;
    item.record[`KD_R_TYPE] = `KD_RT_REG_REQ;
    item.record[`KD_R_MAC] = mac;
    item.record[`KD_R_TSTAMP] = stamp;
    item.record[`KD_R_RXTIME] = receive;
    item.injected = 1;
    return item;
  endfunction

  function kd_upstream register_ack(int link, int llid, bit [31:0] receive, bit [31:0] rtt);
    kd_upstream item = new();
    item.record = 0;
    item.record[`KD_R_TYPE] = `KD_RT_REG_ACK;
    item.record[`KD_R_LINK] = 8'(link);
    item.record[`KD_R_LLID] = 15'(llid);
    item.record[`KD_R_TSTAMP] = receive - rtt;
    item.record[`KD_R_RXTIME] = receive;
    item.injected = 1;
    return item;
  endfunction

  // Brings up count links, per_onu on each ONU, with traffic off, and
  // leaves the ranging bounds around their true RTTs.
  task automatic bring_up(int count, int per_onu, int unsigned rtt_min, int unsigned rtt_max,
                          longint unsigned limit, int unsigned lead = 128, int unsigned margin = 64);
    links = count;
    set_timing(rtt_min, rtt_max, lead, margin);
    sw.set_param(`KD_GP_GMAX, gmax);
    setup_links(count, per_onu, rtt_low, rtt_high, KD_SRC_SILENT);
    // stalls stay shorter than the margin, so no GATE is cancelled
    if (margin >= 64) env.sink.stall_permille = 4;
    enable();
    commit_ok();
    wait_active(count, limit);
  endtask

  function void traffic(kd_source_mode_e mode, int unsigned drift);
    foreach (env.onus[o])
      if (env.onus[o] != null) begin
        env.onus[o].drift_permille = drift;
        foreach (env.onus[o].sources[l]) env.onus[o].sources[l].mode = mode;
      end
  endfunction

  // Sends one REGISTER_REQ with every other upstream record held, and
  // compares the counters it can move with the model.
  task automatic judge_request(kd_upstream item, string label, output int verdict);
    int unsigned window = model.count[`KD_C_DROP_WINDOW];
    int unsigned malf = model.count[`KD_C_DROP_MALF];
    int unsigned fifo = model.regf.size();
    int unsigned older = model.disc_older;
    env.mac.hold = 1;
    env.clocks(24);
    env.mac.raw.push_back(item);
    while (env.mac.raw.size() > 0) env.clocks(2);
    env.clocks(24);
    expect_counter(`KD_C_REG_REQ, model.count[`KD_C_REG_REQ], label);
    expect_counter(`KD_C_DROP_WINDOW, model.count[`KD_C_DROP_WINDOW], label);
    expect_counter(`KD_C_DROP_MALF, model.count[`KD_C_DROP_MALF], label);
    env.mac.hold = 0;
    if (model.count[`KD_C_DROP_MALF] != malf) verdict = `KD_C_DROP_MALF;
    else if (model.count[`KD_C_DROP_WINDOW] != window) verdict = `KD_C_DROP_WINDOW;
    else verdict = (model.regf.size() > fifo) ? 0 : -1;
    if (verdict == 0) injected_entries++;
    injected_older += model.disc_older - older;
  endtask

  // A REGISTER_REQ outside every open window and a REPORT of an awaiting link
  // outside its own window, gap clocks apart in either order, or on
  // consecutive clocks for a negative gap. Both count DROP_WINDOW, which the
  // intake and the REGISTER_REQ check share.
  task automatic judge_drop_pair(int link, int gap, bit report_first, bit [47:0] mac, string label);
    kd_upstream request;
    kd_upstream report = new();
    int unsigned window = model.count[`KD_C_DROP_WINDOW];
    bit [31:0] receive = model.window_s[link] - model.gp(`KD_GP_RX_TOL) - 50;
    report.record = 0;
    report.record[`KD_R_TYPE] = `KD_RT_REPORT;
    report.record[`KD_R_LINK] = 8'(link);
    report.record[`KD_R_LLID] = 15'h100 + 15'(link);
    report.record[`KD_R_TSTAMP] = receive - model.rtt[link];
    report.record[`KD_R_RXTIME] = receive;
    report.injected = 1;
    request = register_request(mac, env.tb.now - 200_000, env.tb.now - 199_000);
    env.mac.hold = 1;
    env.clocks(24);
    env.mac.raw.push_back(report_first ? report : request);
    if (gap >= 0) begin
      while (env.mac.raw.size() > 0) env.clocks(1);
      env.clocks(gap);
    end
    env.mac.raw.push_back(report_first ? request : report);
    while (env.mac.raw.size() > 0) env.clocks(1);
    env.clocks(24);
    if (model.count[`KD_C_DROP_WINDOW] != window + 2)
      tb_error($sformatf("%s: the model counts %0d DROP_WINDOW, expected 2", label, model.count[`KD_C_DROP_WINDOW] - window));
    expect_counter(`KD_C_DROP_WINDOW, model.count[`KD_C_DROP_WINDOW], label);
    expect_counter(`KD_C_REG_REQ, model.count[`KD_C_REG_REQ], label);
    env.mac.hold = 0;
  endtask

  // Pops what the FIFO holds and compares every entry with the model's.
  task automatic drain_regf(string label);
    bit [31:0] count;
    sw.read(`KD_A_REGF_STATUS, count);
    if (count[4:0] > model.regf.size())
      tb_error($sformatf("%s: REGF_STATUS reads %0d, model holds %0d", label, count[4:0], model.regf.size()));
    repeat (count[4:0]) begin
      bit [31:0] data[3];
      bit [127:0] record;
      bit [31:0] measured;
      bit [15:0] rtt;
      for (int w = 0; w < 3; w++) sw.read(`KD_A_REGF_DATA0 + 12'(4 * w), data[w]);
      if (model.regf.size() == 0) begin
        tb_error($sformatf("%s: FIFO entry %08x %08x %08x not expected", label, data[0], data[1], data[2]));
        continue;
      end
      record = model.regf.pop_front();
      measured = record[`KD_R_RXTIME] - record[`KD_R_TSTAMP];
      rtt = (measured > 32'hffff) ? 16'hffff : measured[15:0];
      if (data[0] != record[95:64] || data[1] != {rtt, record[111:96]} || data[2] != record[`KD_R_RXTIME])
        tb_error($sformatf("%s: FIFO entry %08x %08x %08x, expected MAC %012x RTT %0d receive %0d", label, data[0],
                           data[1], data[2], record[`KD_R_MAC], rtt, record[`KD_R_RXTIME]));
      if (record[111:80] == 32'h0200_d15c) seeker_entries++;
    end
  endtask

  // LINK_STATUS and the RANGED event against the RTT the link must hold
  task automatic check_ranged(int link, int unsigned rtt);
    bit [31:0] words[4];
    bit [31:0] status;
    bit [31:0] dynamic;
    bit [31:0] word = event_word(`KD_EVC_RANGED, link);
    sw.read_link(link, 1, words, status, dynamic);
    if (status[2:0] != `KD_ST_ACTIVE || status[31:16] != rtt || !dynamic[31])
      tb_error($sformatf("link %0d: LINK_STATUS state %0d RTT %0d valid %0d, expected ACTIVE with RTT %0d", link,
                         status[2:0], status[31:16], dynamic[31], rtt));
    if (word == 0) tb_error($sformatf("no RANGED event for link %0d", link));
    else if (word[`KD_EV_INFO] != rtt)
      tb_error($sformatf("RANGED event of link %0d carries RTT %0d, expected %0d", link, word[`KD_EV_INFO], rtt));
  endtask

  // Ranging GATEs sent for the link, with keep_sent set
  function int unsigned ranging_gates(int link);
    int unsigned count = 0;
    foreach (env.scoreboard.sent[k])
      if (env.scoreboard.sent[k].kind == `KD_GT_RANGE && env.scoreboard.sent[k].link == link) count++;
    return count;
  endfunction

  task automatic wait_regf_empty(string label);
    int unsigned tries = 0;
    while (model.regf.size() > 0 && tries++ < 20) begin
      env.clocks(100);
      drain_regf(label);
    end
    if (model.regf.size() != 0) tb_error($sformatf("%s: %0d expected FIFO entries never read", label, model.regf.size()));
  endtask
endclass

// OVERLAPPING DISCOVERY WINDOWS
// The period is shorter than a polling cycle, so a window is placed while
// the REGISTER_REQs of the one before are still on their way. Discovering
// ONUs with RTTs up to 200 us answer every window, some collide, and every
// request they get through must reach the registration FIFO. REGISTER_REQs
// at the window edges, after a window has left the table and with a negative
// RTT are judged one at a time against the counters. The 256-link run
// divides every RTT and the spread by four and uses grants of 10 TQ.
class kd_test_disc_overlap extends kd_test_disc_base;
  localparam bit [47:0] SEEKER_MAC = 48'h0200_d15c_0000;
  localparam bit [47:0] PROBE_MAC = 48'h0200_ed9e_0000;
  int          per_onu = 1;
  int unsigned scale = 1;
  int unsigned period = 16_000;
  int unsigned windows = 12;
  int          seekers = 8;
  int          first_seeker;
  int unsigned mac_serial;
  int unsigned probes[int];      // verdict counts of the directed REGISTER_REQs

  function new(kd_env env, int count);
    super.new(env);
    links = count;
    model.track_regf = 1;
    sw.commit_polls = 200_000;
    scale = (count > 16) ? 4 : 1;
    // With 256 links a leader takes 14 TQ and 5 TQ of laser-off and guard,
    // and a follower 12 TQ. The bring-up polls each link only at its
    // retirement, so the windows go round the cycle in ranging order, and
    // that order outlives the bring-up because every window is placed at
    // SEI in REPORT order. Only links that happen to sit next to another
    // of their ONU are bundled (74 of 256 with seed 302, a cycle of
    // 4,346 TQ). A cycle without a discovery window thus lies between
    // 3,674 TQ (all bundled) and 4,864 TQ (none). A discovery window lands
    // behind a whole cycle of grants, so the cycle that holds it has not
    // closed when CYCLE_LAST is read after the last window, and the period
    // is kept below 3,674 TQ. It stays above the 3,239 TQ discovery window.
    period = (count > 16) ? 3_500 : 13_500;
    windows = 4;
    // covers the bring-up, and is set again from the discovery phase's worst case
    watchdog_cycles = 2_500_000;
    rtt_low = 20;
    rtt_high = 40;
    gmax = (count > 16) ? 10 : 100;
    per_onu = (count > 16) ? 3 : 1;
    onu_params = '{guard: 4, report: 2, laser_on: 1, laser_off: 1, sync: 1};
  endfunction

  // Longest time between two discovery GATEs: five periods, or the wait
  // for the oldest open window to leave when the table is full, and a few
  // hundred TQ for the timeline to take the request.
  function int unsigned gap_limit();
    return 5 * period + 500;
  endfunction

  function void arm(kd_onu onu);
    onu.discovering = 1;
    onu.mac_address = SEEKER_MAC + 48'(mac_serial++);
  endfunction

  task automatic probe(bit [31:0] receive, bit [31:0] stamp, string label);
    int verdict;
    judge_request(register_request(PROBE_MAC + 48'(mac_serial++), stamp, receive), label, verdict);
    probes[verdict]++;
  endtask

  // Both sources of DROP_WINDOW within a few clocks of each other, in
  // either order
  task automatic drop_pairs();
    for (int k = 0; k < 14 && !test_done; k++) begin
      int link = -1;
      for (int tries = 0; link < 0 && tries < 200; tries++) begin
        for (int i = 0; i < links && link < 0; i++)
          if (model.awaiting[i] && model.link_is_active(i) && tdiff(model.window_s[i], env.tb.now + 1000) > 0) link = i;
        if (link < 0) env.clocks(50);
      end
      if (link < 0) begin
        tb_error("no awaiting link with a window ahead for the DROP_WINDOW pairs");
        return;
      end
      // the REPORT leads by up to 8 clocks in the first ten, the REGISTER_REQ by up to 2 in the rest
      judge_drop_pair(link, (k < 10) ? k - 1 : k - 11, k < 10, PROBE_MAC + 48'(mac_serial++),
                      $sformatf("DROP_WINDOW pair %0d, link %0d", k, link));
    end
  endtask

  task automatic body();
    int unsigned from;
    int unsigned older_from;
    int unsigned gone_used = 0;
    bit [31:0] cycle_last;
    bit [31:0] cycle_max;
    bit [31:0] prev_s;
    bit [31:0] prev_e;
    bit have_prev = 0;
    int unsigned tolerance;
    bit [31:0] gap_max = 0;

    sw.set_param(`KD_GP_DISC_SPREAD, 200 / scale);
    // A ranging window waits behind a polling cycle of every link already
    // active. With 256 links their REPORTs are lost during the bring-up, so
    // each is polled again only when its window retires, which keeps the
    // timeline nearly empty.
    if (links > 16) begin
      env.mac.drop_permille = 1000;
      sw.set_param(`KD_GP_MISS_TMO, 4000);
    end
    bring_up(links, per_onu, 10, 60, 2_000_000, 32, 16);
    env.mac.drop_permille = 0;
    sw.set_param(`KD_GP_MISS_TMO, 1000);

    // Requests are at most five periods apart (the period and a collision
    // delay of up to four). The end phase waits out one more window, a
    // commit at a cycle boundary and the drain of the last windows.
    watchdog_cycles = env.tb.cycle + longint'(windows + 4) * gap_limit() * 16 / 3;

    // backlogged links keep each polling cycle longer than the period
    traffic(KD_SRC_BACKLOG, 0);
    env.clocks(2_000);

    // discovering ONUs take the ONU slots above the links
    first_seeker = (links + per_onu - 1) / per_onu;
    for (int k = 0; k < seekers; k++) begin
      // Three share one RTT and one random stream, so they pick the same
      // offset in the spread and their answers collide.
      int unsigned rtt = (k < 3) ? 6000 / scale : env.rng.range(200 / scale, 12_500 / scale);
      kd_onu onu = env.onu(first_seeker + k, rtt, '{guard: 8, report: 8, laser_on: 4, laser_off: 4, sync: 4});
      if (k < 3) onu.rng = rand_stream(test_seed, 90);
      arm(onu);
    end

    // RTTs up to 200 us, and a period shorter than a polling cycle
    sw.set_param(`KD_GP_RTT_MIN, 100 / scale);
    sw.set_param(`KD_GP_RTT_MAX, 12_600 / scale);
    sw.set_param(`KD_GP_DISC_PERIOD, period);
    commit_ok();
    tb_info($sformatf("discovery on at now %0d", env.tb.now));
    tolerance = model.gp(`KD_GP_RX_TOL);
    older_from = model.disc_older;

    for (int w = 0; w < windows && !test_done; w++) begin
      bit [31:0] s;
      bit [31:0] e;
      bit [31:0] due = env.tb.now + gap_limit();
      if (w > 0) due = env.scoreboard.disc_times[$] + gap_limit();
      if (model.disc_open_s.size() + 1 >= model.disc_open_depth) due = tmax(due, model.disc_open_leave[0] + gap_limit());
      from = env.scoreboard.disc_windows;
      while (env.scoreboard.disc_windows == from && tdiff(env.tb.now, due) <= 0) env.clocks(20);
      if (env.scoreboard.disc_windows == from) begin
        tb_error($sformatf("no discovery window by %0d, %0d TQ after the one before", due, gap_limit()));
        break;
      end
      if (w > 0) gap_max = tmax(gap_max, env.scoreboard.disc_times[$] - env.scoreboard.disc_times[$-1]);
      s = model.disc_s;
      e = model.disc_e;
      tb_info($sformatf("discovery window %0d [%0d, %0d) at now %0d, %0d REGISTER_REQs from ONUs so far", w, s, e,
                        env.tb.now, env.scoreboard.disc_requests));

      // the edges of the window before, which is still open
      if (have_prev) begin
        probe(prev_s - 1, prev_s - 301, "before the previous window");
        probe(prev_s, prev_s - 300, "previous window start");
        probe(prev_e + tolerance, prev_e + tolerance - 400, "previous window end");
        probe(prev_e + tolerance + 1, prev_e + tolerance - 399, "after the previous window");
      end
      probe(s - 1, s - 200, "before the new window");
      probe(s, s - 200, "new window start");
      probe(s + 100, s + 105, "receive time before the timestamp");

      // a window that has left the table
      if (model.disc_gone_s.size() > gone_used) begin
        int g = model.disc_gone_s.size() - 1;
        if (tdiff(env.tb.now, model.disc_gone_at[g]) > 30) begin
          bit [31:0] mid = model.disc_gone_s[g] + (model.disc_gone_e[g] - model.disc_gone_s[g]) / 2;
          probe(mid, mid - 500, "window that has left");
          gone_used = model.disc_gone_s.size();
        end
      end
      prev_s = s;
      prev_e = e;
      have_prev = 1;
      drain_regf("discovery");

      // A collision delays the next window by up to four periods, so the
      // three ONUs that share an RTT are moved apart once one has happened.
      if (env.scoreboard.disc_collisions > 0)
        for (int k = 0; k < 3; k++) begin
          env.onus[first_seeker + k].rtt = (2000 + 4000 * k) / scale;
          env.onus[first_seeker + k].rtt_nominal = (2000 + 4000 * k) / scale;
        end

      // registered ONUs come back as new ones
      for (int k = 0; k < seekers; k++)
        if (!env.onus[first_seeker + k].discovering && env.rng.chance(500)) arm(env.onus[first_seeker + k]);
    end

    // the end edges of the last window, then the shared DROP_WINDOW count
    probe(prev_e + tolerance, prev_e + tolerance - 400, "last window end");
    probe(prev_e + tolerance + 1, prev_e + tolerance - 399, "after the last window");
    drop_pairs();

    sw.read(`KD_A_CYCLE_LAST, cycle_last);
    sw.read(`KD_A_CYCLE_MAX, cycle_max);
    // Discovery goes off before the wait, because every period places a new
    // window whose end lies further ahead than the next request.
    foreach (env.onus[o]) if (env.onus[o] != null && o >= first_seeker) env.onus[o].discovering = 0;
    sw.set_param(`KD_GP_DISC_PERIOD, 0);
    commit_ok();
    while (tdiff(env.tb.now, model.disc_e + tolerance + 200) < 0) env.clocks(100);
    wait_regf_empty("after discovery");

    tb_info($sformatf("%0d links, period %0d TQ, polling cycle last %0d max %0d TQ, discovery GATEs %0d TQ apart at most",
                      links, period, cycle_last, cycle_max, gap_max));
    tb_info($sformatf("%0d discovery windows, %0d collisions, %0d REGISTER_REQs from ONUs, %0d taken by an older window",
                      env.scoreboard.disc_windows, env.scoreboard.disc_collisions, env.scoreboard.disc_requests,
                      model.disc_older - older_from - injected_older));
    tb_info($sformatf("directed REGISTER_REQs: %0d taken, %0d DROP_WINDOW, %0d DROP_MALF; at most %0d windows open",
                      probes.exists(0) ? probes[0] : 0, probes.exists(`KD_C_DROP_WINDOW) ? probes[`KD_C_DROP_WINDOW] : 0,
                      probes.exists(`KD_C_DROP_MALF) ? probes[`KD_C_DROP_MALF] : 0, model.disc_open_max));
    if (cycle_last <= period) tb_error($sformatf("polling cycle of %0d TQ is not longer than the period", cycle_last));
    if (seeker_entries != env.scoreboard.disc_requests)
      tb_error($sformatf("%0d REGISTER_REQs from ONUs, %0d in the FIFO", env.scoreboard.disc_requests, seeker_entries));
    if (env.scoreboard.disc_collisions == 0) tb_error("no discovery collision happened");
    if (model.disc_older - older_from == injected_older) tb_error("no REGISTER_REQ arrived after a later window was placed");
    if (!probes.exists(0) || !probes.exists(`KD_C_DROP_WINDOW) || !probes.exists(`KD_C_DROP_MALF))
      tb_error("the directed REGISTER_REQs missed an outcome");
    if (gone_used == 0) tb_error("no REGISTER_REQ was sent after its window left the table");
  endtask
endclass

// CLOSE WINDOWS IN THE BURST MONITOR
// Backlogged and silent links alternate on six ONUs with equal RTTs, so the
// windows of a cycle lie back to back, 0 to 2 TQ apart, and a silent link's
// window is one TQ long. In each round one silent link misses its window and
// the link after it sends its burst up to RX_TOLERANCE early or late. That
// burst is on time and the missed window retires with one miss.
class kd_test_bmon_close extends kd_test_disc_base;
  int unsigned rounds = 8;
  int unsigned outside_rounds;

  function new(kd_env env);
    super.new(env);
    links = 6;
    gmax = 500;
    watchdog_cycles = 4_000_000;
    onu_params = '{guard: 0, report: 1, laser_on: 0, laser_off: 0, sync: 0};
  endfunction

  // The last cycle's windows in GATE order.
  function void cycle_order(output int order[$]);
    order.delete();
    for (int i = 0; i < links; i++) begin
      int k = 0;
      while (k < order.size() && env.scoreboard.last_gate_clock[order[k]] < env.scoreboard.last_gate_clock[i]) k++;
      order.insert(k, i);
    end
  endfunction

  task automatic expect_quiet_counters(string label);
    int indices[$] = '{`KD_C_BURST_OK, `KD_C_BURST_MISS, `KD_C_BURST_EARLY, `KD_C_BURST_LATE, `KD_C_ROGUE,
                       `KD_C_OVERLAP, `KD_C_MISS_QUAR};
    env.mac.burst_hold = 1;
    env.clocks(30);
    foreach (indices[i]) expect_counter(indices[i], model.count[indices[i]], label);
    env.mac.burst_hold = 0;
  endtask

  task automatic body();
    int tolerance;
    bit [127:0] blocked;
    int shifts[$] = '{-8, -7, 8, -6, 0, -5, -8, 4};

    set_timing(200, 700, 128, 64);
    sw.set_param(`KD_GP_GMAX, gmax);
    sw.set_param(`KD_GP_MISS_TMO, 300);
    // guards of 0 to 2 TQ, one per ONU
    for (int o = 0; o < links; o++) begin
      kd_onu_entry_t p = onu_params;
      kd_onu onu;
      kd_source source = new(rand_stream(test_seed, 1000 + o), (o % 2) ? KD_SRC_SILENT : KD_SRC_BACKLOG);
      p.guard = 16'(o % 3);
      onu = env.onu(o, 400, p);
      onu.shift_injected = 1;
      sw.write_onu(o, p);
      onu.add_link(o, 15'h100 + o, source);
      sw.write_link(o, link_entry(o, o));
    end
    enable();
    commit_ok();
    wait_active(links, 1_000_000);
    env.clocks(10_000);
    tolerance = model.gp(`KD_GP_RX_TOL);

    for (int round = 0; round < rounds && !test_done; round++) begin
      int order[$];
      int x;
      int y;
      int p;
      int at;
      int unsigned ok_before;
      int unsigned miss_before = model.count[`KD_C_BURST_MISS];
      int unsigned outside_before = env.scoreboard.bmon.outside_pair;
      bit [31:0] e;
      int shift = shifts[round % shifts.size()] * tolerance / 8;

      // a silent link with neighbours on both sides in the last cycle
      cycle_order(order);
      at = -1;
      foreach (order[k]) if (order[k] % 2 == 1 && k > 0 && k < order.size() - 1 && at < 0) at = k;
      if (at < 0) begin
        env.clocks(5_000);
        continue;
      end
      p = order[at - 1];
      x = order[at];
      y = order[at + 1];

      // from y's GATE on, the next cycle brings p, x and y in that order
      begin
        int unsigned from = env.scoreboard.gates_per_link[y];
        while (env.scoreboard.gates_per_link[y] == from) env.clocks(1);
      end
      env.onus[x].mute_windows = 1;
      env.onus[y].tx_shift = shift;
      env.onus[y].shift_windows = 1;
      ok_before = model.count[`KD_C_BURST_OK];
      wait_gate_count(x, env.scoreboard.gates_per_link[x] + 1, 200_000);
      e = model.window_e[x];
      while (tdiff(env.tb.now, e + model.gp(`KD_GP_MISS_TMO) + 200) < 0) env.clocks(50);

      if (model.count[`KD_C_BURST_MISS] != miss_before + 1)
        tb_error($sformatf("round %0d: %0d misses counted, expected one", round, model.count[`KD_C_BURST_MISS] - miss_before));
      if (model.miss[y] != 0) tb_error($sformatf("round %0d: link %0d keeps miss count %0d", round, y, model.miss[y]));
      if (env.scoreboard.bmon.outside_pair != outside_before) outside_rounds++;
      expect_quiet_counters($sformatf("round %0d (links %0d %0d %0d, shift %0d)", round, p, x, y, shift));
      read_blocked(blocked);
      if (blocked != 0) tb_error($sformatf("round %0d: ONU_BLOCKED reads 0x%032x", round, blocked));
      env.clocks(3_000);
    end

    tb_info($sformatf("%0d rounds, %0d with the on-time window outside the two judged, %0d misses, %0d on time",
                      rounds, outside_rounds, model.count[`KD_C_BURST_MISS], model.count[`KD_C_BURST_OK]));
    if (outside_rounds == 0) tb_error("no round put the on-time window outside the two judged");
    if (model.count[`KD_C_ROGUE] != 0) tb_error("the model judged a rogue");
    for (int i = 0; i < links; i++) expect_link_state(i, `KD_ST_ACTIVE, "after the rounds");
  endtask
endclass

// MISS COUNT SATURATION
// With MISS_LIMIT at 255 the 8-bit miss count saturates before it can
// exceed the limit, so a link that misses 300 windows in a row stays ACTIVE.
// A commit then lowers the limit to 254, and the next miss quarantines the
// link with the saturated count in its MISS_QUAR event.
class kd_test_miss_saturation extends kd_test_disc_base;
  localparam int MUTED = 1;
  int unsigned misses = 300;

  function new(kd_env env);
    super.new(env);
    links = 2;
    gmax = 50;
    rtt_low = 20;
    rtt_high = 40;
    watchdog_cycles = 2_000_000;
    onu_params = '{guard: 4, report: 2, laser_on: 1, laser_off: 1, sync: 1};
  endfunction

  task automatic body();
    bit [31:0] word;
    int unsigned from;
    longint unsigned clock_from;

    // A short lead and time-out bring each window of the muted link sooner.
    sw.set_param(`KD_GP_MISS_LIMIT, 255);
    sw.set_param(`KD_GP_MISS_TMO, 8);
    bring_up(links, 1, 10, 60, 1_000_000, 16, 8);
    traffic(KD_SRC_ON_OFF, 0);
    env.clocks(2_000);

    // 300 windows in a row without a burst or a REPORT
    clock_from = env.tb.cycle;
    from = model.count[`KD_C_BURST_MISS];
    // the ONU stays muted through the commit, or one on-time burst would clear the count
    env.onus[MUTED].mute_windows = 100_000;
    wait_count(`KD_C_BURST_MISS, from + misses, 1_500_000, "muted link");
    env.clocks(500);
    tb_info($sformatf("%0d misses in %0d clocks, model miss count %0d", model.count[`KD_C_BURST_MISS] - from,
                      env.tb.cycle - clock_from, model.miss[MUTED]));
    if (model.miss[MUTED] != 255) tb_error($sformatf("model miss count %0d, expected 255", model.miss[MUTED]));
    expect_link_state(MUTED, `KD_ST_ACTIVE, "after 300 misses");
    expect_counter(`KD_C_MISS_QUAR, 0, "after 300 misses");
    expect_counter(`KD_C_BURST_MISS, model.count[`KD_C_BURST_MISS], "after 300 misses");
    if (model.miss[MUTED] != 255) tb_error($sformatf("model miss count %0d before the commit", model.miss[MUTED]));
    if (saw_event(`KD_EVC_MISS_QUAR, MUTED)) tb_error("MISS_QUAR event with MISS_LIMIT 255");

    // one more miss under a limit of 254
    sw.set_param(`KD_GP_MISS_LIMIT, 254);
    commit_ok();
    wait_count(`KD_C_MISS_QUAR, 1, 400_000, "limit 254");
    env.onus[MUTED].mute_windows = 0;
    wait_state(MUTED, `KD_ST_ACTIVE, 400_000, "reranging");
    env.clocks(3_000);
    word = event_word(`KD_EVC_MISS_QUAR, MUTED);
    if (word == 0) tb_error("no MISS_QUAR event");
    else if (word[`KD_EV_INFO] != 255) tb_error($sformatf("MISS_QUAR event carries miss count %0d, expected 255", word[`KD_EV_INFO]));
    expect_counter(`KD_C_MISS_QUAR, 1, "limit 254");
    wait_gates(MUTED, 3, 200_000);
    if (model.miss[MUTED] != 0) tb_error($sformatf("miss count %0d after reranging", model.miss[MUTED]));
  endtask
endclass

// FULL EXPECTED-WINDOW LIST
// 32 links with zero grants and a MISS_TIMEOUT of 10,000 TQ put far more
// than 512 windows within one time-out, so the timeline waits for
// retirements. Traffic must go on at the rate the list allows and return
// to its own pace once the time-out is short again.
class kd_test_bmon_list_full extends kd_test_disc_base;
  localparam int unsigned TIMEOUT = 10_000;

  function new(kd_env env);
    super.new(env);
    links = 32;
    rtt_low = 20;
    rtt_high = 40;
    gmax = 100;
    watchdog_cycles = 2_000_000;
    onu_params = '{guard: 4, report: 2, laser_on: 1, laser_off: 1, sync: 1};
    // a request held for a free entry keeps the start it was placed with and
    // can miss its deadline, which the model counts as a cancellation
    irq_allowed[`KD_IRQ_DEADLINE] = 1;
  endfunction

  function int unsigned gates_total();
    int unsigned sum = 0;
    for (int i = 0; i < links; i++) sum += env.scoreboard.gates_per_link[i];
    return sum;
  endfunction

  task automatic body();
    int unsigned from;
    int unsigned full_rate;
    int unsigned free_rate;
    bit [31:0] t0;

    bring_up(links, 1, 10, 60, 1_000_000, 32, 16);
    traffic(KD_SRC_SILENT, 0);
    env.clocks(2_000);

    // long time-out: the list fills and stays full
    sw.set_param(`KD_GP_MISS_TMO, TIMEOUT);
    commit_ok();
    t0 = env.tb.now;
    while (env.scoreboard.bmon.full_waits == 0 && tdiff(env.tb.now, t0) < 2 * TIMEOUT) env.clocks(200);
    if (env.scoreboard.bmon.full_waits == 0) tb_error("the expected-window list never filled");
    from = gates_total();
    t0 = env.tb.now;
    while (tdiff(env.tb.now, t0) < TIMEOUT) env.clocks(200);
    full_rate = gates_total() - from;
    tb_info($sformatf("list full: %0d windows held at most, %0d presented near full, %0d GATEs in %0d TQ",
                      env.scoreboard.bmon.list_max, env.scoreboard.bmon.full_waits, full_rate, TIMEOUT));
    // a window is held from its placement to E + MISS_TIMEOUT, a few hundred TQ more than the time-out
    if (full_rate < `KD_BMON_DEPTH * 9 / 10 || full_rate > `KD_BMON_DEPTH + 32)
      tb_error($sformatf("%0d GATEs in one time-out with the list full, expected just under %0d", full_rate,
                         `KD_BMON_DEPTH));
    for (int i = 0; i < links; i++) wait_gates(i, 1, 200_000);

    // short time-out: traffic runs at its own pace again
    sw.set_param(`KD_GP_MISS_TMO, 200);
    commit_ok();
    env.clocks(5_000);
    from = gates_total();
    t0 = env.tb.now;
    while (tdiff(env.tb.now, t0) < TIMEOUT / 2) env.clocks(200);
    free_rate = gates_total() - from;
    tb_info($sformatf("after the list drained: %0d GATEs in %0d TQ, %0d GATEs cancelled in all", free_rate,
                      TIMEOUT / 2, model.count[`KD_C_GATE_CANCEL]));
    if (free_rate <= full_rate * 3 / 4) tb_error("traffic did not speed up once the list drained");
    expect_counter(`KD_C_BURST_OK, model.count[`KD_C_BURST_OK], "after the full list");
    expect_counter(`KD_C_BURST_MISS, 0, "after the full list");
    expect_counter(`KD_C_ROGUE, 0, "after the full list");
  endtask
endclass

// COMMITS DURING RANGING
// Four links are ranged again and again (first ranging, retries after NACKs,
// time-outs and late REGISTER_ACKs, reranging after drift steps) while
// commits keep changing RTT_MIN, RTT_MAX, RX_TOLERANCE, MISS_TIMEOUT and the
// ranging ONUs' overheads. A drift step of 20 TQ passes DRIFT_LIMIT (16) and
// stays inside the laser-off and guard on both sides of the stepped burst.
// Every attempt must run on the values of its REGISTER. Commits go on with
// the expected-window list full. CTRL.ENABLE is dropped in the middle of an
// attempt that then times out, and a REGISTER_ACK sent before the next
// attempt can start must be ignored.
class kd_test_commit_in_ranging extends kd_test_disc_base;
  localparam int FIRST_RANGED = 16;
  localparam int RANGED = 4;
  localparam int unsigned DRIFT_STEP = 20;
  int unsigned true_rtt[RANGED] = '{450, 520, 600, 690};
  bit          stepped[RANGED];  // drift step taken, link not yet quarantined
  bit          commits_stop;
  bit          commits_done;
  int unsigned step_after[RANGED];
  int unsigned commit_round;
  int unsigned attempts_seen;
  int unsigned commits_landed;
  int unsigned commits_in_attempt;
  int unsigned early_acks;
  int unsigned disables;
  int unsigned drift_steps;
  int unsigned faults[string];

  function new(kd_env env);
    super.new(env);
    links = 16;
    gmax = 400;
    rtt_low = 100;
    rtt_high = 150;
    watchdog_cycles = 3_000_000;
    sw.commit_polls = 200_000;
    // 25 TQ of laser-off and guard behind every active link, so a ranged
    // burst that drifts DRIFT_STEP early cannot reach the burst before it
    onu_params = '{guard: 24, report: 2, laser_on: 1, laser_off: 1, sync: 1};
  endfunction

  // RTT_MAX steps through three values over every commit of the test and
  // the length overheads stay fixed, so two consecutive value sets never give
  // one ranging window length. While the list is kept full, MISS_TIMEOUT and
  // the ONU entries stay.
  task automatic next_rtt_max();
    sw.set_param(`KD_GP_RTT_MAX, 700 + 40 * (commit_round++ % 3));
  endtask

  task automatic commit_values(bit list_phase);
    kd_onu_entry_t o = '{guard: 32, report: 32, laser_on: 16, laser_off: 16, sync: 16};
    next_rtt_max();
    sw.set_param(`KD_GP_RTT_MIN, 200);
    sw.set_param(`KD_GP_RX_TOL, env.rng.chance(500) ? 8 : 40);
    if (!list_phase) begin
      sw.set_param(`KD_GP_MISS_TMO, env.rng.chance(500) ? 1000 : 400);
      o.laser_off = env.rng.chance(500) ? 16 : 8;
      o.guard = env.rng.chance(500) ? 32 : 16;
      for (int k = 0; k < RANGED; k++) sw.write_onu(FIRST_RANGED + k, o);
    end
    commit_ok();
    commits_landed++;
    if (model.range_link >= 0 && model.range_register_seen) commits_in_attempt++;
  endtask

  task automatic commit_loop(bit list_phase);
    commits_done = 0;
    while (!commits_stop && !test_done) begin
      commit_values(list_phase);
      env.clocks(env.rng.range(200, 4000));
    end
    commits_done = 1;
  endtask

  task automatic stop_commits();
    commits_stop = 1;
    while (!commits_done) env.clocks(10);
    commits_stop = 0;
  endtask

  // The hold pattern of the end of test keeps REPORTs and segments off the
  // ports while the model learns of the write.
  task automatic set_enable(bit value);
    env.mac.hold = 1;
    env.mac.burst_hold = 1;
    env.clocks(4);
    sw.write(`KD_A_CTRL, 32'(value));
    env.clocks(4);
    env.mac.hold = 0;
    env.mac.burst_hold = 0;
  endtask

  function kd_upstream early_ack(int link);
    kd_upstream item = new();
    item.record = 0;
    item.record[`KD_R_TYPE] = `KD_RT_REG_ACK;
    item.record[`KD_R_LINK] = 8'(link);
    item.record[`KD_R_LLID] = 15'h100 + 15'(link);
    item.record[`KD_R_TSTAMP] = env.tb.now;
    item.record[`KD_R_RXTIME] = env.tb.now + 500;
    return item;
  endfunction

  // Picks a fault for the attempt whose REGISTER has just been seen.
  task automatic fault_for_attempt(bit list_phase);
    int link = model.range_link;
    kd_onu onu = env.onus[link];
    // the faults take turns, so every one of them is met
    int pick = (attempts_seen++ % 6) * 10 + 5;
    string name = "none";
    onu.range_mute = 0;
    if (list_phase) begin
      faults[name]++;
      return;
    end
    if (pick < 10) begin
      onu.range_nacks = 1;
      name = "NACK";
    end else if (pick < 20) begin
      onu.range_mute = 1;
      name = "time-out";
    end else if (pick < 30) begin
      // A timestamp before the window's transmit interval makes the ACK no
      // answer to the window, so it is ignored and the attempt times out.
      onu.range_stamp_errors = 1;
      onu.range_stamp_error = 781 - onu.rtt + env.rng.range(0, 60);
      name = "early timestamp";
    end else if (pick < 40) begin
      // a REGISTER_ACK received after the window's end, inside or outside the tolerance
      onu.range_shift_acks = 1;
      onu.range_shift = int'(model.gp(`KD_GP_RTT_MAX)) + 48 - int'(onu.rtt) + int'(env.rng.range(0, 60));
      name = "late ACK";
    end else if (pick < 50 && disables < 3) begin
      onu.range_mute = 1;
      name = "enable low";
    end
    faults[name]++;
    if (name == "enable low") begin
      int unsigned timeouts = model.range_timeouts;
      longint unsigned waited = 0;
      disables++;
      while (!model.range_window_valid && model.range_link == link) env.clocks(5);
      env.clocks(env.rng.range(10, 400));
      set_enable(0);

      // The attempt times out while CTRL.ENABLE is 0, so no retry starts and
      // no ranging window can be placed until the write of 1. A REGISTER_ACK
      // sent in that gap must be ignored.
      while (model.range_timeouts == timeouts && model.range_link == link && waited < 100_000) begin
        env.clocks(5);
        waited += 5;
      end
      if (model.range_link == link && !model.range_window_valid) begin
        env.mac.raw.push_back(early_ack(link));
        early_acks++;
        while (env.mac.raw.size() > 0) env.clocks(2);
      end
      env.clocks(env.rng.range(500, 3000));
      set_enable(1);
    end
  endtask

  task automatic run_attempts(longint unsigned clocks_left, bit list_phase);
    longint unsigned stop_at = env.tb.cycle + clocks_left;
    int seen_link = -1;
    bit seen_register = 0;
    while (env.tb.cycle < stop_at && !test_done) begin
      env.clocks(2);
      if (model.range_link >= 0 && model.range_register_seen && !(seen_register && seen_link == model.range_link)) begin
        seen_link = model.range_link;
        seen_register = 1;
        fault_for_attempt(list_phase);
      end
      if (!model.range_register_seen) seen_register = 0;
      // An active ranged link that has been polled steps its RTT and is
      // quarantined. One step is open at a time, because a late burst
      // followed by an early one would close two gaps at once. While the
      // list is kept full the other ONUs have guards of 4 TQ, so only a late
      // step, which the ranged ONU's own guard covers, is taken there, and
      // only where the new RTT stays below every RTT_MAX.
      for (int k = 0; k < RANGED; k++) if (model.state[FIRST_RANGED + k] != `KD_ST_ACTIVE) stepped[k] = 0;
      if (stepped.sum() with (int'(item)) == 0)
        for (int k = 0; k < RANGED; k++) begin
          int link = FIRST_RANGED + k;
          kd_onu onu = env.onus[link];
          int unsigned next = (onu.rtt_nominal == true_rtt[k]) ? true_rtt[k] - DRIFT_STEP : true_rtt[k];
          if (list_phase) begin
            next = onu.rtt_nominal + DRIFT_STEP;
            if (onu.rtt_nominal > true_rtt[k] || next > 700) continue;
          end
          if (model.state[link] == `KD_ST_ACTIVE && env.scoreboard.gates_per_link[link] >= step_after[k] &&
              model.range_link < 0 && env.rng.chance(20)) begin
            onu.rtt_nominal = next;
            onu.rtt = next;
            step_after[k] = env.scoreboard.gates_per_link[link] + 3;
            stepped[k] = 1;
            drift_steps++;
            break;
          end
        end
    end
  endtask

  task automatic body();
    sw.set_param(`KD_GP_BUDGET, 8000);
    sw.set_param(`KD_GP_RETRIES, 3);
    sw.set_param(`KD_GP_BACKOFF, 5);
    bring_up(links, 1, 50, 250, 1_000_000);
    traffic(KD_SRC_ON_OFF, 100);

    // the ranged links are added first, and commits start with their ranging
    for (int k = 0; k < RANGED; k++) begin
      int link = FIRST_RANGED + k;
      kd_onu_entry_t o = '{guard: 32, report: 32, laser_on: 16, laser_off: 16, sync: 16};
      kd_source source = new(rand_stream(test_seed, 1000 + link), KD_SRC_ON_OFF);
      kd_onu onu = env.onu(link, true_rtt[k], o);
      sw.write_onu(link, o);
      onu.add_link(link, 15'h100 + link, source);
      sw.write_link(link, link_entry(link, link));
    end
    fork
      commit_loop(0);
    join_none
    run_attempts(200_000, 0);

    // long time-out and zero grants fill the expected-window list
    stop_commits();
    env.clocks(5_000);
    traffic(KD_SRC_SILENT, 0);
    foreach (env.onus[o]) if (env.onus[o] != null) env.onus[o].range_mute = 0;
    // Short windows and guards keep more than 512 windows within the
    // time-out. The ranged ONUs keep a guard that covers a late step, and
    // their models take the short overheads before the entries land.
    sw.set_param(`KD_GP_MISS_TMO, 12_000);
    begin
      kd_onu_entry_t o = onu_params;
      o.guard = 4;
      for (int k = 0; k < FIRST_RANGED; k++) sw.write_onu(k, o);
      for (int k = FIRST_RANGED; k < FIRST_RANGED + RANGED; k++) begin
        sw.write_onu(k, onu_params);
        env.onus[k].params = onu_params;
      end
    end
    commit_ok();
    // commits go on, so some land while a REGISTER or ranging request waits for the timeline
    fork
      commit_loop(1);
    join_none

    // Ranging attempts rarely leave a gap for a drift step, so the first
    // ranged link takes a late step now. Its reranging starts once its last
    // window has retired, with the list full.
    for (int waited = 0; (model.state[FIRST_RANGED] != `KD_ST_ACTIVE || model.range_link >= 0) && waited < 100_000;
         waited += 10)
      env.clocks(10);
    if (env.onus[FIRST_RANGED].rtt_nominal <= true_rtt[0]) begin
      env.onus[FIRST_RANGED].rtt_nominal += DRIFT_STEP;
      env.onus[FIRST_RANGED].rtt = env.onus[FIRST_RANGED].rtt_nominal;
      stepped[0] = 1;
      drift_steps++;
    end
    run_attempts(130_000, 1);
    stop_commits();
    next_rtt_max();
    sw.set_param(`KD_GP_MISS_TMO, 1000);
    commit_ok();
    begin
      longint unsigned waited = 0;
      while (model.range_link >= 0 && waited < 200_000) begin
        env.clocks(100);
        waited += 100;
      end
    end

    tb_info($sformatf("%0d commits, %0d within an attempt; %0d RANGE_OK, %0d RANGE_FAIL, %0d failed ACKs, %0d time-outs",
                      commits_landed, commits_in_attempt, model.count[`KD_C_RANGE_OK], model.count[`KD_C_RANGE_FAIL],
                      model.range_acks_failed, model.range_timeouts));
    tb_info($sformatf("%0d attempts with two candidate value sets, %0d drift steps, %0d early ACKs, %0d disables",
                      model.range_ambiguous, drift_steps, early_acks, disables));
    foreach (faults[name]) tb_info($sformatf("fault %s: %0d attempts", name, faults[name]));
    if (commits_in_attempt < 4) tb_error($sformatf("only %0d commits landed during an attempt", commits_in_attempt));
    if (model.range_acks_failed == 0 || model.range_timeouts == 0) tb_error("no failed ACK or no time-out");
    if (early_acks == 0) tb_error("no REGISTER_ACK was sent before its window could be placed");
    if (disables == 0) tb_error("CTRL.ENABLE never dropped during an attempt");
    if (model.range_link >= 0) tb_error($sformatf("link %0d still ranging at the end", model.range_link));
  endtask
endclass

// LINKS DISABLED WHILE WAITING FOR THE RANGING UNIT
// Commits that give an ACTIVE link a new ONU or a new LLID fail with cause
// REBIND and change nothing. Then link 4's ONU ignores its ranging GATEs, so
// its attempts keep the ranging unit busy while link 5, enabled with it,
// waits in RANGING and link 2 waits in QUARANTINED after a drift step. A
// commit disables both. Each drains at once, with DRAIN_DONE and a
// DEREGISTER, and neither gets a REGISTER. Link 4 is then answered and
// becomes ACTIVE.
class kd_test_disable_in_ranging extends kd_test_disc_base;
  localparam int SLOW = 4;
  localparam int WAITING = 5;
  localparam int DRIFTED = 2;

  function new(kd_env env);
    super.new(env);
    links = 4;
    gmax = 300;
    watchdog_cycles = 1_500_000;
    sw.commit_polls = 100_000;
  endfunction

  task automatic rebind(int link, kd_link_entry_t entry, string label);
    int cause;
    int unsigned errors = model.count[`KD_C_COMMIT_ERR];
    sw.write_link(link, entry);
    sw.commit(cause);
    if (cause != `KD_CE_REBIND) tb_error($sformatf("%s: commit cause %0d, expected REBIND", label, cause));
    expect_counter(`KD_C_COMMIT_ERR, errors + 1, label);
  endtask

  task automatic body();
    kd_link_entry_t entry;
    int unsigned epoch;
    int unsigned drains;
    int unsigned deregisters;

    sw.set_param(`KD_GP_RETRIES, 15);
    sw.set_param(`KD_GP_MISS_TMO, 2000);
    start_traffic();
    env.clocks(5_000);

    // REBIND
    epoch = model.epoch;
    entry = link_entry(1, 1);
    entry.onu = 7'(6);
    rebind(1, entry, "new ONU for an ACTIVE link");
    entry = link_entry(1, 1);
    entry.llid = 15'h1f0;
    rebind(1, entry, "new LLID for an ACTIVE link");
    if (model.epoch != epoch) tb_error("a failed commit moved the epoch");
    sw.write_link(1, link_entry(1, 1));
    commit_ok();
    expect_link_state(1, `KD_ST_ACTIVE, "after the failed commits");
    wait_gates(1, 2, 200_000);

    // SLOW is ranged first and keeps the ranging unit busy
    for (int k = 0; k < 2; k++) begin
      int link = (k == 0) ? SLOW : WAITING;
      kd_source source = new(rand_stream(test_seed, 1000 + link), KD_SRC_ON_OFF);
      kd_onu onu = env.onu(link, 350 + 50 * k, onu_params);
      sw.write_onu(link, onu_params);
      onu.add_link(link, 15'h100 + link, source);
      sw.write_link(link, link_entry(link, link));
    end
    env.onus[SLOW].range_mute = 1;
    commit_ok();
    for (int waited = 0; !(model.range_link == SLOW && model.range_register_seen) && waited < 100_000; waited += 20)
      env.clocks(20);
    if (model.range_link != SLOW) tb_error($sformatf("link %0d is ranged first", model.range_link));

    // a drift step past DRIFT_LIMIT and within the guard quarantines DRIFTED
    env.onus[DRIFTED].rtt_nominal -= 24;
    env.onus[DRIFTED].rtt = env.onus[DRIFTED].rtt_nominal;
    wait_state(DRIFTED, `KD_ST_QUARANTINED, 200_000, "drift step");
    // its last window retires and its RETIRE re-poll is served before the disable
    begin
      bit [31:0] settle = env.tb.now + model.gp(`KD_GP_MISS_TMO) + 3_000;
      while (tdiff(env.tb.now, settle) < 0) env.clocks(100);
    end
    expect_link_state(DRIFTED, `KD_ST_QUARANTINED, "before the disable");
    expect_link_state(WAITING, `KD_ST_RANGING, "before the disable");
    if (model.range_link != SLOW) tb_error($sformatf("link %0d is ranged before the disable", model.range_link));

    // disable both waiting links
    drains = model.count[`KD_C_DRAIN_DONE];
    deregisters = env.scoreboard.deregisters;
    sw.write_link(DRIFTED, link_entry(DRIFTED, DRIFTED, 0));
    sw.write_link(WAITING, link_entry(WAITING, WAITING, 0));
    commit_ok();
    if (model.range_link != SLOW) tb_error("the disabling commit landed after link 4's ranging ended");
    env.clocks(2_000);
    expect_link_state(DRIFTED, `KD_ST_FREE, "QUARANTINED link disabled");
    expect_link_state(WAITING, `KD_ST_FREE, "RANGING link disabled");
    expect_counter(`KD_C_DRAIN_DONE, drains + 2, "after the disable");
    if (env.scoreboard.deregisters != deregisters + 2)
      tb_error($sformatf("%0d DEREGISTER records after the disable, expected 2", env.scoreboard.deregisters - deregisters));

    // SLOW answers and is ranged
    env.onus[SLOW].range_mute = 0;
    wait_state(SLOW, `KD_ST_ACTIVE, 400_000, "ranging after the mute");
    wait_gates(SLOW, 3, 200_000);
    env.clocks(2_000);
    tb_info($sformatf("%0d failed commits, %0d drains, link %0d ranged after %0d time-outs", model.count[`KD_C_COMMIT_ERR],
                      model.count[`KD_C_DRAIN_DONE] - drains, SLOW, model.range_timeouts));
    if (!saw_event(`KD_EVC_DRAIN_DONE, DRIFTED) || !saw_event(`KD_EVC_DRAIN_DONE, WAITING))
      tb_error("a DRAIN_DONE event is missing");
    if (!saw_event(`KD_EVC_RANGED, SLOW)) tb_error("no RANGED event for link 4");
    for (int i = 0; i < links; i++) if (i != DRIFTED) expect_link_state(i, `KD_ST_ACTIVE, "at the end");
  endtask
endclass

// TIME LOADS AROUND A DISCOVERY PLACEMENT
// Loads that keep now are swept clock by clock across the moment the next
// discovery window falls due. After each load, REGISTER_REQs at the start
// and at the end of every discovery window sent close to the load are
// judged against the model, whose table holds only the windows sent after
// the load. Windows sent on both sides of a load must occur.
class kd_test_disc_place_at_load extends kd_test_disc_base;
  localparam int unsigned PERIOD = 1500;
  localparam bit [47:0] PROBE_MAC = 48'h0200_10ad_0000;
  int unsigned sweeps = 24;
  int unsigned mac_serial;
  int unsigned before_load;      // windows sent in the 300 clocks before a load
  int unsigned after_load;       // first windows sent after a load
  int unsigned verdicts[int];

  function new(kd_env env);
    super.new(env);
    links = 4;
    gmax = 100;
    rtt_low = 100;
    rtt_high = 300;
    model.track_regf = 1;
    watchdog_cycles = 1_500_000;
    onu_params = '{guard: 4, report: 2, laser_on: 1, laser_off: 1, sync: 1};
  endfunction

  task automatic wait_disc(int unsigned from, string label);
    bit [31:0] due = env.tb.now + 2 * PERIOD;
    while (env.scoreboard.disc_windows == from && tdiff(env.tb.now, due) < 0) env.clocks(2);
    if (env.scoreboard.disc_windows == from) tb_error($sformatf("%s: no discovery window within %0d TQ", label, 2 * PERIOD));
  endtask

  task automatic probe(bit [31:0] receive, string label);
    int verdict;
    judge_request(register_request(PROBE_MAC + 48'(mac_serial++), receive - 300, receive), label, verdict);
    verdicts[verdict]++;
  endtask

  task automatic body();
    kd_scoreboard sb = env.scoreboard;
    int unsigned tolerance;

    bring_up(links, 1, 50, 700, 1_000_000, 128, 32);
    traffic(KD_SRC_SILENT, 0);
    sb.keep_sent = 1;
    sw.set_param(`KD_GP_DISC_PERIOD, PERIOD);
    commit_ok();
    tolerance = model.gp(`KD_GP_RX_TOL);
    wait_disc(0, "first window");

    for (int j = 0; j < sweeps && !test_done; j++) begin
      int unsigned from = sb.disc_windows;
      bit [31:0] last = sb.disc_times[$];
      longint unsigned load_at;

      // the next request falls due PERIOD after the last one was taken
      while (tdiff(env.tb.now, last + PERIOD - 2) < 0) env.clocks(1);
      env.clocks(j);
      time_load(0, 1);
      load_at = sb.load_clock;
      wait_disc(sb.disc_windows, $sformatf("sweep %0d", j));
      env.clocks(20);

      // every discovery window sent from 300 clocks before the load on
      for (int k = sb.sent.size() - 1; k >= 0 && sb.sent[k].clock + 300 >= load_at; k--) begin
        kd_sent_window w = sb.sent[k];
        string side = (w.clock <= load_at) ? "before" : "after";
        if (w.kind != `KD_GT_DISC) continue;
        if (w.clock <= load_at) before_load++;
        else after_load++;
        probe(w.s, $sformatf("sweep %0d, start of a window sent %0d clocks %s the load", j,
                             (w.clock > load_at) ? w.clock - load_at : load_at - w.clock, side));
        probe(w.e + tolerance, $sformatf("sweep %0d, end of a window sent %s the load", j, side));
      end
      drain_regf($sformatf("sweep %0d", j));
    end
    wait_regf_empty("after the sweeps");

    tb_info($sformatf("%0d loads, %0d windows sent just before one, %0d after; REGISTER_REQs %0d taken, %0d DROP_WINDOW",
                      sweeps, before_load, after_load, verdicts.exists(0) ? verdicts[0] : 0,
                      verdicts.exists(`KD_C_DROP_WINDOW) ? verdicts[`KD_C_DROP_WINDOW] : 0));
    if (before_load == 0) tb_error("no discovery window was sent just before a load");
    if (after_load < sweeps) tb_error("a load was not followed by a discovery window");
    if (!verdicts.exists(0) || !verdicts.exists(`KD_C_DROP_WINDOW)) tb_error("the REGISTER_REQs missed an outcome");
    sw.set_param(`KD_GP_DISC_PERIOD, 0);
    commit_ok();
  endtask
endclass

// DROP_WINDOW FROM BOTH SOURCES, CLOCK BY CLOCK
// A REGISTER_REQ outside every open discovery window and a train of REPORTs
// outside their links' windows all count DROP_WINDOW. The intake strobes the
// counter every other clock for such a train, and the REGISTER_REQ's drop,
// which is owed for one clock, must fall between two of those strobes. The
// REPORTs follow the REGISTER_REQ, or the REGISTER_REQ the REPORTs, by 0 to
// SWEEP_GAPS clocks. Far RTTs keep a window ahead of every awaiting link.
class kd_test_disc_drop_sweep extends kd_test_disc_base;
  localparam bit [47:0] PROBE_MAC = 48'h0200_ed9e_1000;
  localparam int SWEEP_GAPS = 6;
  localparam int TRAIN = 6;

  function new(kd_env env);
    super.new(env);
    links = 12;
    rtt_low = 2000;
    rtt_high = 2400;
    gmax = 100;
    watchdog_cycles = 1_500_000;
    onu_params = '{guard: 4, report: 2, laser_on: 1, laser_off: 1, sync: 1};
  endfunction

  function kd_upstream early_report(int link);
    kd_upstream item = new();
    bit [31:0] receive = model.window_s[link] - model.gp(`KD_GP_RX_TOL) - 50;
    item.record = 0;
    item.record[`KD_R_TYPE] = `KD_RT_REPORT;
    item.record[`KD_R_LINK] = 8'(link);
    item.record[`KD_R_LLID] = 15'h100 + 15'(link);
    item.record[`KD_R_TSTAMP] = receive - model.rtt[link];
    item.record[`KD_R_RXTIME] = receive;
    item.injected = 1;
    return item;
  endfunction

  // Awaiting links whose windows lie far enough ahead for a REPORT train
  task automatic pick_links(output int picked[$]);
    for (int tries = 0; picked.size() < TRAIN && tries < 400; tries++) begin
      picked.delete();
      for (int i = 0; i < links && picked.size() < TRAIN; i++)
        if (model.awaiting[i] && model.link_is_active(i) && tdiff(model.window_s[i], env.tb.now + 500) > 0)
          picked.push_back(i);
      if (picked.size() < TRAIN) env.clocks(20);
    end
  endtask

  task automatic send_train(int gap, bit reports_first, bit [47:0] mac, string label);
    int picked[$];
    kd_upstream request = register_request(mac, env.tb.now - 200_000, env.tb.now - 199_000);
    int unsigned window = model.count[`KD_C_DROP_WINDOW];
    pick_links(picked);
    if (picked.size() < TRAIN) begin
      tb_error($sformatf("%s: fewer than %0d awaiting links with a window ahead", label, TRAIN));
      return;
    end
    env.mac.hold = 1;
    env.clocks(24);
    if (!reports_first) env.mac.raw.push_back(request);
    if (gap >= 0 && !reports_first) begin
      while (env.mac.raw.size() > 0) env.clocks(1);
      env.clocks(gap);
    end
    foreach (picked[k]) env.mac.raw.push_back(early_report(picked[k]));
    if (gap >= 0 && reports_first) begin
      while (env.mac.raw.size() > 0) env.clocks(1);
      env.clocks(gap);
    end
    if (reports_first) env.mac.raw.push_back(request);
    while (env.mac.raw.size() > 0) env.clocks(1);
    env.clocks(24);
    if (model.count[`KD_C_DROP_WINDOW] != window + TRAIN + 1)
      tb_error($sformatf("%s: the model counts %0d DROP_WINDOW, expected %0d", label,
                         model.count[`KD_C_DROP_WINDOW] - window, TRAIN + 1));
    expect_counter(`KD_C_DROP_WINDOW, model.count[`KD_C_DROP_WINDOW], label);
    expect_counter(`KD_C_REG_REQ, model.count[`KD_C_REG_REQ], label);
    env.mac.hold = 0;
  endtask

  task automatic body();
    int unsigned trains = 0;
    bit [31:0] drops_from;

    bring_up(links, 1, 1800, 2600, 1_000_000, 128, 64);
    traffic(KD_SRC_SILENT, 0);
    sw.set_param(`KD_GP_DISC_PERIOD, 20_000);
    commit_ok();
    env.clocks(2_000);
    read_counter(`KD_C_DROP_WINDOW, drops_from);

    for (int order = 0; order < 2 && !test_done; order++)
      for (int gap = -1; gap <= SWEEP_GAPS && !test_done; gap++) begin
        send_train(gap, order == 0, PROBE_MAC + 48'(trains),
                   $sformatf("%s first, gap %0d", order == 0 ? "REPORTs" : "REGISTER_REQ", gap));
        trains++;
      end

    tb_info($sformatf("%0d trains of one REGISTER_REQ and %0d REPORTs, %0d DROP_WINDOW counted", trains, TRAIN,
                      model.count[`KD_C_DROP_WINDOW] - drops_from));
    sw.set_param(`KD_GP_DISC_PERIOD, 0);
    commit_ok();
  endtask
endclass

// COMMITS AROUND A REGISTER RECORD
// REPORTs are held while a commit validates. Then a NACK ends the ranging
// link's attempt, and offset clocks later a REPORT that opens the next cycle
// lands the commit. The first trials step the offset one clock at a time
// across the next attempt's ONU word read, REGISTER record and ranging
// request. In the last ones the GATE queue is kept full by back-to-back
// stalls of the longest legal length with one ready clock between them, and
// the held REPORTs of the current cycle are let through first, so that the
// timeline takes one record every 129 clocks and the REGISTER record waits
// for it. Every commit changes the ranging link's overheads, RX_TOLERANCE,
// RTT_MIN and RTT_MAX.
class kd_test_commit_at_register extends kd_test_disc_base;
  localparam int RANGED = 40;
  int unsigned offsets[$] = '{6, 7, 8, 9, 10, 11, 12, 13, 14};
  int unsigned held_offsets[$] = '{8, 60};
  bit          holding;
  bit          landed;
  int unsigned commit_round;
  int unsigned early_landings;
  int unsigned short_fills;

  function new(kd_env env);
    super.new(env);
    links = 40;
    rtt_low = 100;
    rtt_high = 150;
    gmax = 100;
    watchdog_cycles = 3_000_000;
    sw.commit_polls = 200_000;
    onu_params = '{guard: 4, report: 2, laser_on: 1, laser_off: 1, sync: 1};
  endfunction

  // One ready clock after every stall, so tready is never low past the limit
  task automatic hold_gate_queue();
    while (holding) begin
      wait (env.sink.stall_left == 0);
      wait (env.sink.bus.tready == 1);
      if (holding) stall_gate(`KD_GATE_STALL_MAX);
    end
  endtask

  // Every commit steps RTT_MAX, so that the ranging window's length tells
  // the value sets of two consecutive commits apart.
  task automatic write_values();
    kd_onu_entry_t o = (commit_round % 2 == 0) ? '{guard: 16, report: 16, laser_on: 8, laser_off: 8, sync: 8} :
                                                 '{guard: 32, report: 32, laser_on: 16, laser_off: 16, sync: 16};
    sw.set_param(`KD_GP_RTT_MAX, 400 + 40 * (commit_round % 3));
    sw.set_param(`KD_GP_RTT_MIN, (commit_round % 2 == 0) ? 60 : 50);
    sw.set_param(`KD_GP_RX_TOL, (commit_round % 2 == 0) ? 12 : 8);
    sw.write_onu(RANGED, o);
    env.onus[RANGED].params = o;
    commit_round++;
  endtask

  task automatic commit_in_background();
    landed = 0;
    fork
      begin
        commit_ok();
        landed = 1;
      end
    join_none
  endtask

  // Stamped at the window's transmit start, so it answers the window and fails the attempt
  function kd_upstream nack();
    kd_upstream item = register_ack(RANGED, 'h100 + RANGED, env.tb.now, 100);
    item.record[`KD_R_TSTAMP] = model.range_s - model.range_values().rtt_min;
    item.record[`KD_R_FLAG_NACK] = 1;
    return item;
  endfunction

  function bit arrived(int link);
    int i = queued_report(link);
    return i >= 0 && tdiff(env.tb.now, env.mac.reports[i].arrival) >= 0;
  endfunction

  function int count_arrived(bit served);
    int count = 0;
    for (int i = 0; i < links; i++) if (model.served[i] == served && model.link_is_active(i) && arrived(i)) count++;
    return count;
  endfunction

  task automatic wait_window(string label);
    longint unsigned waited = 0;
    while (!(model.range_link == RANGED && model.range_window_valid) && waited < 400_000) begin
      if (model.state[RANGED] == `KD_ST_FREE) begin
        // ranging gave up, and the next commit starts it again
        write_values();
        commit_ok();
      end
      env.clocks(20);
      waited += 20;
    end
    if (waited >= 400_000) tb_error($sformatf("%s: no ranging window of link %0d", label, RANGED));
  endtask

  task automatic trial(int unsigned fill, int unsigned offset, bit answer);
    string label = $sformatf("fill %0d offset %0d", fill, offset);
    int cycle_from = model.cycle;
    int sent = 0;
    int boundary = -1;
    longint unsigned waited = 0;

    wait_window(label);
    while (model.cycle == cycle_from && waited < 50_000) begin
      env.clocks(2);
      waited += 2;
    end
    // REPORTs of the links not yet served arrive first, then the first one
    // of a served link, which would open the next cycle
    env.mac.hold = 1;
    waited = 0;
    while ((count_arrived(0) < fill || count_arrived(1) == 0) && waited < 30_000) begin
      env.clocks(20);
      waited += 20;
    end
    write_values();
    commit_in_background();
    env.clocks(1_500);
    if (landed) begin
      early_landings++;
      env.mac.hold = 0;
      return;
    end

    if (fill > 0) begin
      holding = 1;
      fork
        hold_gate_queue();
      join_none
    end
    for (int i = 0; i < links && sent < fill; i++)
      if (!model.served[i] && model.link_is_active(i) && arrived(i)) begin
        release_report(i);
        sent++;
      end
    if (sent < fill) short_fills++;
    while (env.mac.raw.size() > 0) env.clocks(1);
    if (fill > 0) env.clocks(150);

    env.onus[RANGED].range_mute = !answer;
    env.mac.raw.push_back(nack());
    env.clocks(offset);
    for (int i = 0; i < links && boundary < 0; i++)
      if (model.served[i] && model.link_is_active(i) && arrived(i)) boundary = i;
    if (boundary < 0) tb_error($sformatf("%s: no REPORT left to open a cycle", label));
    else release_report(boundary);

    waited = 0;
    while (!landed && waited < 40_000) begin
      env.clocks(10);
      waited += 10;
    end
    holding = 0;
    env.mac.hold = 0;
    if (!landed) tb_error($sformatf("%s: the commit never landed", label));
    tb_info($sformatf("%s: %0d REPORTs let through, boundary link %0d, attempt %0d of link %0d", label, sent,
                      boundary, model.range_attempts, RANGED));
  endtask

  task automatic body();
    sw.set_param(`KD_GP_RETRIES, 15);
    sw.set_param(`KD_GP_BACKOFF, 0);
    sw.set_param(`KD_GP_MISS_TMO, 6000);
    bring_up(links, 1, 50, 400, 2_000_000, 128, 64);
    env.sink.stall_permille = 0;
    traffic(KD_SRC_SILENT, 0);

    begin
      kd_onu_entry_t o = '{guard: 32, report: 32, laser_on: 16, laser_off: 16, sync: 16};
      kd_source source = new(rand_stream(test_seed, 1000 + RANGED), KD_SRC_SILENT);
      kd_onu onu = env.onu(RANGED, 300, o);
      sw.write_onu(RANGED, o);
      onu.add_link(RANGED, 15'h100 + RANGED, source);
      onu.range_mute = 1;
      sw.write_link(RANGED, link_entry(RANGED, RANGED));
    end
    write_values();
    commit_ok();

    foreach (offsets[k]) trial(0, offsets[k], 0);

    // GATE records wait in the full queue for some thousands of clocks, so
    // GATE_LEAD is raised. Every window already placed starts before the
    // commit lands, because the model places each one with the GATE_LEAD
    // active when it is checked.
    begin
      int boundary = -1;
      longint unsigned waited = 0;
      env.mac.hold = 1;
      env.clocks(100);
      while (env.scoreboard.waiting.size() > 0 && waited < 100_000) begin
        env.clocks(20);
        waited += 20;
      end
      sw.set_param(`KD_GP_GATE_LEAD, 2000);
      commit_in_background();
      env.clocks(1_500);
      for (int i = 0; i < links && boundary < 0; i++)
        if (model.served[i] && model.link_is_active(i) && arrived(i)) boundary = i;
      if (boundary < 0) tb_error("no REPORT left to open a cycle for the GATE_LEAD commit");
      else release_report(boundary);
      while (!landed && !test_done) env.clocks(10);
      env.mac.hold = 0;
    end
    foreach (held_offsets[k]) trial(links - 4, held_offsets[k], k == held_offsets.size() - 1);
    begin
      longint unsigned waited = 0;
      while (model.state[RANGED] != `KD_ST_ACTIVE && waited < 400_000) begin
        env.clocks(50);
        waited += 50;
      end
    end

    tb_info($sformatf("%0d commits, %0d landed before the REPORTs were let through, %0d trials short of REPORTs; %0d attempts with two value sets, %0d failed ACKs",
                      commit_round, early_landings, short_fills, model.range_ambiguous, model.range_acks_failed));
    if (model.state[RANGED] != `KD_ST_ACTIVE) tb_error($sformatf("link %0d not ranged after the last commit", RANGED));
    if (early_landings > offsets.size()) tb_error("most commits landed before the REPORTs were let through");
  endtask
endclass

// COMMIT BEHIND A PLACED DISCOVERY WINDOW
// No link is set up, so the intake stays idle and a commit lands as soon as
// it is validated. Just after a discovery window has been placed, a commit
// turns discovery off and raises RTT_MAX and GATE_LEAD. The polling build
// holds that window's GATE at the output for the longest stall, and the
// framed build keeps it in a map that leaves about MAP_LEAD later, so the
// window leaves after the model has taken the new values. It must still be
// judged with the values of its placement, and no window may follow it.
class kd_test_commit_behind_disc extends kd_test_recovery;
  localparam int unsigned PERIOD = 2000;
  localparam int unsigned LEAD = 10_000;
  localparam int unsigned RTT_MIN = 200;
  localparam int unsigned RTT_MAX = 700;
  localparam int unsigned SPREAD = 100;

  function new(kd_env env);
    super.new(env);
  endfunction

  task automatic set_values(bit [31:0] period, bit [31:0] rtt_max, bit [31:0] lead);
    sw.set_param(`KD_GP_DISC_PERIOD, period);
    sw.set_param(`KD_GP_RTT_MAX, rtt_max);
    sw.set_param(`KD_GP_GATE_LEAD, lead);
  endtask

  // Waits until DISC_OPEN exceeds count, and returns the now of the read
  // before the one that showed it.
  task automatic wait_opened(bit [31:0] count, output bit [31:0] asked);
    bit [31:0] value;
    bit [31:0] give_up = env.tb.now + 4 * PERIOD;
    do begin
      asked = env.tb.now;
      read_counter(`KD_C_DISC_OPEN, value);
      if (tdiff(env.tb.now, give_up) > 0) begin
        tb_error("no discovery window placed");
        break;
      end
    end while (value <= count);
  endtask

  task automatic body();
    bit framed = env.map_sink != null;
    int unsigned grant = RTT_MAX - RTT_MIN + model.gp(`KD_GP_DISC_OH) + SPREAD;
    int unsigned exercised = 0;
    int shift = 0;

    set_timing(RTT_MIN, RTT_MAX, LEAD, 64);
    sw.set_param(`KD_GP_DISC_SPREAD, SPREAD);
    // a long GATE_LEAD puts t + RTT inside an open frame
    sw.set_param(`KD_GP_MAP_LEAD, 1000);
    sw.set_param(`KD_GP_FRAME_LEN, 8192);
    commit_ok();
    enable();

    for (int round = 0; round < 6 && exercised == 0 && !test_done; round++) begin
      bit [31:0] opened;
      bit [31:0] low;
      bit [31:0] high;
      bit [31:0] placed;
      bit [31:0] give_up;
      longint unsigned begun;
      int unsigned duration;
      int unsigned from = env.scoreboard.disc_windows;

      // the first window follows the commit, the watched one a period later
      set_values(PERIOD, RTT_MAX, LEAD);
      read_counter(`KD_C_DISC_OPEN, opened);
      begun = env.tb.cycle;
      commit_ok();
      duration = int'(env.tb.cycle - begun);
      give_up = env.tb.now + 10 * PERIOD;
      wait_opened(opened, low);
      if (!framed)
        while (env.scoreboard.disc_windows == from && tdiff(env.tb.now, give_up) < 0) env.clocks(5);

      // the next values wait in shadow for the watched placement
      set_values(0, RTT_MAX + 200, LEAD + 500);
      if (framed) begin
        // DISC_OPEN moves a few clocks after the placement
        wait_opened(opened + 1, low);
        low -= 8;
        high = env.tb.now;
      end else begin
        // Validation outlasts the longest stall, so the commit is written
        // before the placement and aimed into the stall.
        bit [31:0] write_at = env.sink.presented + PERIOD + 20 + shift - duration * 3 / 16;
        stall_when_presented(0, `KD_GT_DISC);
        while (tdiff(env.tb.now, write_at) < 0) env.clocks(1);
      end
      commit_ok();
      if (!framed) begin
        bit held = env.sink.pending && env.sink.pending_data[`KD_G_TYPE] == `KD_GT_DISC;
        env.sink.stall_link = -1;
        if (!held) begin
          // Sent before the commit was seen, or not placed before it landed,
          // so the next round moves the write.
          shift += (env.scoreboard.disc_windows == from + 2) ? -4 : 4;
          tb_info($sformatf("round %0d: %0d windows, the watched one was not held across the commit", round,
                            env.scoreboard.disc_windows - from));
          continue;
        end
        high = env.sink.presented;
        low = high - 64;
      end
      tb_info($sformatf("round %0d: window placed in [%0d, %0d], commit seen at %0d", round, low, high, env.tb.now));
      if (env.scoreboard.disc_windows >= from + 2)
        tb_error($sformatf("round %0d: the watched window left before the commit was seen", round));
      while (env.scoreboard.disc_windows < from + 2 && tdiff(env.tb.now, give_up) < 0) env.clocks(20);
      if (env.scoreboard.disc_windows != from + 2) begin
        tb_error($sformatf("round %0d: %0d discovery windows sent, expected 2", round,
                           env.scoreboard.disc_windows - from));
        break;
      end

      // placed with the old values, so t + RTT uses the old GATE_LEAD
      if (model.disc_e - model.disc_s != grant)
        tb_error($sformatf("round %0d: discovery window of %0d TQ, %0d with the values of its placement", round,
                           model.disc_e - model.disc_s, grant));
      placed = model.disc_s - RTT_MIN - LEAD;
      if (tdiff(placed, low) >= -2 && tdiff(placed, high) <= 2) exercised++;
      else if (!framed)
        tb_error($sformatf("round %0d: start %0d needs placement at %0d, outside [%0d, %0d]", round, model.disc_s,
                           placed, low, high));
      else
        tb_info($sformatf("round %0d: window at %0d moved past t + RTT, not counted", round, model.disc_s));

      // discovery is off
      give_up = env.tb.now + 2 * PERIOD;
      while (tdiff(env.tb.now, give_up) < 0) env.clocks(100);
      if (env.scoreboard.disc_windows != from + 2) tb_error($sformatf("round %0d: window after discovery was turned off", round));
    end
    tb_info($sformatf("%0d windows placed by t + RTT and sent after the commit, %0d judged with two value sets",
                      exercised, model.epoch_pairs));
    if (exercised == 0) tb_error("no watched window was placed by t + RTT");
  endtask
endclass

// REGISTER_ACKS AT THE EDGES OF THEIR CHECK
// Links 8 and 9 are added on ONUs that leave their ranging GATEs to the
// test. Link 8 is ranged first, and each of its attempts gets one answer to
// its window just outside one bound of the check: a foreign LLID, a receive
// time 1 TQ before S (stamped at S - RTT_MIN, so its RTT is below RTT_MIN as
// well) or 1 TQ after E + RX_TOLERANCE, and a measured RTT 1 TQ above RTT_MAX
// or below RTT_MIN. Each must end its attempt, so the next REGISTER comes
// before the attempt could have timed out. In the last attempt an ACK of
// link 9, which is not being ranged, and two ACKs stamped 1 TQ outside
// [S - RTT_MIN, E - RTT_MIN], which would be valid otherwise, are ignored,
// and the ACK at E + RX_TOLERANCE with an RTT of RTT_MAX ranges link 8.
// Link 9 is then answered at S with an RTT of RTT_MIN. Both ONUs sit at
// those RTTs, so their bursts must be on time.
class kd_test_range_ack_edges extends kd_test_disc_base;
  localparam int FAR = 8;
  localparam int NEAR = 9;
  localparam int unsigned RTT_MIN = 100;
  localparam int unsigned RTT_MAX = 300;
  localparam int unsigned TIMEOUT = 600;
  int unsigned windows[int];  // ranging GATEs per link

  function new(kd_env env);
    super.new(env);
    watchdog_cycles = 400_000;
  endfunction

  // The MAC reports a REGISTER_ACK once its receive time has passed.
  task automatic send_at(kd_upstream item);
    while (tdiff(env.tb.now, item.record[`KD_R_RXTIME]) < 0) env.clocks(1);
    env.mac.raw.push_back(item);
    while (env.mac.raw.size() > 0) env.clocks(1);
  endtask

  task automatic ranging_window(int link, output bit [31:0] s, output bit [31:0] e);
    longint unsigned waited = 0;
    while (!(model.range_link == link && model.range_window_valid) && waited < 30_000) begin
      env.clocks(1);
      waited++;
    end
    if (waited >= 30_000) tb_error($sformatf("no ranging GATE for link %0d", link));
    s = model.range_s;
    e = model.range_e;
    if (windows.exists(link)) windows[link]++;
    else windows[link] = 1;
  endtask

  task automatic refused(string label, int llid, bit [31:0] receive_offset, bit from_end, bit [31:0] rtt);
    bit [31:0] s;
    bit [31:0] e;
    bit [31:0] receive;
    ranging_window(FAR, s, e);
    receive = (from_end ? e : s) + receive_offset;
    send_at(register_ack(FAR, llid, receive, rtt));
    while (model.range_window_valid && tdiff(env.tb.now, e + TIMEOUT + 200) < 0) env.clocks(1);
    while (!model.range_register_seen && tdiff(env.tb.now, e + TIMEOUT + 200) < 0) env.clocks(1);
    if (model.range_link != FAR || model.range_window_valid || !model.range_register_seen)
      tb_error($sformatf("%s: no new attempt for link %0d after the REGISTER_ACK", label, FAR));
    else if (tdiff(env.tb.now, e + TIMEOUT) >= 0)
      tb_error($sformatf("%s: next REGISTER at %0d, after the time-out at %0d", label, env.tb.now, e + TIMEOUT));
    else
      tb_info($sformatf("%s: next REGISTER %0d TQ after the ACK", label, tdiff(env.tb.now, receive)));
  endtask

  task automatic body();
    bit [31:0] s;
    bit [31:0] e;
    int tolerance;

    sw.set_param(`KD_GP_RETRIES, 5);
    sw.set_param(`KD_GP_MISS_TMO, TIMEOUT);
    set_timing(RTT_MIN, RTT_MAX, 128, 64);
    for (int k = 0; k < 2; k++) begin
      int link = k ? NEAR : FAR;
      kd_source source = new(rand_stream(test_seed, 1000 + link), KD_SRC_ON_OFF);
      kd_onu onu = env.onu(link, k ? RTT_MIN : RTT_MAX, onu_params);
      onu.range_mute = 1;
      onu.add_link(link, 15'h100 + link, source);
      sw.write_onu(link, onu_params);
      sw.write_link(link, link_entry(link, link));
    end
    enable();
    commit_ok();
    tolerance = model.gp(`KD_GP_RX_TOL);

    // one bound broken per attempt
    refused("foreign LLID", 'h100 + NEAR, RTT_MIN, 0, RTT_MIN);
    refused("received before S", 'h100 + FAR, -1, 0, RTT_MIN - 1);
    refused("received after E + RX_TOLERANCE", 'h100 + FAR, tolerance + 1, 1, RTT_MAX);
    refused("RTT above RTT_MAX", 'h100 + FAR, tolerance, 1, RTT_MAX + 1);
    refused("RTT below RTT_MIN", 'h100 + FAR, RTT_MIN, 0, RTT_MIN - 1);

    // an ACK of a waiting link, two stamped outside the transmit interval, then the last valid moment
    ranging_window(FAR, s, e);
    send_at(register_ack(NEAR, 'h100 + NEAR, s + RTT_MIN, RTT_MIN));
    send_at(register_ack(FAR, 'h100 + FAR, s + 9, RTT_MIN + 10));
    send_at(register_ack(FAR, 'h100 + FAR, e + tolerance, tolerance + RTT_MIN - 1));
    send_at(register_ack(FAR, 'h100 + FAR, e + tolerance, RTT_MAX));
    wait_state(FAR, `KD_ST_ACTIVE, 20_000, "ACK at E + RX_TOLERANCE");

    // the first valid moment
    ranging_window(NEAR, s, e);
    send_at(register_ack(NEAR, 'h100 + NEAR, s, RTT_MIN));
    wait_state(NEAR, `KD_ST_ACTIVE, 20_000, "ACK at S");

    wait_gates(FAR, 3, 100_000);
    wait_gates(NEAR, 3, 100_000);
    env.clocks(2_000);
    if (windows[FAR] != 6 || windows[NEAR] != 1)
      tb_error($sformatf("%0d ranging windows for link 8 and %0d for link 9, expected 6 and 1", windows[FAR],
                         windows[NEAR]));
    check_ranged(FAR, RTT_MAX);
    check_ranged(NEAR, RTT_MIN);
    expect_counter(`KD_C_RANGE_OK, 2, "after both rangings");
    expect_counter(`KD_C_RANGE_FAIL, 0, "after both rangings");
    expect_counter(`KD_C_BURST_EARLY, 0, "bursts at the ranged RTTs");
    expect_counter(`KD_C_BURST_LATE, 0, "bursts at the ranged RTTs");
  endtask
endclass

// RANGING THAT ENDS AT A FALL OF CTRL.ENABLE
// Link 1 is added beside the active link 0 while discovery windows fall due
// every 800 TQ. CTRL.ENABLE falls in the clock after link 1's valid
// REGISTER_ACK and rises 5,000 clocks later, when a discovery window is due
// and the rise sets the START of every link. The link must hold the measured
// RTT, which is its ONU's true round trip, and every later window must be
// placed with it.
class kd_test_range_rtt_race extends kd_test_disc_base;
  localparam int RANGED = 1;
  localparam int unsigned TRUE_RTT = 154;
  localparam int unsigned PERIOD = 800;

  function new(kd_env env);
    super.new(env);
    links = 1;
    gmax = 100;
    rtt_low = 40;
    rtt_high = 80;
    watchdog_cycles = 400_000;
  endfunction

  task automatic body();
    longint unsigned waited = 0;
    longint unsigned ack_clock;

    sw.set_param(`KD_GP_DISC_PERIOD, PERIOD);
    sw.set_param(`KD_GP_DISC_SPREAD, 10);
    // the framed build polls a silent link once a frame, so frames are short
    if (env.map_sink != null) begin
      sw.set_param(`KD_GP_FRAME_LEN, `KD_FRAME_LEN_MIN);
      sw.set_param(`KD_GP_MAP_LEAD, 200 + 64 + 16);
    end
    bring_up(links, 1, 20, 200, 200_000, 128, 64);
    env.sink.stall_permille = 0;

    begin
      kd_source source = new(rand_stream(test_seed, 1000 + RANGED), KD_SRC_SILENT);
      kd_onu onu = env.onu(RANGED, TRUE_RTT, onu_params);
      sw.write_onu(RANGED, onu_params);
      onu.add_link(RANGED, 15'h100 + RANGED, source);
      sw.write_link(RANGED, link_entry(RANGED, RANGED));
    end
    commit_ok();

    // The model sees the REGISTER_ACK just after the falling edge before its
    // transfer, so the write's address phase is presented in the next clock.
    while (model.answers.size() == 0 && waited < 100_000) begin
      @(negedge env.tb.clk);
      #0.3;
      waited++;
    end
    ack_clock = env.tb.cycle;
    sw.write(`KD_A_CTRL, 0);
    while (model.answers.size() > 0) @(negedge env.tb.clk);
    if (model.state[RANGED] != `KD_ST_ACTIVE) begin
      tb_error($sformatf("link %0d not ranged", RANGED));
      return;
    end
    tb_info($sformatf("response clock of CTRL = 0 %0d clocks after the REGISTER_ACK of RTT %0d",
                      sw.response_clock - ack_clock, model.rtt[RANGED]));
    // 937 TQ, longer than the period, so a discovery window is due at the rise
    env.clocks(5_000);
    enable();

    // the STARTs of the rise have passed the intake long before the read
    env.clocks(500);
    if (model.rtt[RANGED] != TRUE_RTT)
      tb_error($sformatf("model RTT %0d for link %0d, true RTT %0d", model.rtt[RANGED], RANGED, TRUE_RTT));
    check_ranged(RANGED, TRUE_RTT);
    wait_gates(RANGED, 4, 100_000);
    expect_counter(`KD_C_BURST_EARLY, 0, "bursts at the true RTT");
    expect_counter(`KD_C_BURST_LATE, 0, "bursts at the true RTT");
    expect_counter(`KD_C_RANGE_OK, 2, "after the ranging");
  endtask
endclass

// RANGING UNDER A BUSY LINK TABLE
// mpcp_tick is high in every clock. Links 0 to 7 on ONUs 0 to 7 are enabled by
// one commit, then CTRL.ENABLE rises, so the links are ranged one after
// another while the intake serves the START re-polls of every link. ONUs 4
// and 5 sit at 38 TQ and the others at 8 TQ, every ONU overhead is 2 TQ and
// the MAC takes every record at once. The scoreboard checks the LLID and ONU
// of every REGISTER record and ranging GATE, and the test checks that each
// link was ranged at the first attempt in a window of
// laser_on + sync + RTT_MAX - RTT_MIN + report = 46 TQ.
class kd_test_range_ctx_congest extends kd_test_disc_base;
  localparam int unsigned RTT_MIN = 8;
  localparam int unsigned RTT_MAX = 48;

  function new(kd_env env);
    super.new(env);
    links = 8;
    tick_every_clock = 1;
    watchdog_cycles = 200_000;
    onu_params = '{guard: 2, report: 2, laser_on: 2, laser_off: 2, sync: 2};
  endfunction

  function int unsigned true_rtt(int link);
    return (link == 4 || link == 5) ? 38 : RTT_MIN;
  endfunction

  task automatic body();
    int unsigned length = 32'(onu_params.laser_on) + onu_params.sync + RTT_MAX - RTT_MIN + onu_params.report;

    set_timing(RTT_MIN, RTT_MAX, 48, 16);
    for (int i = 0; i < links; i++) begin
      kd_link_entry_t entry = link_entry(i, i);
      kd_source source = new(rand_stream(test_seed, 1000 + i), KD_SRC_SILENT);
      kd_onu onu = env.onu(i, true_rtt(i), onu_params);
      entry.llid = 15'h800 + 15'(i);
      sw.write_onu(i, onu_params);
      onu.add_link(i, int'(entry.llid), source);
      sw.write_link(i, entry);
    end
    env.scoreboard.keep_sent = 1;
    commit_ok();
    enable();
    wait_active(links, 100_000);
    env.clocks(2_000);

    for (int i = 0; i < links; i++) begin
      int unsigned gates = ranging_gates(i);
      if (gates != 1) tb_error($sformatf("link %0d got %0d ranging GATEs, expected 1", i, gates));
      foreach (env.scoreboard.sent[k])
        if (env.scoreboard.sent[k].kind == `KD_GT_RANGE && env.scoreboard.sent[k].link == i &&
            env.scoreboard.sent[k].e - env.scoreboard.sent[k].s != length)
          tb_error($sformatf("ranging window of link %0d is %0d TQ, expected %0d", i,
                             env.scoreboard.sent[k].e - env.scoreboard.sent[k].s, length));
      check_ranged(i, true_rtt(i));
    end
    expect_counter(`KD_C_RANGE_OK, links, "after the rangings");
    expect_counter(`KD_C_RANGE_FAIL, 0, "after the rangings");
  endtask
endclass

// STALE REGISTER_ACK AFTER A TIME LOAD
// Link 2 is added beside two active links, on an ONU 300 TQ away. Once its
// ranging GATE has left, a time load moves now 100 TQ forward and fails the
// attempt. The ONU's answer to that window still arrives, stamped in the new
// time base, after the retry's window has been placed and before its start.
// Its timestamp lies outside the retry's transmit interval, so it must be
// ignored, and the ONU's answer to the retry ranges the link.
class kd_test_range_stale_ack extends kd_test_disc_base;
  localparam int RANGED = 2;
  localparam int unsigned TRUE_RTT = 300;
  localparam int unsigned RTT_MIN = 20;
  localparam int unsigned SHIFT = 100;
  localparam int unsigned AHEAD = 120;  // TQ from the load to the stale answer

  function new(kd_env env);
    super.new(env);
    links = 2;
    gmax = 100;
    rtt_low = 40;
    rtt_high = 120;
    watchdog_cycles = 400_000;
  endfunction

  task automatic body();
    bit [31:0] start;
    bit [31:0] receive;
    bit [31:0] shift;
    kd_upstream stale;
    longint unsigned waited = 0;

    sw.set_param(`KD_GP_MISS_TMO, 2000);
    sw.set_param(`KD_GP_BACKOFF, 6);
    sw.set_param(`KD_GP_RETRIES, 3);
    bring_up(links, 1, RTT_MIN, 400, 200_000, 128, 64);
    env.sink.stall_permille = 0;
    env.scoreboard.keep_sent = 1;

    begin
      kd_source source = new(rand_stream(test_seed, 1000 + RANGED), KD_SRC_SILENT);
      kd_onu onu = env.onu(RANGED, TRUE_RTT, onu_params);
      sw.write_onu(RANGED, onu_params);
      onu.add_link(RANGED, 15'h100 + RANGED, source);
      sw.write_link(RANGED, link_entry(RANGED, RANGED));
    end
    commit_ok();

    // the first ranging GATE has left, and its answer is on its way
    while (!(model.range_link == RANGED && model.range_window_valid) && waited < 100_000) begin
      env.clocks(1);
      waited++;
    end
    if (waited >= 100_000) begin
      tb_error($sformatf("no ranging GATE for link %0d", RANGED));
      return;
    end
    start = model.range_s - RTT_MIN;
    while (tdiff(env.tb.now, start + TRUE_RTT - AHEAD) < 0) env.clocks(1);
    time_load(env.tb.now + SHIFT);
    shift = env.scoreboard.load_value - env.scoreboard.load_before;

    // The load lost the answer on the fibre, so it is sent again in the new
    // time base.
    receive = start + shift + TRUE_RTT;
    stale = register_ack(RANGED, 'h100 + RANGED, receive, TRUE_RTT);
    while (tdiff(env.tb.now, receive) < 0) env.clocks(1);
    tb_info($sformatf("stale REGISTER_ACK stamped %0d received %0d, retry window %0d placed %0d, attempt %0d",
                      start + shift, receive, model.range_s, model.range_window_valid, model.range_attempts));
    if (!(model.range_link == RANGED && model.range_window_valid && model.range_attempts == 1 &&
          tdiff(receive, model.range_s) < 0))
      tb_error("the stale REGISTER_ACK does not arrive between the retry's placement and its window");
    env.mac.raw.push_back(stale);
    while (env.mac.raw.size() > 0) env.clocks(1);

    wait_state(RANGED, `KD_ST_ACTIVE, 50_000, "ranging after the load");
    wait_gates(RANGED, 3, 100_000);
    if (ranging_gates(RANGED) != 2)
      tb_error($sformatf("%0d ranging GATEs for link %0d, expected 2", ranging_gates(RANGED), RANGED));
    check_ranged(RANGED, TRUE_RTT);
    expect_counter(`KD_C_RANGE_OK, 3, "after the ranging");
    expect_counter(`KD_C_RANGE_FAIL, 0, "after the ranging");
    expect_counter(`KD_C_BURST_EARLY, 0, "bursts at the ranged RTT");
    expect_counter(`KD_C_BURST_LATE, 0, "bursts at the ranged RTT");
  endtask
endclass

// TIME LOAD DURING A RANGING BACKOFF
// Links 2, 3 and 4 are added one at a time beside two active links, each on
// its own ONU 300 TQ away. The ONU answers the first ranging window with a
// NACK, so the attempt fails and a backoff of up to 65,535 TQ starts. A time
// load during that backoff ends it. In the first two rounds CTRL.ENABLE is 0
// at the load, which moves now 5,000 to 60,000 TQ back and then more than
// 2^31 TQ forward, and CTRL.ENABLE rises 20 to 400 clocks later. The third
// round loads with CTRL.ENABLE at 1. Each retry must start at once and range
// the link at its ONU's true RTT.
class kd_test_range_load_disabled extends kd_test_disc_base;
  localparam int unsigned TRUE_RTT = 300;
  localparam int unsigned RTT_MIN = 20;
  localparam int unsigned RTT_MAX = 400;
  // With the backoff ended the retry waits for nothing. Its REGISTER takes
  // the timeline at most behind the START windows that the rise or the load
  // releases, and its deadline is the earliest in the queue, so two GATE
  // latencies of 96 clocks bound it.
  localparam int unsigned REGISTER_CLOCKS = 2 * 96;
  kd_rand pick;

  function new(kd_env env);
    super.new(env);
    links = 2;
    gmax = 100;
    rtt_low = 40;
    rtt_high = 120;
    watchdog_cycles = 1_500_000;
    pick = rand_stream(test_seed, 4000);
  endfunction

  task automatic add_link(int link);
    kd_source source = new(rand_stream(test_seed, 1000 + link), KD_SRC_SILENT);
    kd_onu onu = env.onu(link, TRUE_RTT, onu_params);
    sw.write_onu(link, onu_params);
    onu.add_link(link, 15'h100 + link, source);
    onu.range_mute = 1;
    sw.write_link(link, link_entry(link, link));
    commit_ok();
  endtask

  // Clocks from the rise, or the load while enabled, to the retry's REGISTER.
  // A framed REGISTER also waits for the next map, up to one frame and its
  // close, and leaves behind the frame's few window entries.
  function longint unsigned register_limit();
    longint unsigned limit = REGISTER_CLOCKS;
    if (env.map_sink != null)
      limit += (longint'(model.gp(`KD_GP_FRAME_LEN)) * 16 + 2) / 3 + `KD_MAP_CLOSE_LAT + links + 2;
    return limit;
  endfunction

  // TQ from the retry's REGISTER to the transfer of its valid answer. The
  // ranging window is placed within one GATE latency (18 TQ) and starts at
  // t + RTT_MIN or behind the one window each active link can have, each
  // placed no later than t + RTT plus the ones before it. A framed window
  // also starts in a frame that is still open, at most MAP_LEAD and one frame
  // ahead, or a frame later when it does not fit in the rest of that one.
  // The ONU answers at S - RTT_MIN, the MAC delivers within 1 TQ of the
  // arrival, and the answer is judged 4 clocks after its transfer.
  function int unsigned ranged_limit(int active);
    kd_onu_entry_t o = onu_params;
    int unsigned gap = 32'(o.laser_on) + o.sync + o.report + o.laser_off + o.guard;
    int unsigned rtt = RTT_MIN;
    int unsigned ahead;
    foreach (model.state[i]) if (model.link_is_active(i) && model.rtt[i] > rtt) rtt = model.rtt[i];
    ahead = model.gp(`KD_GP_GATE_LEAD) + rtt;
    if (env.map_sink != null)
      ahead = 32'(umax(ahead, model.gp(`KD_GP_MAP_LEAD) + model.gp(`KD_GP_FRAME_LEN))) + model.gp(`KD_GP_FRAME_LEN);
    return 18 + ahead + active * gap - RTT_MIN + TRUE_RTT + 2;
  endfunction

  task automatic first_window(int link, string label, output bit ok);
    longint unsigned waited = 0;
    add_link(link);
    while (!(model.range_link == link && model.range_window_valid) && waited < 200_000) begin
      env.clocks(1);
      waited++;
    end
    ok = waited < 200_000;
    if (!ok) tb_error($sformatf("%s: no ranging GATE for link %0d", label, link));
  endtask

  // An answer stamped at the window's transmit start, and the wait for its arrival
  function kd_upstream answer(int link, bit nack);
    kd_upstream item = register_ack(link, 'h100 + link, model.range_s - RTT_MIN + TRUE_RTT, TRUE_RTT);
    item.record[`KD_R_FLAG_NACK] = nack;
    return item;
  endfunction

  task automatic wait_arrival(kd_upstream item);
    while (tdiff(env.tb.now, item.record[`KD_R_RXTIME]) < 0) env.clocks(1);
  endtask

  // One round for link, with CTRL.ENABLE 0 at the load unless enabled is set.
  task automatic round(int link, bit [31:0] shift, bit enabled, string label);
    kd_upstream item;
    longint unsigned ack_clock;
    longint unsigned rise_clock;
    int active = model.active_links();
    int unsigned ranged_before = model.count[`KD_C_RANGE_OK];
    bit ok;

    first_window(link, label, ok);
    if (!ok) return;
    item = answer(link, 1);
    wait_arrival(item);
    env.mac.raw.push_back(item);
    while (model.range_attempts == 0 && model.range_link == link) @(negedge env.tb.clk);
    ack_clock = model.answer_clock;
    if (model.range_link != link || model.range_attempts != 1 || model.range_register_seen) begin
      tb_error($sformatf("%s: the NACK did not fail the first attempt of link %0d", label, link));
      return;
    end

    // disable about 10 clocks after the NACK, load 34 clocks after that
    if (!enabled) begin
      while (env.tb.cycle < ack_clock + 7) @(negedge env.tb.clk);
      sw.write(`KD_A_CTRL, 0);
    end
    while (env.tb.cycle + 1 < (enabled ? ack_clock + 11 : sw.response_clock) + 34) @(negedge env.tb.clk);
    if (model.range_register_seen) begin
      tb_error($sformatf("%s: the backoff of link %0d ended before the load, %0d clocks after the NACK", label,
                         link, env.tb.cycle - ack_clock));
      return;
    end
    time_load(env.tb.now + shift);
    if (enabled)
      tb_info($sformatf("%s: NACK at clock %0d, load %0d clocks later from %0d to %0d", label, ack_clock,
                        env.scoreboard.load_clock - ack_clock, env.scoreboard.load_before, env.scoreboard.load_value));
    else
      tb_info($sformatf("%s: NACK at clock %0d, CTRL = 0 response %0d clocks later, load %0d clocks after that from %0d to %0d",
                        label, ack_clock, sw.response_clock - ack_clock, env.scoreboard.load_clock - sw.response_clock,
                        env.scoreboard.load_before, env.scoreboard.load_value));
    env.onus[link].range_mute = 0;

    if (enabled) begin
      rise_clock = env.scoreboard.load_clock;
    end else begin
      env.clocks(pick.range(20, 400));
      if (model.range_register_seen) begin
        tb_error($sformatf("%s: REGISTER of link %0d while CTRL.ENABLE is 0", label, link));
        return;
      end
      sw.write(`KD_A_CTRL, 1);
      rise_clock = sw.response_clock;
    end

    tb_info($sformatf("%s: rise %0d clocks after the load", label, rise_clock - env.scoreboard.load_clock));
    expect_retry(link, rise_clock, register_limit(), enabled ? "the load" : "the rise of CTRL.ENABLE", active,
                 ranged_before, 2, label);
  endtask

  // The retry's REGISTER within limit clocks of from_clock, and the link
  // ranged by the ONU's answer to the retry, then gates GATEs for it.
  task automatic expect_retry(int link, longint unsigned from_clock, longint unsigned limit, string from,
                              int active, int unsigned ranged_before, int gates, string label);
    bit [31:0] register_now;
    bit [31:0] ranged_by;
    longint unsigned register_clock;
    int retry_attempts;

    while (!model.range_register_seen && env.tb.cycle - from_clock <= limit) @(negedge env.tb.clk);
    if (!model.range_register_seen || model.range_link != link) begin
      tb_error($sformatf("%s: no REGISTER for link %0d within %0d clocks of %s (state %0d, attempt %0d)", label,
                         link, limit, from, model.state[link], model.range_attempts));
      return;
    end
    register_clock = env.tb.cycle;
    register_now = env.tb.now;
    retry_attempts = model.range_attempts;
    ranged_by = register_now + ranged_limit(active);
    while (model.state[link] != `KD_ST_ACTIVE && tdiff(env.tb.now, ranged_by) <= 0) @(negedge env.tb.clk);
    if (model.state[link] != `KD_ST_ACTIVE) begin
      tb_error($sformatf("%s: link %0d not ranged %0d TQ after its retry's REGISTER (state %0d)", label, link,
                         ranged_limit(active), model.state[link]));
      return;
    end
    tb_info($sformatf("%s: REGISTER %0d clocks after %s, link %0d ACTIVE %0d TQ later (limits %0d clocks, %0d TQ)",
                      label, register_clock - from_clock, from, link, tdiff(env.tb.now, register_now), limit,
                      ranged_limit(active)));
    if (retry_attempts != 1)
      tb_error($sformatf("%s: the retry of link %0d is attempt %0d, expected 2", label, link, retry_attempts + 1));

    wait_gates(link, gates, 100_000);
    if (ranging_gates(link) != 2)
      tb_error($sformatf("%s: %0d ranging GATEs for link %0d, expected 2", label, ranging_gates(link), link));
    check_ranged(link, TRUE_RTT);
    expect_link_state(link, `KD_ST_ACTIVE, label);
    expect_counter(`KD_C_RANGE_OK, ranged_before + 1, label);
    expect_counter(`KD_C_RANGE_FAIL, 0, label);
  endtask

  // The framed build polls a silent link once a frame, so frames are short.
  // They are committed before the first enable, which starts the frame timer
  // with the active length and lead.
  task automatic start_links();
    if (env.map_sink != null) begin
      set_timing(RTT_MIN, RTT_MAX, 128, 64);
      sw.set_param(`KD_GP_FRAME_LEN, `KD_FRAME_LEN_MIN);
      sw.set_param(`KD_GP_MAP_LEAD, RTT_MAX + 64 + 16);
      commit_ok();
    end
    bring_up(links, 1, RTT_MIN, RTT_MAX, 200_000, 128, 64);
    env.sink.stall_permille = 0;
    env.scoreboard.keep_sent = 1;
  endtask

  task automatic body();
    sw.set_param(`KD_GP_MISS_TMO, 2000);
    sw.set_param(`KD_GP_BACKOFF, 16);
    sw.set_param(`KD_GP_RETRIES, 3);
    start_links();

    round(2, -pick.range(5_000, 60_000), 0, "load back while disabled");
    round(3, 32'h8000_0000 + pick.range(1, 32'h4000_0000), 0, "load forward past 2^31 while disabled");
    round(4, -pick.range(5_000, 60_000), 1, "load back while enabled");
    expect_counter(`KD_C_BURST_EARLY, 0, "bursts at the ranged RTT");
    expect_counter(`KD_C_BURST_LATE, 0, "bursts at the ranged RTT");
  endtask
endclass

// TIME LOAD AGAINST A REGISTER_ACK
// Links 2 to 13 are added one at a time beside two active links, each on its
// own ONU 300 TQ away. The test answers the first ranging window itself and
// loads now 2,000 to 5,000 TQ back 0 to 6 clocks after the answer's s_rpt
// transfer, with every other upstream record held around the two. A load up
// to 3 clocks after the transfer comes first: a valid answer is ignored and
// the retry follows the usual backoff, which is short in these rounds. A
// later load comes after the answer, so a valid answer ranges the link, and
// the backoff that a NACK starts is ended by the load, also with CTRL.ENABLE
// 0 at the load. The last round loads in the first clock in which now has
// passed E + MISS_TIMEOUT of an unanswered window, which ends the backoff
// that the time-out starts.
class kd_test_range_load_meets_ack extends kd_test_range_load_disabled;
  localparam int unsigned SHORT_BACKOFF = 4;
  localparam int MEET_CLOCKS = 3;  // a load this many clocks after the transfer still comes first

  // short windows keep the START windows that each load releases brief
  function new(kd_env env);
    super.new(env);
    onu_params = '{guard: 16, report: 8, laser_on: 4, laser_off: 4, sync: 4};
  endfunction

  // Holds the other upstream records and the segments until both buses are
  // idle, so the answer and the load land in the clocks chosen.
  task automatic quiet();
    env.mac.hold = 1;
    env.mac.burst_hold = 1;
    while (env.rpt_bus.tvalid || env.burst_bus.tvalid || env.mac.raw.size() > 0) @(negedge env.tb.clk);
    env.clocks(8);
  endtask

  // The answer is pushed between two falling edges, so the MAC presents it
  // at the next one, and the load is then driven offset clocks later.
  task automatic answer_and_load(kd_upstream answer, int offset, string label, output bit ok);
    int unsigned seen = model.answers_seen;
    quiet();
    #0.5;
    env.mac.raw.push_back(answer);
    repeat (offset) @(negedge env.tb.clk);
    time_load(env.tb.now - pick.range(2_000, 5_000));
    env.mac.hold = 0;
    ok = model.answers_seen == seen + 1 && env.scoreboard.load_clock - model.answer_clock == offset;
    if (!ok)
      tb_error($sformatf("%s: load %0d clocks after the answer's transfer, expected %0d (%0d answers)", label,
                         longint'(env.scoreboard.load_clock) - longint'(model.answer_clock), offset,
                         model.answers_seen - seen));
    else
      tb_info($sformatf("%s: answer at clock %0d, load %0d clocks later from %0d to %0d", label, model.answer_clock,
                        offset, env.scoreboard.load_before, env.scoreboard.load_value));
  endtask

  // A valid answer met by a load offset clocks after its transfer.
  task automatic valid_round(int link, int offset);
    string label = $sformatf("valid answer, load after %0d clocks", offset);
    int active = model.active_links();
    int unsigned ranged_before = model.count[`KD_C_RANGE_OK];
    kd_upstream item;
    bit ok;

    first_window(link, label, ok);
    if (!ok) return;
    item = answer(link, 0);
    wait_arrival(item);
    answer_and_load(item, offset, label, ok);
    if (!ok) return;

    if (offset <= MEET_CLOCKS) begin
      // the load failed the attempt, and the retry waits out the usual backoff
      if (model.state[link] != `KD_ST_RANGING || model.range_link != link || model.range_attempts != 1) begin
        tb_error($sformatf("%s: the model did not fail the attempt of link %0d at the load", label, link));
        return;
      end
      env.onus[link].range_mute = 0;
      expect_retry(link, env.scoreboard.load_clock,
                   register_limit() + ((longint'(1) << SHORT_BACKOFF) * 16 + 2) / 3, "the load", active,
                   ranged_before, 1, label);
      return;
    end

    // the answer came first and ranged the link
    if (model.state[link] != `KD_ST_ACTIVE) begin
      tb_error($sformatf("%s: the model did not range link %0d before the load", label, link));
      return;
    end
    env.onus[link].range_mute = 0;
    wait_gates(link, 1, 100_000);
    if (ranging_gates(link) != 1)
      tb_error($sformatf("%s: %0d ranging GATEs for link %0d, expected 1", label, ranging_gates(link), link));
    check_ranged(link, TRUE_RTT);
    expect_link_state(link, `KD_ST_ACTIVE, label);
    expect_counter(`KD_C_RANGE_OK, ranged_before + 1, label);
    expect_counter(`KD_C_RANGE_FAIL, 0, label);
  endtask

  // A NACK followed by a load offset clocks after its transfer, with
  // CTRL.ENABLE 0 from before the NACK unless enabled is set.
  task automatic nack_round(int link, int offset, bit enabled);
    string label = enabled ? $sformatf("NACK, load after %0d clocks", offset) :
                             $sformatf("NACK, load after %0d clocks while disabled", offset);
    int active = model.active_links();
    int unsigned ranged_before = model.count[`KD_C_RANGE_OK];
    longint unsigned rise_clock;
    kd_upstream item;
    bit ok;

    first_window(link, label, ok);
    if (!ok) return;
    item = answer(link, 1);
    if (!enabled) sw.write(`KD_A_CTRL, 0);
    wait_arrival(item);
    answer_and_load(item, offset, label, ok);
    if (!ok) return;
    if (model.range_link != link || model.range_attempts != 1 || model.range_register_seen) begin
      tb_error($sformatf("%s: the NACK did not fail the first attempt of link %0d", label, link));
      return;
    end
    env.onus[link].range_mute = 0;

    rise_clock = env.scoreboard.load_clock;
    if (!enabled) begin
      env.clocks(pick.range(20, 400));
      if (model.range_register_seen) begin
        tb_error($sformatf("%s: REGISTER of link %0d while CTRL.ENABLE is 0", label, link));
        return;
      end
      sw.write(`KD_A_CTRL, 1);
      rise_clock = sw.response_clock;
    end
    expect_retry(link, rise_clock, register_limit(), enabled ? "the load" : "the rise of CTRL.ENABLE", active,
                 ranged_before, 1, label);
  endtask

  // No answer, and a load in the first clock in which now has passed
  // E + MISS_TIMEOUT. The next value of now is known a clock ahead.
  task automatic timeout_round(int link);
    string label = "time-out, load as now passes E + MISS_TIMEOUT";
    int active = model.active_links();
    int unsigned ranged_before = model.count[`KD_C_RANGE_OK];
    int unsigned timeouts = model.range_timeouts;
    bit [31:0] due;
    bit ok;

    first_window(link, label, ok);
    if (!ok) return;
    due = model.range_e + model.range_values().timeout;
    while (tdiff(env.tb.now, due - 8) < 0) env.clocks(1);
    quiet();
    while (tdiff(env.tb.now + 32'(env.tb.tick), due) <= 0) @(negedge env.tb.clk);
    time_load(env.tb.now - pick.range(2_000, 5_000));
    env.mac.hold = 0;
    tb_info($sformatf("%s: E + MISS_TIMEOUT %0d, load from %0d to %0d", label, due, env.scoreboard.load_before,
                      env.scoreboard.load_value));
    if (env.scoreboard.load_before != due + 1) begin
      tb_error($sformatf("%s: load at now %0d, expected %0d", label, env.scoreboard.load_before, due + 1));
      return;
    end
    if (model.range_link != link || model.range_attempts != 1 || model.range_timeouts != timeouts + 1) begin
      tb_error($sformatf("%s: the model did not time out the first attempt of link %0d", label, link));
      return;
    end
    env.onus[link].range_mute = 0;
    expect_retry(link, env.scoreboard.load_clock, register_limit(), "the load", active, ranged_before, 1, label);
  endtask

  task automatic body();
    int link = 2;
    sw.set_param(`KD_GP_MISS_TMO, 600);
    sw.set_param(`KD_GP_BACKOFF, SHORT_BACKOFF);
    sw.set_param(`KD_GP_RETRIES, 3);
    start_links();

    for (int offset = 0; offset <= 6; offset++) valid_round(link++, offset);

    // a full backoff of up to 65,535 TQ would outlast every bound below
    sw.set_param(`KD_GP_BACKOFF, 16);
    nack_round(link++, 4, 0);
    for (int offset = 4; offset <= 6; offset++) nack_round(link++, offset, 1);
    timeout_round(link++);

    if (model.answers_met != MEET_CLOCKS + 1)
      tb_error($sformatf("the model ignored %0d answers at a load, expected %0d", model.answers_met, MEET_CLOCKS + 1));
    expect_counter(`KD_C_BURST_EARLY, 0, "bursts at the ranged RTT");
    expect_counter(`KD_C_BURST_LATE, 0, "bursts at the ranged RTT");
  endtask
endclass

// DRAIN THAT ENDS WHILE CTRL.ENABLE IS 0
// Two links are active on ONUs 0 and 1. Each round adds a link on its own
// ONU, which never answers its ranging GATEs, and writes CTRL = 0 up to 3,000
// clocks after the first ranging GATE. A commit then disables the link, whose
// drain has finished at once. The link must stay DRAINING with DRAIN_DONE
// unchanged, a commit that gives it ONU 1 and another LLID must fail with
// REBIND, and after the rise its DEREGISTER must carry the ONU and LLID it
// drained with before the link becomes FREE. The rounds differ in the clocks
// from the fall to the disabling commit. The last round keeps CTRL.ENABLE
// at 1, so the link is freed at once, the rebinding commit lands and the
// DEREGISTER still carries the old values.
class kd_test_drain_disabled extends kd_test_disc_base;
  localparam int REBIND_ONU = 1;
  localparam int unsigned RTT_MIN = 200;
  localparam int unsigned RTT_MAX = 700;
  kd_rand pick;

  function new(kd_env env);
    super.new(env);
    links = 2;
    gmax = 300;
    watchdog_cycles = 1_000_000;
    pick = rand_stream(test_seed, 4000);
  endfunction

  function bit [14:0] old_llid(int link);
    return 15'h7a0 + 15'(link);
  endfunction

  function bit [14:0] new_llid(int link);
    return 15'h7f0 + 15'(link);
  endfunction

  function int events_of(int code, int link);
    int count = 0;
    foreach (sw.events_popped[i])
      if (sw.events_popped[i][`KD_EV_CODE] == code && sw.events_popped[i][`KD_EV_ID] == link) count++;
    return count;
  endfunction

  function int drain_events(int link);
    return events_of(`KD_EVC_DRAIN_DONE, link);
  endfunction

  // Framed DEREGISTERs wait for the next map, one frame and its close at most.
  function longint unsigned deregister_limit();
    longint unsigned limit = 400;
    if (env.map_sink != null) limit += (longint'(model.gp(`KD_GP_FRAME_LEN)) * 6) + `KD_MAP_CLOSE_LAT + 200;
    return limit;
  endfunction

  task automatic wait_deregister(int unsigned from, longint unsigned limit, string label, output bit [127:0] record,
                                 output bit found);
    longint unsigned waited = 0;
    found = 0;
    while (env.scoreboard.deregisters == from && waited < limit) begin
      @(negedge env.tb.clk);
      waited++;
    end
    if (env.scoreboard.deregisters == from) begin
      tb_error($sformatf("%s: no DEREGISTER within %0d clocks", label, limit));
      return;
    end
    record = env.scoreboard.deregister_records[from];
    found = 1;
  endtask

  task automatic add_silent(int link);
    kd_link_entry_t entry = link_entry(link, link);
    kd_source source = new(rand_stream(test_seed, 1000 + link), KD_SRC_SILENT);
    kd_onu onu = env.onu(link, pick.range(rtt_low, rtt_high), onu_params);
    sw.write_onu(link, onu_params);
    onu.add_link(link, old_llid(link), source);
    onu.range_mute = 1;
    entry.llid = old_llid(link);
    sw.write_link(link, entry);
    commit_ok();
  endtask

  task automatic disable_link(int link);
    kd_link_entry_t entry = link_entry(link, link, 0);
    entry.llid = old_llid(link);
    sw.write_link(link, entry);
    commit_ok();
  endtask

  task automatic wait_ranging_gate(int link, string label, output bit found);
    longint unsigned waited = 0;
    while (!(model.range_link == link && model.range_window_valid) && waited < 200_000) begin
      env.clocks(1);
      waited++;
    end
    found = model.range_link == link && model.range_window_valid;
    if (!found) tb_error($sformatf("%s: no ranging GATE for link %0d", label, link));
  endtask

  // The ranging unit's attempt ends at its time-out and sends nothing more
  // for a link removed during it.
  task automatic wait_attempt_end(int link, string label);
    longint unsigned waited = 0;
    while (model.range_link == link && waited < 100_000) begin
      env.clocks(50);
      waited += 50;
    end
    if (model.range_link == link) tb_error($sformatf("%s: the attempt of link %0d never ends", label, link));
    env.clocks(500);
  endtask

  function void check_deregister(bit [127:0] record, int link, string label);
    if (record[`KD_G_LINK] != link || record[`KD_G_LLID] != old_llid(link) || record[`KD_G_ONU] != link)
      tb_error($sformatf("%s: DEREGISTER for link %0d with LLID 0x%0x ONU %0d, expected link %0d LLID 0x%0x ONU %0d",
                         label, record[`KD_G_LINK], record[`KD_G_LLID], record[`KD_G_ONU], link, old_llid(link), link));
  endfunction

  // Waits for one more event of the code for the link than seen.
  task automatic wait_event(int code, int link, int seen, string label);
    longint unsigned waited = 0;
    while (events_of(code, link) == seen && waited < 2000) begin
      env.clocks(10);
      waited += 10;
    end
    if (events_of(code, link) != seen + 1)
      tb_error($sformatf("%s: %0d events of code %0d for link %0d, expected 1", label, events_of(code, link) - seen,
                         code, link));
  endtask

  // From 100 clocks after the DEREGISTER: FREE, counted and its event queued
  task automatic expect_freed(int link, int unsigned drains, int drain_seen, string label);
    env.clocks(100);
    expect_link_state(link, `KD_ST_FREE, $sformatf("%s, after its DEREGISTER", label));
    expect_counter(`KD_C_DRAIN_DONE, drains + 1, label);
    wait_event(`KD_EVC_DRAIN_DONE, link, drain_seen, label);
  endtask

  // From 300 clocks after the disabling commit: the link held DRAINING while
  // CTRL.ENABLE is 0, the rebinding commit, the rise and the DEREGISTER.
  task automatic check_drain(int link, bit enabled, int unsigned drains, int drain_seen, int unsigned deregisters,
                             string label);
    kd_link_entry_t rebound = link_entry(link, REBIND_ONU, !enabled);
    bit [127:0] record;
    bit found;
    longint unsigned rise_clock;
    int expected;
    int cause;

    // DRAINING and no count while disabled, FREE at once while enabled
    env.clocks(300);
    expected = enabled ? `KD_ST_FREE : `KD_ST_DRAINING;
    if (model.state[link] != expected)
      tb_error($sformatf("%s: the model holds link %0d in state %0d, expected %0d", label, link, model.state[link],
                         expected));
    expect_link_state(link, expected, label);
    expect_counter(`KD_C_DRAIN_DONE, drains + enabled, label);
    if (!enabled && env.scoreboard.deregisters != deregisters)
      tb_error($sformatf("%s: DEREGISTER while CTRL.ENABLE is 0", label));

    // rebinding commit
    rebound.llid = new_llid(link);
    sw.write_link(link, rebound);
    sw.commit(cause);
    expected = enabled ? `KD_CE_NONE : `KD_CE_REBIND;
    if (cause != expected) begin
      tb_error($sformatf("%s: rebinding commit of link %0d ends with cause %0d, expected %0d", label, link, cause,
                         expected));
      return;
    end

    // the DEREGISTER carries the values of the link that drained
    env.clocks(200);
    if (!enabled) sw.write(`KD_A_CTRL, 1);
    rise_clock = sw.response_clock;
    if (enabled && env.scoreboard.deregisters > deregisters) record = env.scoreboard.deregister_records[deregisters];
    else begin
      wait_deregister(deregisters, deregister_limit(), label, record, found);
      if (!found) return;
    end
    check_deregister(record, link, label);
    if (!enabled)
      tb_info($sformatf("%s: DEREGISTER presented %0d clocks after the rise", label,
                        env.scoreboard.deregister_clocks[deregisters] - rise_clock));
    expect_freed(link, drains, drain_seen, label);
  endtask

  task automatic round(int link, int unsigned disable_after, bit enabled, string label, bit last = 0);
    kd_link_entry_t entry = link_entry(link, link, 0);
    int unsigned fall_after = pick.range(0, 3000);
    int unsigned drains;
    int drain_seen;
    int unsigned deregisters;
    bit found;

    // added, REGISTER and ranging GATE presented, no answer
    add_silent(link);
    wait_ranging_gate(link, label, found);
    if (!found) return;

    env.clocks(fall_after);
    if (!enabled) sw.write(`KD_A_CTRL, 0);
    env.clocks(disable_after);
    drains = model.count[`KD_C_DRAIN_DONE];
    drain_seen = drain_events(link);
    deregisters = env.scoreboard.deregisters;
    disable_link(link);
    tb_info($sformatf("%s: CTRL.ENABLE %0d from %0d clocks after the ranging GATE, link %0d disabled %0d clocks later",
                      label, enabled, fall_after, link, disable_after));
    check_drain(link, enabled, drains, drain_seen, deregisters, label);

    // The next round starts on an idle ranging unit. After the last round
    // the end of the test covers the wait.
    if (last) return;
    wait_attempt_end(link, label);
    if (env.scoreboard.deregisters != deregisters + 1)
      tb_error($sformatf("%s: %0d DEREGISTER records, expected 1", label, env.scoreboard.deregisters - deregisters));
    if (ranging_gates(link) != 1)
      tb_error($sformatf("%s: %0d ranging GATEs for link %0d, expected 1", label, ranging_gates(link), link));

    // the failed commit left the rebinding entry in shadow, and the next add commits it
    entry.llid = old_llid(link);
    if (!enabled) sw.write_link(link, entry);
  endtask

  // Short frames keep the framed DEREGISTER and ranging window close, and are
  // committed before the first enable.
  task automatic start(int unsigned timeout);
    sw.set_param(`KD_GP_RETRIES, 3);
    sw.set_param(`KD_GP_BACKOFF, 4);
    sw.set_param(`KD_GP_MISS_TMO, timeout);
    if (env.map_sink != null) begin
      set_timing(RTT_MIN, RTT_MAX, 256, 64);
      sw.set_param(`KD_GP_FRAME_LEN, `KD_FRAME_LEN_MIN);
      sw.set_param(`KD_GP_MAP_LEAD, RTT_MAX + 64 + 100);
      commit_ok();
    end
    start_traffic();
    env.scoreboard.keep_sent = 1;
    env.clocks(500);
  endtask

  task automatic body();
    start(2000);
    round(2, 300, 0, "disabled 300 clocks after the fall");

    // a shorter time-out ends each later attempt sooner
    sw.set_param(`KD_GP_MISS_TMO, 600);
    round(3, pick.range(0, 40), 0, "disabled just after the fall");
    round(4, pick.range(1000, 3000), 0, "disabled long after the fall");
    round(5, 300, 1, "enabled throughout", 1);
    expect_counter(`KD_C_RANGE_FAIL, 0, "at the end");
    expect_counter(`KD_C_COMMIT_ERR, 3, "at the end");
  endtask
endclass

// DRAINING LINK ENABLED AGAIN
// Link 2 is removed while it is being ranged with CTRL.ENABLE 0, and later,
// ACTIVE with CTRL.ENABLE 1, while it awaits a window its ONU leaves unused.
// A commit that enables it again with its own ONU and LLID while it is
// DRAINING fails with DRAINING and changes nothing. The same shadow entry
// lands once the DEREGISTER and DRAIN_DONE have been seen, and the link is
// ranged again and granted.
class kd_test_drain_reenable extends kd_test_drain_disabled;
  localparam int LINK = 2;
  localparam int unsigned TIMEOUT = 4000;
  localparam int RETIRE_MARGIN = 200;  // TQ between the refused commit and the retirement

  function new(kd_env env);
    super.new(env);
  endfunction

  function kd_link_entry_t own_entry(bit enable);
    kd_link_entry_t entry = link_entry(LINK, LINK, enable);
    entry.llid = old_llid(LINK);
    return entry;
  endfunction

  // The cause is checked here as well as against the model, so a block and a
  // model that both land the commit still fail the test.
  task automatic refused(string label);
    int cause;
    int unsigned errors = model.count[`KD_C_COMMIT_ERR];
    if (model.state[LINK] != `KD_ST_DRAINING)
      tb_error($sformatf("%s: the model holds link %0d in state %0d before the commit", label, LINK, model.state[LINK]));
    sw.write_link(LINK, own_entry(1));
    sw.commit(cause);
    if (cause != `KD_CE_DRAINING) begin
      tb_error($sformatf("%s: commit enabling DRAINING link %0d ends with cause %0d, expected DRAINING", label, LINK,
                         cause));
      return;
    end
    expect_counter(`KD_C_COMMIT_ERR, errors + 1, label);
    expect_link_state(LINK, `KD_ST_DRAINING, $sformatf("%s, after the refused commit", label));
  endtask

  function longint unsigned last_ranging_clock();
    for (int k = env.scoreboard.sent.size() - 1; k >= 0; k--)
      if (env.scoreboard.sent[k].kind == `KD_GT_RANGE && env.scoreboard.sent[k].link == LINK)
        return env.scoreboard.sent[k].clock;
    return 0;
  endfunction

  // The shadow still holds the entry of the refused commit.
  task automatic readd(int unsigned deregisters, string label);
    int unsigned ranging = ranging_gates(LINK);
    int ranged = events_of(`KD_EVC_RANGED, LINK);
    longint unsigned commit_clock;
    bit found;

    commit_ok();
    commit_clock = env.tb.cycle;
    if (model.state[LINK] != `KD_ST_RANGING)
      tb_error($sformatf("%s: the model holds link %0d in state %0d after the commit", label, LINK, model.state[LINK]));
    expect_link_state(LINK, `KD_ST_RANGING, $sformatf("%s, added again", label));
    wait_ranging_gate(LINK, label, found);
    if (!found) return;
    if (ranging_gates(LINK) != ranging + 1 || last_ranging_clock() <= env.scoreboard.deregister_clocks[deregisters])
      tb_error($sformatf("%s: %0d new ranging GATEs for link %0d, expected one after its DEREGISTER", label,
                         ranging_gates(LINK) - ranging, LINK));

    // ranged and granted
    wait_state(LINK, `KD_ST_ACTIVE, 400_000, label);
    tb_info($sformatf("%s: link %0d ACTIVE again at clock %0d, %0d clocks after the commit", label, LINK, env.tb.cycle,
                      env.tb.cycle - commit_clock));
    wait_gates(LINK, 1, 200_000);
    wait_event(`KD_EVC_RANGED, LINK, ranged, label);
    check_ranged(LINK, env.onus[LINK].rtt);
  endtask

  // Link 2 is added on a silent ONU and removed during its attempt while
  // CTRL.ENABLE is 0.
  task automatic removed_disabled();
    string label = "removed while disabled";
    int unsigned fall_after = pick.range(0, 3000);
    int unsigned drains;
    int drain_seen;
    int unsigned deregisters;
    bit [127:0] record;
    bit found;

    add_silent(LINK);
    wait_ranging_gate(LINK, label, found);
    if (!found) return;
    env.clocks(fall_after);
    sw.write(`KD_A_CTRL, 0);
    env.clocks(300);
    drains = model.count[`KD_C_DRAIN_DONE];
    drain_seen = drain_events(LINK);
    deregisters = env.scoreboard.deregisters;
    disable_link(LINK);
    tb_info($sformatf("%s: CTRL.ENABLE 0 from %0d clocks after the ranging GATE", label, fall_after));
    expect_link_state(LINK, `KD_ST_DRAINING, label);
    refused(label);
    expect_counter(`KD_C_DRAIN_DONE, drains, label);
    if (env.scoreboard.deregisters != deregisters) tb_error($sformatf("%s: DEREGISTER while CTRL.ENABLE is 0", label));

    // the rise lets the DEREGISTER go
    env.clocks(200);
    env.onus[LINK].range_mute = 0;
    sw.write(`KD_A_CTRL, 1);
    wait_deregister(deregisters, deregister_limit(), label, record, found);
    if (!found) return;
    check_deregister(record, LINK, label);
    expect_freed(LINK, drains, drain_seen, label);

    // The attempt from before the removal runs to its time-out, and adding
    // the link before that would make it the attempt of the new add.
    wait_attempt_end(LINK, label);
    if (env.scoreboard.deregisters != deregisters + 1 || ranging_gates(LINK) != 1)
      tb_error($sformatf("%s: %0d DEREGISTER records and %0d ranging GATEs, expected 1 each", label,
                         env.scoreboard.deregisters - deregisters, ranging_gates(LINK)));
    readd(deregisters, label);
  endtask

  // Link 2 carries traffic, and its ONU leaves one window unused. The link
  // is removed while it awaits that window and drains when it retires.
  task automatic removed_enabled();
    string label = "removed while enabled";
    int unsigned traffic_clocks = pick.range(2000, 6000);
    int unsigned from;
    int unsigned drains;
    int drain_seen;
    int unsigned deregisters;
    bit [31:0] retire;
    bit [127:0] record;
    bit found;

    env.onus[LINK].sources[LINK].mode = KD_SRC_ON_OFF;
    env.clocks(traffic_clocks);
    from = env.scoreboard.gates_per_link[LINK];
    env.onus[LINK].mute_windows = 1_000_000;
    wait_gate_count(LINK, from + 1, 400_000);
    if (env.scoreboard.gates_per_link[LINK] == from || !model.awaiting[LINK]) begin
      tb_error($sformatf("%s: no window for link %0d after %0d clocks of traffic", label, LINK, traffic_clocks));
      return;
    end
    retire = model.window_e[LINK] + TIMEOUT;

    drains = model.count[`KD_C_DRAIN_DONE];
    drain_seen = drain_events(LINK);
    deregisters = env.scoreboard.deregisters;
    disable_link(LINK);
    expect_link_state(LINK, `KD_ST_DRAINING, label);
    refused(label);
    env.onus[LINK].mute_windows = 0;
    tb_info($sformatf("%s: refused commit done %0d TQ before the window retires, after %0d clocks of traffic", label,
                      tdiff(retire, env.tb.now), traffic_clocks));
    if (tdiff(retire, env.tb.now) < RETIRE_MARGIN)
      tb_error($sformatf("%s: the refused commit ends %0d TQ before the window retires, less than %0d", label,
                         tdiff(retire, env.tb.now), RETIRE_MARGIN));
    if (env.scoreboard.deregisters != deregisters) tb_error($sformatf("%s: DEREGISTER before the retirement", label));

    // the retirement ends the drain
    wait_deregister(deregisters, 6 * longint'(tdiff(retire, env.tb.now)) + deregister_limit(), label, record, found);
    if (!found) return;
    if (tdiff(env.tb.now, retire) <= 0)
      tb_error($sformatf("%s: DEREGISTER at %0d, before the window retires at %0d", label, env.tb.now, retire));
    check_deregister(record, LINK, label);
    expect_freed(LINK, drains, drain_seen, label);
    readd(deregisters, label);
  endtask

  task automatic body();
    start(TIMEOUT);
    removed_disabled();
    removed_enabled();
    expect_counter(`KD_C_RANGE_FAIL, 0, "at the end");
    expect_counter(`KD_C_COMMIT_ERR, 2, "at the end");

    // a shorter time-out lets the windows retire sooner at the end
    sw.set_param(`KD_GP_MISS_TMO, 600);
    commit_ok();
  endtask
endclass

// LEAVING RANGING OR DRAINING WHILE DISABLED
// Links leave RANGING or DRAINING while CTRL.ENABLE is 0, one round each,
// beside links 0 and 1, which start ACTIVE. Link 2's ONU never answers and
// its last attempt times out while disabled. Link 1 is removed while it
// holds a token, and link 5 after a time load while disabled took its token.
// Link 3 is removed in the pause after an attempt timed out while
// disabled, and then link 0, quarantined by a drift step while link 3 was
// being ranged, is removed too. Until the rise each link keeps its state,
// with no count, event or DEREGISTER, and a commit that gives it another ONU
// and LLID fails with REBIND. After the rise its single DEREGISTER carries
// its own ONU and LLID, and then it is FREE with the count and event of its
// path. Links 0 and 3 get no REGISTER after their removal.
class kd_test_leave_disabled extends kd_test_range_load_disabled;
  localparam int GIVE_UP = 2;
  localparam int HOLDER = 1;
  localparam int PAUSED = 3;
  localparam int RANGED = 4;
  localparam int LOADED = 5;
  localparam int DRIFTED = 0;
  localparam int OTHER_ONU = 6;
  localparam int unsigned TIMEOUT = 1000;
  bit [127:0]      messages[$];       // REGISTER and DEREGISTER records, in transfer order
  longint unsigned message_clocks[$];

  function new(kd_env env);
    super.new(env);
    links = 2;
    watchdog_cycles = 1_000_000;
  endfunction

  // REGISTER AND DEREGISTER RECORDS
  // Sampled after the sink has set tready, so a transfer is seen in the clock
  // before its rising edge.
  task automatic watch_messages();
    virtual kd_stream_if bus = env.gate_bus;
    if (env.map_sink != null) bus = env.map_bus;
    forever begin
      @(negedge env.tb.clk);
      #0.4;
      if (bus.tvalid && bus.tready &&
          (bus.tdata[`KD_G_TYPE] == `KD_GT_REGISTER || bus.tdata[`KD_G_TYPE] == `KD_GT_DEREGISTER)) begin
        messages.push_back(bus.tdata);
        message_clocks.push_back(env.tb.cycle);
      end
    end
  endtask

  function int unsigned messages_after(int link, int kind, longint unsigned clock);
    int unsigned count = 0;
    foreach (messages[i])
      if (messages[i][`KD_G_TYPE] == kind && messages[i][`KD_G_LINK] == link && message_clocks[i] > clock) count++;
    return count;
  endfunction

  // The link's first DEREGISTER after clock, within limit clocks of it
  task automatic wait_deregister(int link, longint unsigned clock, longint unsigned limit, string label,
                                 output bit [127:0] record, output bit found);
    found = 0;
    forever begin
      foreach (messages[i])
        if (!found && messages[i][`KD_G_TYPE] == `KD_GT_DEREGISTER && messages[i][`KD_G_LINK] == link &&
            message_clocks[i] > clock && message_clocks[i] <= clock + limit) begin
          record = messages[i];
          found = 1;
          tb_info($sformatf("%s: DEREGISTER of link %0d %0d clocks after the rise", label, link,
                            message_clocks[i] - clock));
        end
      if (found || env.tb.cycle > clock + limit) break;
      env.clocks(1);
    end
    if (!found) tb_error($sformatf("%s: no DEREGISTER for link %0d within %0d clocks of the rise", label, link, limit));
  endtask

  // The service routine pops every event while the interrupt is high.
  task automatic settle_events();
    env.clocks(100);
    for (int waited = 0; (env.tb.irq || sw.in_service) && waited < 5_000; waited += 10) env.clocks(10);
  endtask

  task automatic add(int link, bit mute);
    kd_source source = new(rand_stream(test_seed, 1000 + link), KD_SRC_SILENT);
    kd_onu onu = env.onu(link, TRUE_RTT, onu_params);
    sw.write_onu(link, onu_params);
    onu.add_link(link, 15'h100 + link, source);
    onu.range_mute = mute;
    sw.write_link(link, link_entry(link, link));
    commit_ok();
  endtask

  task automatic wait_window(int link, int attempt, string label, output bit ok);
    longint unsigned waited = 0;
    while (!(model.range_link == link && model.range_attempts == attempt && model.range_window_valid) &&
           waited < 200_000) begin
      env.clocks(1);
      waited++;
    end
    ok = waited < 200_000;
    if (!ok) tb_error($sformatf("%s: no ranging GATE for attempt %0d of link %0d", label, attempt + 1, link));
  endtask

  task automatic wait_timeout(int unsigned timeouts, string label, output bit ok);
    longint unsigned waited = 0;
    while (model.range_timeouts == timeouts && waited < 100_000) begin
      env.clocks(5);
      waited += 5;
    end
    ok = model.range_timeouts != timeouts;
    if (!ok) tb_error($sformatf("%s: the attempt never timed out", label));
  endtask

  // WHILE DISABLED
  // The link keeps state, nothing of its exit shows, and a commit that gives
  // it another ONU and LLID fails. The shadow entry is then written back.
  task automatic check_held(int link, int state, int unsigned count_before, longint unsigned fall_clock,
                            kd_link_entry_t restore, string label);
    kd_link_entry_t entry = link_entry(link, OTHER_ONU);
    int unsigned errors = model.count[`KD_C_COMMIT_ERR];
    int code = (state == `KD_ST_RANGING) ? `KD_EVC_RANGE_FAIL : `KD_EVC_DRAIN_DONE;
    int index = (state == `KD_ST_RANGING) ? `KD_C_RANGE_FAIL : `KD_C_DRAIN_DONE;
    int cause;

    if (model.state[link] != state)
      tb_error($sformatf("%s: the model holds link %0d in state %0d, expected %0d", label, link, model.state[link],
                         state));
    expect_link_state(link, state, label);
    if (model.count[index] != count_before)
      tb_error($sformatf("%s: the model counts %0d on counter %0d, expected %0d", label, model.count[index], index,
                         count_before));
    expect_counter(index, count_before, label);
    settle_events();
    if (saw_event(code, link)) tb_error($sformatf("%s: event %0d of link %0d while disabled", label, code, link));
    if (messages_after(link, `KD_GT_DEREGISTER, fall_clock) != 0)
      tb_error($sformatf("%s: DEREGISTER of link %0d while disabled", label, link));

    entry.llid = 15'h1f0 + 15'(link);
    sw.write_link(link, entry);
    sw.commit(cause);
    if (cause != `KD_CE_REBIND)
      tb_error($sformatf("%s: rebinding commit of link %0d ends with cause %0d, expected REBIND", label, link, cause));
    expect_counter(`KD_C_COMMIT_ERR, errors + 1, label);
    sw.write_link(link, restore);
    expect_link_state(link, state, label);
  endtask

  // AFTER THE RISE
  task automatic rise(output longint unsigned rise_clock);
    env.clocks(pick.range(200, 1_000));
    sw.write(`KD_A_CTRL, 1);
    rise_clock = sw.response_clock;
  endtask

  // One DEREGISTER with the link's own ONU and LLID, then FREE with the
  // event of its path. The caller checks the count.
  task automatic check_left(int link, int code, longint unsigned rise_clock, string label);
    bit [127:0] record;
    bit found;

    // nothing bounds the take, so the limit is loose
    wait_deregister(link, rise_clock, 4 * register_limit() + 2_000, label, record, found);
    if (!found) return;
    if (record[`KD_G_LLID] != 15'h100 + link || record[`KD_G_ONU] != link)
      tb_error($sformatf("%s: DEREGISTER of link %0d carries LLID 0x%0x ONU %0d, expected LLID 0x%0x ONU %0d", label,
                         link, record[`KD_G_LLID], record[`KD_G_ONU], 15'h100 + link, link));
    env.clocks(300);
    expect_link_state(link, `KD_ST_FREE, label);
    settle_events();
    if (!saw_event(code, link)) tb_error($sformatf("%s: no event %0d for link %0d", label, code, link));
    if (messages_after(link, `KD_GT_DEREGISTER, rise_clock - 1) != 1)
      tb_error($sformatf("%s: %0d DEREGISTER records for link %0d after the rise", label,
                         messages_after(link, `KD_GT_DEREGISTER, rise_clock - 1), link));
  endtask

  // ROUNDS
  // Ranging gives up while disabled.
  task automatic give_up_round();
    string label = "ranging gives up while disabled";
    int unsigned timeouts;
    int unsigned failed = model.count[`KD_C_RANGE_FAIL];
    longint unsigned fall_clock;
    longint unsigned rise_clock;
    bit ok;

    add(GIVE_UP, 1);
    wait_window(GIVE_UP, model.gp(`KD_GP_RETRIES), label, ok);
    if (!ok) return;
    timeouts = model.range_timeouts;
    sw.write(`KD_A_CTRL, 0);
    fall_clock = sw.response_clock;
    if (model.range_timeouts != timeouts || model.range_link != GIVE_UP) begin
      tb_error($sformatf("%s: the last attempt of link %0d ended before the fall", label, GIVE_UP));
      return;
    end
    wait_timeout(timeouts, label, ok);
    if (!ok) return;
    env.clocks(300);
    check_held(GIVE_UP, `KD_ST_RANGING, failed, fall_clock, link_entry(GIVE_UP, GIVE_UP), label);
    rise(rise_clock);
    check_left(GIVE_UP, `KD_EVC_RANGE_FAIL, rise_clock, label);
    expect_counter(`KD_C_RANGE_FAIL, failed + 1, label);
    // later commits leave it FREE
    sw.write_link(GIVE_UP, link_entry(GIVE_UP, GIVE_UP, 0));
  endtask

  // An ACTIVE link removed while it holds a token. Its REPORT is dropped
  // while disabled and the RETIRE of its window waits for the rise, so the
  // token closes only then.
  task automatic holder_round();
    string label = "ACTIVE link with a token removed while disabled";
    int unsigned drained = model.count[`KD_C_DRAIN_DONE];
    longint unsigned fall_clock;
    longint unsigned rise_clock;
    bit [31:0] retired_by;

    wait_gates(HOLDER, 2, 100_000);
    sw.write(`KD_A_CTRL, 0);
    fall_clock = sw.response_clock;
    if (!model.busy[HOLDER] && !model.awaiting[HOLDER]) begin
      tb_error($sformatf("%s: link %0d holds no token at the fall", label, HOLDER));
      return;
    end
    sw.write_link(HOLDER, link_entry(HOLDER, HOLDER, 0));
    commit_ok();
    env.clocks(300);
    expect_link_state(HOLDER, `KD_ST_DRAINING, label);

    for (int waited = 0; model.busy[HOLDER] && waited < 50_000; waited += 10) env.clocks(10);
    retired_by = model.window_e[HOLDER] + model.gp(`KD_GP_RX_TOL) + TIMEOUT + 300;
    while (tdiff(env.tb.now, retired_by) < 0) env.clocks(50);
    check_held(HOLDER, `KD_ST_DRAINING, drained, fall_clock, link_entry(HOLDER, HOLDER, 0), label);
    rise(rise_clock);
    check_left(HOLDER, `KD_EVC_DRAIN_DONE, rise_clock, label);
    expect_counter(`KD_C_DRAIN_DONE, drained + 1, label);
  endtask

  // A link ranged while disabled holds no token, because its START waits for
  // the rise, so its drain has nothing to wait for.
  task automatic ranged_round();
    string label = "link ranged and removed while disabled";
    int unsigned drained = model.count[`KD_C_DRAIN_DONE];
    longint unsigned fall_clock;
    longint unsigned rise_clock;
    bit ok;

    add(RANGED, 0);
    wait_window(RANGED, 0, label, ok);
    if (!ok) return;
    sw.write(`KD_A_CTRL, 0);
    fall_clock = sw.response_clock;
    if (model.state[RANGED] != `KD_ST_RANGING) begin
      tb_error($sformatf("%s: link %0d ranged before the fall", label, RANGED));
      return;
    end
    wait_state(RANGED, `KD_ST_ACTIVE, 50_000, label);
    settle_events();
    check_ranged(RANGED, TRUE_RTT);

    sw.write_link(RANGED, link_entry(RANGED, RANGED, 0));
    commit_ok();
    env.clocks(300);
    check_held(RANGED, `KD_ST_DRAINING, drained, fall_clock, link_entry(RANGED, RANGED, 0), label);
    rise(rise_clock);
    check_left(RANGED, `KD_EVC_DRAIN_DONE, rise_clock, label);
    expect_counter(`KD_C_DRAIN_DONE, drained + 1, label);
  endtask

  // An ACTIVE link whose token a time load took while disabled. Its START
  // waits for the rise, so its drain has nothing to wait for.
  task automatic loaded_round();
    string label = "ACTIVE link removed after a time load while disabled";
    int unsigned drained = model.count[`KD_C_DRAIN_DONE];
    longint unsigned fall_clock;
    longint unsigned rise_clock;

    add(LOADED, 0);
    wait_state(LOADED, `KD_ST_ACTIVE, 100_000, label);
    wait_gates(LOADED, 2, 100_000);
    sw.write(`KD_A_CTRL, 0);
    fall_clock = sw.response_clock;
    for (int waited = 0; model.busy[LOADED] && waited < 50_000; waited += 10) env.clocks(10);
    env.clocks(pick.range(50, 500));
    time_load(env.tb.now - pick.range(2_000, 5_000));
    if (model.busy[LOADED] || model.awaiting[LOADED]) begin
      tb_error($sformatf("%s: link %0d holds a token after the load", label, LOADED));
      return;
    end

    sw.write_link(LOADED, link_entry(LOADED, LOADED, 0));
    commit_ok();
    env.clocks(300);
    check_held(LOADED, `KD_ST_DRAINING, drained, fall_clock, link_entry(LOADED, LOADED, 0), label);
    rise(rise_clock);
    check_left(LOADED, `KD_EVC_DRAIN_DONE, rise_clock, label);
    expect_counter(`KD_C_DRAIN_DONE, drained + 1, label);
  endtask

  // A RANGING link removed between attempts, then a QUARANTINED link removed
  // while the first one's drain waits. An attempt of the ranging link times
  // out while disabled and its retry waits for the rise. The QUARANTINED
  // link waits behind that ranging and then for the rise. Its REPORT closed
  // its token, so its drain has nothing to wait for.
  task automatic paused_round();
    string label = "RANGING link removed between attempts while disabled";
    string drifted_label = "QUARANTINED link removed while disabled";
    int unsigned drained = model.count[`KD_C_DRAIN_DONE];
    int unsigned failed = model.count[`KD_C_RANGE_FAIL];
    int unsigned timeouts;
    longint unsigned fall_clock;
    longint unsigned removed_clock;
    longint unsigned rise_clock;
    bit ok;

    // A framed link is polled once a frame, so the quarantine can outlast
    // the first attempt, and the retries keep the ranging unit busy.
    sw.set_param(`KD_GP_RETRIES, 3);
    add(PAUSED, 1);
    wait_window(PAUSED, 0, label, ok);
    if (!ok) return;

    // a drift step past DRIFT_LIMIT quarantines DRIFTED
    env.onus[DRIFTED].rtt_nominal -= 24;
    env.onus[DRIFTED].rtt = env.onus[DRIFTED].rtt_nominal;
    wait_state(DRIFTED, `KD_ST_QUARANTINED, 50_000, drifted_label);
    sw.write(`KD_A_CTRL, 0);
    fall_clock = sw.response_clock;
    timeouts = model.range_timeouts;
    if (model.range_link != PAUSED || model.range_quitting) begin
      tb_error($sformatf("%s: the ranging of link %0d ended before the fall", label, PAUSED));
      return;
    end
    if (model.range_register_seen || model.range_window_valid) begin
      wait_timeout(timeouts, label, ok);
      if (!ok) return;
    end
    // past the longest backoff
    env.clocks(((1 << model.gp(`KD_GP_BACKOFF)) * 16 + 2) / 3 + pick.range(50, 500));
    if (model.range_link != PAUSED || model.range_quitting || model.range_register_seen ||
        model.range_window_valid) begin
      tb_error($sformatf("%s: link %0d is not between two attempts", label, PAUSED));
      return;
    end
    tb_info($sformatf("%s: link %0d removed after %0d attempts", label, PAUSED, model.range_attempts));
    expect_link_state(DRIFTED, `KD_ST_QUARANTINED, drifted_label);

    removed_clock = env.tb.cycle;
    sw.write_link(PAUSED, link_entry(PAUSED, PAUSED, 0));
    commit_ok();
    env.clocks(300);
    check_held(PAUSED, `KD_ST_DRAINING, drained, fall_clock, link_entry(PAUSED, PAUSED, 0), label);
    sw.write_link(DRIFTED, link_entry(DRIFTED, DRIFTED, 0));
    commit_ok();
    env.clocks(300);
    check_held(DRIFTED, `KD_ST_DRAINING, drained, fall_clock, link_entry(DRIFTED, DRIFTED, 0), drifted_label);
    rise(rise_clock);
    check_left(DRIFTED, `KD_EVC_DRAIN_DONE, rise_clock, drifted_label);
    check_left(PAUSED, `KD_EVC_DRAIN_DONE, rise_clock, label);
    expect_counter(`KD_C_DRAIN_DONE, drained + 2, label);
    if (messages_after(PAUSED, `KD_GT_REGISTER, removed_clock) != 0)
      tb_error($sformatf("%s: REGISTER of link %0d after its removal", label, PAUSED));
    if (messages_after(DRIFTED, `KD_GT_REGISTER, removed_clock) != 0)
      tb_error($sformatf("%s: REGISTER of link %0d after its removal", drifted_label, DRIFTED));
    expect_counter(`KD_C_RANGE_FAIL, failed, label);
    if (saw_event(`KD_EVC_RANGE_FAIL, PAUSED)) tb_error($sformatf("%s: RANGE_FAIL event of link %0d", label, PAUSED));
  endtask

  task automatic bring_up();
    sw.set_param(`KD_GP_MISS_TMO, TIMEOUT);
    sw.set_param(`KD_GP_BACKOFF, 4);
    sw.set_param(`KD_GP_RETRIES, 1);
    start_links();
    fork
      watch_messages();
    join_none
  endtask

  task automatic body();
    bring_up();
    give_up_round();
    holder_round();
    loaded_round();
    paused_round();
  endtask
endclass

// VALID ANSWER WHILE DISABLED
// Link 4's ONU answers its ranging window while CTRL.ENABLE is 0. The link
// must become ACTIVE with its RTT before the rise, and it is then removed and
// its drain held until the rise as in leave_disabled.
class kd_test_range_ack_disabled extends kd_test_leave_disabled;
  function new(kd_env env);
    super.new(env);
  endfunction

  task automatic body();
    bring_up();
    ranged_round();
  endtask
endclass

// TEST SELECTION
function automatic kd_test_base create_test_discovery(string name, kd_env env);
  case (name)
    "disc_overlap_windows":     begin kd_test_disc_overlap t = new(env, 16); return t; end
    "disc_overlap_windows_256": begin kd_test_disc_overlap t = new(env, 256); return t; end
    "commit_in_ranging":        begin kd_test_commit_in_ranging t = new(env); return t; end
    "bmon_close_windows":       begin kd_test_bmon_close t = new(env); return t; end
    "bmon_list_full":           begin kd_test_bmon_list_full t = new(env); return t; end
    "miss_saturation":          begin kd_test_miss_saturation t = new(env); return t; end
    "disable_in_ranging":       begin kd_test_disable_in_ranging t = new(env); return t; end
    "disc_place_at_load":       begin kd_test_disc_place_at_load t = new(env); return t; end
    "disc_drop_sweep":          begin kd_test_disc_drop_sweep t = new(env); return t; end
    "commit_at_register":       begin kd_test_commit_at_register t = new(env); return t; end
    "commit_behind_disc":       begin kd_test_commit_behind_disc t = new(env); return t; end
    "range_ack_edges":          begin kd_test_range_ack_edges t = new(env); return t; end
    "range_rtt_race":           begin kd_test_range_rtt_race t = new(env); return t; end
    "range_ctx_congest":        begin kd_test_range_ctx_congest t = new(env); return t; end
    "range_stale_ack":          begin kd_test_range_stale_ack t = new(env); return t; end
    "range_load_disabled":      begin kd_test_range_load_disabled t = new(env); return t; end
    "range_load_meets_ack":     begin kd_test_range_load_meets_ack t = new(env); return t; end
    "drain_disabled":           begin kd_test_drain_disabled t = new(env); return t; end
    "drain_reenable":           begin kd_test_drain_reenable t = new(env); return t; end
    "leave_disabled":           begin kd_test_leave_disabled t = new(env); return t; end
    "range_ack_disabled":       begin kd_test_range_ack_disabled t = new(env); return t; end
    default:                    return null;
  endcase
endfunction
