// RECOVERY TEST BASE
// Links on one ONU each with on-off traffic, RTT drift and m_gate
// backpressure around every fault.
class kd_test_recovery extends kd_test_base;
  int          links = 4;
  int unsigned rtt_low = 300;
  int unsigned rtt_high = 600;
  int unsigned gmax = 1000;

  function new(kd_env env);
    super.new(env);
    watchdog_cycles = 3_000_000;
    model.retire_wait = 1;
    // a commit waits up to two polling cycles of several thousand TQ
    sw.commit_polls = 40_000;
  endfunction

  task automatic start_traffic();
    set_timing(200, 700, 256, 64);
    sw.set_param(`KD_GP_GMAX, gmax);
    setup_links(links, 1, rtt_low, rtt_high, KD_SRC_ON_OFF);
    foreach (env.onus[i]) if (env.onus[i] != null) env.onus[i].drift_permille = 100;
    env.sink.stall_permille = 4;
    enable();
    commit_ok();
    wait_active(links, 1_000_000);
  endtask

  // Longest polling cycle of the links set up: every link at GMAX with its
  // overheads, plus the time from a request to its window.
  function int unsigned cycle_bound();
    kd_onu_entry_t o = onu_params;
    return links * (gmax + o.laser_on + o.sync + o.report + o.laser_off + o.guard) +
        model.gp(`KD_GP_GATE_LEAD) + model.gp(`KD_GP_RTT_MAX);
  endfunction

  function bit saw_event(int code, int id);
    foreach (sw.events_popped[i])
      if (sw.events_popped[i][`KD_EV_CODE] == code && sw.events_popped[i][`KD_EV_ID] == id) return 1;
    return 0;
  endfunction

  function bit [31:0] event_word(int code, int id);
    foreach (sw.events_popped[i])
      if (sw.events_popped[i][`KD_EV_CODE] == code && sw.events_popped[i][`KD_EV_ID] == id)
        return sw.events_popped[i];
    return 0;
  endfunction

  task automatic expect_counter(int index, bit [31:0] expected, string label);
    bit [31:0] value;
    read_counter(index, value);
    if (value != expected) tb_error($sformatf("%s: counter %0d reads %0d, expected %0d", label, index, value, expected));
  endtask

  task automatic wait_gate_count(int link, int unsigned count, longint unsigned limit);
    longint unsigned waited = 0;
    while (env.scoreboard.gates_per_link[link] < count && waited < limit) begin
      env.clocks(10);
      waited += 10;
    end
  endtask

  task automatic wait_count(int index, int unsigned value, longint unsigned limit, string label);
    longint unsigned waited = 0;
    while (model.count[index] < value && waited < limit) begin
      env.clocks(10);
      waited += 10;
    end
    if (model.count[index] < value) tb_error($sformatf("%s: model counter %0d stays at %0d", label, index, model.count[index]));
  endtask

  task automatic wait_state(int link, int state, longint unsigned limit, string label);
    longint unsigned waited = 0;
    while (model.state[link] != state && waited < limit) begin
      env.clocks(50);
      waited += 50;
    end
    if (model.state[link] != state) tb_error($sformatf("%s: link %0d in state %0d", label, link, model.state[link]));
  endtask

  task automatic expect_link_state(int link, int state, string label);
    bit [31:0] words[4];
    bit [31:0] status;
    bit [31:0] dynamic;
    sw.read_link(link, 1, words, status, dynamic);
    if (status[2:0] != state) tb_error($sformatf("%s: LINK_STATUS of link %0d reads state %0d, expected %0d", label, link, status[2:0], state));
  endtask

  task automatic read_blocked(output bit [127:0] blocked);
    for (int k = 0; k < 4; k++) begin
      bit [31:0] word;
      sw.read(`KD_A_ONU_BLOCKED0 + 12'(4 * k), word);
      blocked[32*k+:32] = word;
    end
  endtask

  // Waits until the link has a GATE in flight towards its ONU and returns
  // the window the ONU is about to answer.
  task automatic next_window(int link, output bit [31:0] s, output bit [31:0] e);
    int unsigned from = env.scoreboard.gates_per_link[link];
    wait_gate_count(link, from + 1, 400_000);
    s = model.window_s[link];
    e = model.window_e[link];
  endtask

  function kd_upstream record_at(int kind, int link, bit [31:0] start, bit [31:0] length);
    kd_upstream item = new();
    item.arrival = start;
    item.burst_end = start + length;
    item.injected = 1;
    item.record = 0;
    item.record[`KD_B_TYPE] = 4'(kind);
    item.record[`KD_B_LINK] = 8'(link);
    item.record[`KD_B_START] = start;
    item.record[`KD_B_END] = start + length;
    return item;
  endfunction
endclass

// REPORT LOST AFTER AN ON-TIME BURST
// The window retires at E + MISS_TIMEOUT and its RETIRE re-poll grants the
// link again. A drift step past RX_TOLERANCE then puts a REPORT outside its
// window, with the same outcome and a late burst.
class kd_test_drop_report extends kd_test_recovery;
  function new(kd_env env);
    super.new(env);
    // the guard keeps a burst moved by the drift step clear of the next one
    onu_params.guard = 64;
  endfunction

  task automatic regrant(int link, bit [31:0] e, string label);
    int unsigned from = env.scoreboard.gates_per_link[link];
    bit [31:0] bound = e + model.gp(`KD_GP_MISS_TMO) + cycle_bound();
    wait_gate_count(link, from + 1, 400_000);
    if (env.scoreboard.gates_per_link[link] == from) begin
      tb_error($sformatf("%s: link %0d never granted again", label, link));
      return;
    end
    if (tdiff(env.tb.now, e + model.gp(`KD_GP_MISS_TMO)) <= 0)
      tb_error($sformatf("%s: link %0d granted at %0d before its window ending %0d retired", label, link, env.tb.now, e));
    if (tdiff(env.tb.now, bound) > 0)
      tb_error($sformatf("%s: link %0d granted at %0d, later than %0d", label, link, env.tb.now, bound));
    tb_info($sformatf("%s: link %0d granted again %0d TQ after its window", label, link, tdiff(env.tb.now, e)));
  endtask

  task automatic body();
    bit [31:0] s;
    bit [31:0] e;
    int unsigned ok_before;
    int unsigned retired_before;
    int unsigned late_before;
    int unsigned step;
    kd_onu onu;

    start_traffic();
    env.clocks(20_000);

    // REPORT lost, burst on time
    repeat (3) begin
      ok_before = env.scoreboard.bmon.on_time;
      retired_before = model.retires_served;
      env.mac.drop_link = 1;
      while (env.mac.drop_link >= 0) env.clocks(5);
      e = model.window_e[1];
      regrant(1, e, "lost REPORT");
      if (model.retires_served == retired_before) tb_error("no RETIRE re-poll was accepted");
      if (env.scoreboard.bmon.on_time == ok_before) tb_error("the burst of the lost REPORT was not on time");
      env.clocks(5_000);
    end
    expect_counter(`KD_C_BURST_MISS, model.count[`KD_C_BURST_MISS], "after lost REPORTs");
    if (model.count[`KD_C_BURST_MISS] != 0) tb_error("a window without its REPORT counted a miss");
    expect_counter(`KD_C_REPOLL, model.count[`KD_C_REPOLL], "after lost REPORTs");

    // drift step that moves the REPORT past E + RX_TOLERANCE
    onu = env.onus[2];
    onu.drift_permille = 0;
    step = model.gp(`KD_GP_RX_TOL) + onu_params.report + 10;
    late_before = env.scoreboard.bmon.late;
    onu.rtt_nominal += step;
    onu.rtt = onu.rtt_nominal;
    next_window(2, s, e);
    regrant(2, e, "drift step");
    if (env.scoreboard.bmon.late == late_before) tb_error("the burst after the drift step was not late");
    if (model.count[`KD_C_DROP_WINDOW] == 0) tb_error("the REPORT after the drift step was not dropped as DROP_WINDOW");
    expect_counter(`KD_C_DROP_WINDOW, model.count[`KD_C_DROP_WINDOW], "after the drift step");

    // the late windows quarantine the link, and reranging takes the new RTT
    wait_count(`KD_C_MISS_QUAR, 1, 400_000, "drift step");
    wait_state(2, `KD_ST_ACTIVE, 400_000, "reranging");
    wait_gates(2, 3, 200_000);
    if (model.rtt[2] < onu.rtt - 4 || model.rtt[2] > onu.rtt + 4)
      tb_error($sformatf("link 2 reranged to RTT %0d, true RTT %0d", model.rtt[2], onu.rtt));
    env.clocks(10_000);
  endtask
endclass

// MISSES UP TO QUARANTINE
// An ONU stops answering for MISS_LIMIT + 1 windows. The link is quarantined,
// reranged and polled again. A second ONU also ignores its ranging GATEs, so
// its reranging fails after RANGE_RETRIES and the link is deregistered.
class kd_test_miss_quarantine extends kd_test_recovery;
  function new(kd_env env);
    super.new(env);
    links = 5;
  endfunction

  task automatic body();
    bit [31:0] value;
    int unsigned limit;
    bit [31:0] word;
    int unsigned range_ok;
    int unsigned range_fail;

    sw.set_param(`KD_GP_RETRIES, 1);
    start_traffic();
    env.clocks(20_000);
    limit = model.gp(`KD_GP_MISS_LIMIT);
    range_ok = model.count[`KD_C_RANGE_OK];

    // quarantine, reranging, back to ACTIVE
    env.onus[3].mute_windows = limit + 1;
    wait_count(`KD_C_MISS_QUAR, 1, 400_000, "muted ONU");
    if (model.miss[3] != limit + 1) tb_error($sformatf("link 3 quarantined at miss count %0d", model.miss[3]));
    wait_state(3, `KD_ST_ACTIVE, 400_000, "reranging");
    wait_gates(3, 3, 200_000);
    expect_counter(`KD_C_MISS_QUAR, 1, "muted ONU");
    expect_counter(`KD_C_BURST_MISS, limit + 1, "muted ONU");
    expect_counter(`KD_C_RANGE_OK, range_ok + 1, "reranging");
    if (model.count[`KD_C_BURST_MISS] != limit + 1) tb_error("model counts a different number of misses");
    env.clocks(2_000);
    word = event_word(`KD_EVC_MISS_QUAR, 3);
    if (word == 0) tb_error("no MISS_QUAR event for link 3");
    else if (word[`KD_EV_INFO] != limit + 1) tb_error($sformatf("MISS_QUAR event info %0d", word[`KD_EV_INFO]));
    if (!saw_event(`KD_EVC_RANGED, 3)) tb_error("no RANGED event for link 3");
    if (sw.irq_seen[`KD_IRQ_QUARANTINE] == 0) tb_error("QUARANTINE interrupt not raised");
    expect_link_state(3, `KD_ST_ACTIVE, "reranged");

    // reranging that fails
    range_fail = model.count[`KD_C_RANGE_FAIL];
    env.onus[4].range_mute = 1;
    env.onus[4].mute_windows = limit + 1;
    wait_count(`KD_C_MISS_QUAR, 2, 400_000, "second muted ONU");
    wait_state(4, `KD_ST_FREE, 600_000, "failed reranging");
    env.clocks(2_000);
    expect_counter(`KD_C_MISS_QUAR, 2, "second muted ONU");
    expect_counter(`KD_C_RANGE_FAIL, range_fail + 1, "failed reranging");
    if (!saw_event(`KD_EVC_RANGE_FAIL, 4)) tb_error("no RANGE_FAIL event for link 4");
    if (env.scoreboard.deregisters == 0) tb_error("no DEREGISTER after the failed reranging");
    expect_link_state(4, `KD_ST_FREE, "failed reranging");
    env.clocks(20_000);
  endtask
endclass

// EARLY AND LATE BURSTS
// Bursts off their start by more than RX_TOLERANCE count a miss each, fewer
// than MISS_LIMIT in a row, and an on-time burst clears the count.
class kd_test_early_late extends kd_test_recovery;
  function new(kd_env env);
    super.new(env);
  endfunction

  task automatic run_shift(int link, int shift, int unsigned windows);
    int unsigned from = env.scoreboard.gates_per_link[link];
    bit [31:0] e;
    env.onus[link].tx_shift = shift;
    env.onus[link].shift_windows = windows;
    wait_gate_count(link, from + windows + 1, 400_000);
    // the on-time window just sent must have its segment judged
    e = model.window_e[link];
    while (tdiff(env.tb.now, e + 50) < 0) env.clocks(20);
  endtask

  task automatic body();
    int unsigned limit;
    int tolerance;
    int unsigned early_before;
    int unsigned late_before;

    start_traffic();
    // without drift every burst lands exactly tx_shift off its start
    foreach (env.onus[i]) if (env.onus[i] != null) env.onus[i].drift_permille = 0;
    env.clocks(20_000);
    limit = model.gp(`KD_GP_MISS_LIMIT);
    tolerance = model.gp(`KD_GP_RX_TOL);

    for (int round = 0; round < 3; round++) begin
      early_before = model.count[`KD_C_BURST_EARLY];
      late_before = model.count[`KD_C_BURST_LATE];
      run_shift(1, -(tolerance + 1 + round), limit);
      if (model.miss[1] != 0) tb_error($sformatf("miss count %0d after an on-time burst", model.miss[1]));
      run_shift(2, tolerance + 1 + 3 * round, limit);
      if (model.miss[2] != 0) tb_error($sformatf("miss count %0d after an on-time burst", model.miss[2]));
      if (model.count[`KD_C_BURST_EARLY] != early_before + limit)
        tb_error($sformatf("%0d early bursts, expected %0d", model.count[`KD_C_BURST_EARLY] - early_before, limit));
      if (model.count[`KD_C_BURST_LATE] != late_before + limit)
        tb_error($sformatf("%0d late bursts, expected %0d", model.count[`KD_C_BURST_LATE] - late_before, limit));
      expect_counter(`KD_C_BURST_EARLY, model.count[`KD_C_BURST_EARLY], "early bursts");
      expect_counter(`KD_C_BURST_LATE, model.count[`KD_C_BURST_LATE], "late bursts");
    end

    // a shift of exactly RX_TOLERANCE is on time
    early_before = model.count[`KD_C_BURST_EARLY];
    late_before = model.count[`KD_C_BURST_LATE];
    run_shift(3, tolerance, 4);
    run_shift(0, -tolerance, 4);
    if (model.count[`KD_C_BURST_EARLY] != early_before || model.count[`KD_C_BURST_LATE] != late_before)
      tb_error("a burst off by RX_TOLERANCE was judged early or late");
    expect_counter(`KD_C_MISS_QUAR, 0, "misses below the limit");
    expect_counter(`KD_C_BURST_OK, model.count[`KD_C_BURST_OK], "on-time bursts");
    for (int i = 0; i < links; i++) if (model.state[i] != `KD_ST_ACTIVE) tb_error($sformatf("link %0d left ACTIVE", i));
    env.clocks(10_000);
  endtask
endclass

// ROGUE ONU
// A segment from a link that has no window, over another ONU's window, blocks
// its ONU. Its other link is then never granted until ONU_UNBLOCK. An
// undecoded segment raises the alarm with ONU 0xFF and blocks nothing.
class kd_test_rogue_block extends kd_test_recovery;
  localparam int ROGUE_ONU = 4;
  localparam int ROGUE_LINK = 4;         // the rogue ONU's enabled link
  localparam int SILENT_LINK = 5;

  function new(kd_env env);
    super.new(env);
    links = 5;
  endfunction

  function kd_upstream segment(int link, bit unknown, bit [31:0] start, bit [31:0] length);
    kd_upstream item = new();
    item.arrival = start;
    item.burst_end = start + length;
    item.injected = 1;
    item.record = 0;
    item.record[`KD_B_TYPE] = `KD_BT_BURST;
    item.record[`KD_B_UNKNOWN] = unknown;
    item.record[`KD_B_LINK] = 8'(link);
    item.record[`KD_B_START] = start;
    item.record[`KD_B_END] = start + length;
    return item;
  endfunction

  task automatic body();
    bit [31:0] s;
    bit [31:0] e;
    bit [127:0] blocked;
    int unsigned granted;
    int unsigned rogue_before;
    kd_link_entry_t silent;

    // the silent link is known to the MAC and the block, and never enabled
    silent = link_entry(SILENT_LINK, ROGUE_ONU, 0);
    sw.write_link(SILENT_LINK, silent);
    start_traffic();
    env.clocks(20_000);

    // decoded rogue over the window of link 1
    next_window(1, s, e);
    env.mac.push_burst(segment(SILENT_LINK, 0, s + (e - s) / 2, 8));
    while (env.scoreboard.bmon.rogues == 0 && tdiff(env.tb.now, e + 200) < 0) env.clocks(10);
    if (env.scoreboard.bmon.rogues == 0) tb_error("rogue segment not received");
    env.clocks(300);
    granted = env.scoreboard.gates_per_link[ROGUE_LINK];
    if (!model.blocked[ROGUE_ONU]) tb_error("model did not block the rogue ONU");
    read_blocked(blocked);
    if (blocked != (128'd1 << ROGUE_ONU)) tb_error($sformatf("ONU_BLOCKED reads 0x%032x", blocked));
    expect_counter(`KD_C_ROGUE, 1, "decoded rogue");

    // nothing for the blocked ONU, everything for the others
    env.clocks(25_000);
    if (env.scoreboard.gates_per_link[ROGUE_LINK] != granted)
      tb_error($sformatf("blocked link %0d granted %0d times", ROGUE_LINK, env.scoreboard.gates_per_link[ROGUE_LINK] - granted));
    if (!saw_event(`KD_EVC_ROGUE, ROGUE_ONU)) tb_error("no ROGUE event naming the rogue ONU");
    if (sw.irq_seen[`KD_IRQ_ROGUE] == 0) tb_error("ROGUE interrupt not raised");
    expect_link_state(ROGUE_LINK, `KD_ST_ACTIVE, "blocked");
    for (int i = 0; i < 4; i++) wait_gates(i, 2, 100_000);

    // unblock restores polling
    sw.write(`KD_A_ONU_UNBLOCK, ROGUE_ONU);
    model.unblock(ROGUE_ONU, env.tb.now);
    read_blocked(blocked);
    if (blocked != 0) tb_error($sformatf("ONU_BLOCKED reads 0x%032x after ONU_UNBLOCK", blocked));
    wait_gates(ROGUE_LINK, 3, 200_000);

    // undecoded segment over the window of link 2
    rogue_before = env.scoreboard.bmon.rogues;
    next_window(2, s, e);
    env.mac.push_burst(segment(8'hff, 1, s + (e - s) / 2, 8));
    while (env.scoreboard.bmon.rogues == rogue_before && tdiff(env.tb.now, e + 200) < 0) env.clocks(10);
    env.clocks(300);
    expect_counter(`KD_C_ROGUE, 2, "undecoded rogue");
    read_blocked(blocked);
    if (blocked != 0) tb_error($sformatf("ONU_BLOCKED reads 0x%032x after an undecoded rogue", blocked));
    env.clocks(3_000);
    if (!saw_event(`KD_EVC_ROGUE, 8'hff)) tb_error("no ROGUE event with ONU 0xFF");
    for (int i = 0; i < links; i++) wait_gates(i, 2, 100_000);
  endtask
endclass

// DISCOVERY WITH COLLISIONS
// Unregistered ONUs answer discovery windows at random offsets, collide and
// back off until each has registered. Software reads the registration FIFO,
// adds a link per ONU and every one is ranged.
class kd_test_discovery extends kd_test_recovery;
  localparam int unsigned PERIOD = 6000;
  localparam int NEW_ONUS = 5;
  localparam int FIRST_ONU = 10;
  localparam int FIRST_LINK = 8;

  function new(kd_env env);
    super.new(env);
    links = 2;
    // The next window must not be placed before the REGISTER_REQs of the
    // one before have arrived, or they are judged against it and dropped.
    gmax = 300;
  endfunction

  task automatic body();
    bit [31:0] value;
    bit [31:0] t0;
    bit [31:0] data[3];
    int unsigned from;
    int unsigned found;
    int unsigned coll_before;
    int onu_of_mac[bit [47:0]];
    bit [31:0] malf;
    bit [31:0] window;

    // a narrow spread and close RTTs make most answers collide
    sw.set_param(`KD_GP_DISC_SPREAD, 40);
    start_traffic();
    env.clocks(5_000);
    for (int k = 0; k < NEW_ONUS; k++) begin
      kd_onu onu = env.onu(FIRST_ONU + k, env.rng.range(400, 440), onu_params);
      onu.discovering = 1;
      onu.mac_address = 48'h0200_5a00_0000 + 48'(k * 257 + 1);
      onu_of_mac[onu.mac_address] = FIRST_ONU + k;
    end

    // discovery on until every ONU has answered alone
    from = env.scoreboard.disc_windows;
    sw.set_param(`KD_GP_DISC_PERIOD, PERIOD);
    commit_ok();
    t0 = env.tb.now;
    while (env.scoreboard.disc_requests < NEW_ONUS && tdiff(env.tb.now, t0) < 120 * PERIOD) env.clocks(200);
    while (queued_request()) env.clocks(20);
    env.clocks(200);
    tb_info($sformatf("%0d discovery windows, %0d collisions, %0d REGISTER_REQs", env.scoreboard.disc_windows - from,
                      env.scoreboard.disc_collisions, env.scoreboard.disc_requests));
    if (env.scoreboard.disc_requests < NEW_ONUS) tb_error("not every ONU answered alone");
    if (env.scoreboard.disc_collisions == 0) tb_error("no discovery collision happened");
    if (env.scoreboard.bmon.collisions != env.scoreboard.disc_collisions)
      tb_error($sformatf("%0d collision segments sent, %0d judged in a discovery window", env.scoreboard.disc_collisions,
                         env.scoreboard.bmon.collisions));
    expect_counter(`KD_C_DISC_COLL, model.count[`KD_C_DISC_COLL], "collisions");
    expect_counter(`KD_C_DISC_OPEN, model.count[`KD_C_DISC_OPEN], "windows");
    check_gaps(from);

    // software drains the FIFO and adds a link per ONU
    sw.read(`KD_A_REGF_STATUS, value);
    if (value[4:0] != NEW_ONUS) tb_error($sformatf("REGF_STATUS reads %0d, expected %0d", value[4:0], NEW_ONUS));
    found = 0;
    repeat (value[4:0]) begin
      bit [47:0] mac;
      int index;
      for (int w = 0; w < 3; w++) sw.read(`KD_A_REGF_DATA0 + 12'(4 * w), data[w]);
      mac = {data[1][15:0], data[0]};
      if (!onu_of_mac.exists(mac)) begin
        tb_error($sformatf("registration FIFO holds unknown MAC %012x", mac));
        continue;
      end
      index = onu_of_mac[mac];
      if (data[1][31:16] != env.onus[index].rtt)
        tb_error($sformatf("ONU %0d registered with RTT %0d, true RTT %0d", index, data[1][31:16], env.onus[index].rtt));
      onu_of_mac.delete(mac);
      found++;
      begin
        kd_source source = new(rand_stream(test_seed, 2000 + index), KD_SRC_ON_OFF);
        int link = FIRST_LINK + index - FIRST_ONU;
        sw.write_onu(index, onu_params);
        env.onus[index].add_link(link, 15'h100 + link, source);
        sw.write_link(link, link_entry(link, index));
      end
    end
    if (found != NEW_ONUS) tb_error($sformatf("%0d of %0d ONUs found in the registration FIFO", found, NEW_ONUS));
    commit_ok();
    wait_active(links + NEW_ONUS, 1_500_000);
    for (int k = 0; k < NEW_ONUS; k++) wait_gates(FIRST_LINK + k, 2, 200_000);

    // REGISTER_REQs outside the last window and with a negative RTT
    from = env.scoreboard.disc_windows;
    while (env.scoreboard.disc_windows == from) env.clocks(20);
    env.clocks(50);
    read_counter(`KD_C_DROP_MALF, malf);
    read_counter(`KD_C_DROP_WINDOW, window);
    env.mac.raw.push_back(request(48'h0200_5a00_ff01, model.disc_e + model.gp(`KD_GP_RX_TOL) - 400,
                                  model.disc_e + model.gp(`KD_GP_RX_TOL) + 1));
    env.mac.raw.push_back(request(48'h0200_5a00_ff02, model.disc_s + 20, model.disc_s + 10));
    while (env.mac.raw.size() > 0) env.clocks(10);
    env.clocks(100);
    expect_counter(`KD_C_DROP_WINDOW, window + 1, "REGISTER_REQ after the window");
    expect_counter(`KD_C_DROP_MALF, malf + 1, "REGISTER_REQ before its timestamp");
    sw.read(`KD_A_REGF_STATUS, value);
    if (value[4:0] != 0) tb_error($sformatf("REGF_STATUS reads %0d after dropped REGISTER_REQs", value[4:0]));

    // discovery off before the end
    sw.set_param(`KD_GP_DISC_PERIOD, 0);
    commit_ok();
    env.clocks(10_000);
  endtask

  function bit queued_request();
    foreach (env.mac.reports[i]) if (env.mac.reports[i].record[`KD_R_TYPE] == `KD_RT_REG_REQ) return 1;
    return 0;
  endfunction

  function kd_upstream request(bit [47:0] mac, bit [31:0] stamp, bit [31:0] receive);
    kd_upstream item = new();
    item.record = 0;
    item.record[`KD_R_TYPE] = `KD_RT_REG_REQ;
    item.record[`KD_R_MAC] = mac;
    item.record[`KD_R_TSTAMP] = stamp;
    item.record[`KD_R_RXTIME] = receive;
    return item;
  endfunction

  // Windows are a whole number of periods apart, one to five, and a window
  // after a collision comes at least two periods after the one before.
  function void check_gaps(int unsigned from);
    int unsigned long_gaps = 0;
    for (int i = from + 1; i < env.scoreboard.disc_windows; i++) begin
      int gap = tdiff(env.scoreboard.disc_times[i], env.scoreboard.disc_times[i-1]);
      int k = (gap + PERIOD / 2) / PERIOD;
      if (k < 1 || k > 5 || gap - k * int'(PERIOD) > 64 || k * int'(PERIOD) - gap > 64)
        tb_error($sformatf("discovery windows %0d TQ apart", gap));
      if (k > 1) long_gaps++;
    end
    if (long_gaps > env.scoreboard.bmon.disc_delays)
      tb_error($sformatf("%0d delayed windows for %0d first collisions", long_gaps, env.scoreboard.bmon.disc_delays));
    if (env.scoreboard.bmon.disc_delays > 1 && long_gaps == 0) tb_error("no window was delayed after a collision");
  endfunction
endclass

// RECLAIMED TAIL WINDOW
// An m_gate stall across deadlines cancels queued GATEs, the last one placed
// among them is reclaimed, and later windows take its place on the timeline.
// Its expected window must leave the list: no ONU is called rogue, no miss is
// counted and every later segment finds its own window.
class kd_test_bmon_reclaim extends kd_test_recovery;
  function new(kd_env env);
    super.new(env);
    onu_params = '{guard: 1, report: 2, laser_on: 0, laser_off: 0, sync: 0};
    irq_allowed[`KD_IRQ_DEADLINE] = 1;
  endfunction

  task automatic body();
    int three[$] = '{1, 2, 3};
    bit [31:0] value;
    bit [127:0] blocked;
    int unsigned cancels;

    set_timing(40, 400, 12, 4);
    setup_links(4, 1, 200, 200, KD_SRC_SILENT);
    foreach (env.onus[i]) if (env.onus[i] != null) env.onus[i].late_ok = 1;
    enable();
    commit_ok();
    wait_active(4, 1_000_000);
    env.clocks(10_000);

    for (int round = 0; round < 3; round++) begin
      int unsigned tries = 0;
      forever begin
        if (++tries > 4000) begin
          tb_error("hold point never reached");
          return;
        end
        env.clocks(1);
        env.mac.hold = 1;
        if (model.awaiting[1] && model.awaiting[2] && model.awaiting[3]) break;
        env.mac.hold = 0;
        env.clocks(13);
      end
      wait_queued(three);
      wait_arrived(three);
      release_report(1);
      wait_busy(1, 200);
      stall_when_presented(1);
      env.clocks(20);
      release_report(2);
      env.clocks(20 + 10 * round);
      release_report(3);
      env.clocks(400);
      check_stall_done();
      env.mac.hold = 0;
      wait_gates(2, 1, 100_000);
      wait_gates(3, 1, 100_000);
      env.clocks(3_000);
    end
    cancels = model.count[`KD_C_GATE_CANCEL];
    read_counter(`KD_C_GATE_CANCEL, value);
    if (value == 0) tb_error("no GATE was cancelled by the stalls");
    else tb_info($sformatf("%0d GATEs cancelled", value));

    // traffic over the reclaimed space, then every window retires
    foreach (env.onus[o])
      if (env.onus[o] != null) foreach (env.onus[o].sources[l]) env.onus[o].sources[l].mode = KD_SRC_ON_OFF;
    env.clocks(30_000);
    expect_counter(`KD_C_ROGUE, 0, "after reclaim");
    expect_counter(`KD_C_BURST_MISS, 0, "after reclaim");
    expect_counter(`KD_C_BURST_EARLY, 0, "after reclaim");
    expect_counter(`KD_C_BURST_LATE, 0, "after reclaim");
    expect_counter(`KD_C_BURST_OK, model.count[`KD_C_BURST_OK], "after reclaim");
    read_blocked(blocked);
    if (blocked != 0) tb_error($sformatf("ONU_BLOCKED reads 0x%032x", blocked));
    if (env.scoreboard.bmon.rogues != 0 || env.scoreboard.bmon.missed != 0)
      tb_error("the model judged a rogue or a miss");
    if (sw.irq_seen[`KD_IRQ_ROGUE] != 0) tb_error("ROGUE interrupt raised");
    for (int i = 0; i < 4; i++) if (model.state[i] != `KD_ST_ACTIVE) tb_error($sformatf("link %0d left ACTIVE", i));
  endtask
endclass

// COMMIT DURING A DISCOVERY WINDOW
// Commits are written as soon as a discovery GATE leaves, so that they land
// while its window lies ahead. The window keeps its place, an ONU registers
// in it, each commit lands within two polling cycles and the period runs on
// from the previous request.
class kd_test_commit_in_disc extends kd_test_recovery;
  localparam int unsigned PERIOD = 4000;

  function new(kd_env env);
    super.new(env);
  endfunction

  task automatic body();
    bit [31:0] value;
    int unsigned from;
    int unsigned first;
    int unsigned landed = 0;

    sw.set_param(`KD_GP_DISC_SPREAD, 100);
    start_traffic();
    env.clocks(5_000);
    sw.set_param(`KD_GP_DISC_PERIOD, PERIOD);
    commit_ok();
    first = env.scoreboard.disc_windows;

    for (int round = 0; round < 6; round++) begin
      bit [31:0] e;
      kd_onu onu = env.onu(20 + round, env.rng.range(rtt_low, rtt_high), onu_params);
      // a fresh ONU answers the next window alone
      onu.discovering = 1;
      onu.mac_address = 48'h0200_c0de_0000 + 48'(round);
      from = env.scoreboard.disc_windows;
      while (env.scoreboard.disc_windows == from) env.clocks(5);
      e = model.disc_e;
      if (onu.disc_answers != 1) tb_error($sformatf("ONU %0d did not answer the window", 20 + round));
      sw.set_param(`KD_GP_GMAX, (round % 2) ? gmax : gmax / 2);
      if (round == 4) sw.set_param(`KD_GP_DISC_PERIOD, PERIOD + 500);
      model.commit_cycles_max = 0;
      commit_ok();
      if (model.commit_cycles_max > 2)
        tb_error($sformatf("commit landed %0d polling cycles after it was written", model.commit_cycles_max));
      if (tdiff(env.tb.now, e) < 0) landed++;
      while (tdiff(env.tb.now, e + 200) < 0) env.clocks(20);
    end
    tb_info($sformatf("%0d of 6 commits landed before their discovery window ended", landed));
    if (landed == 0) tb_error("no commit landed while a discovery window was placed");
    check_period(first, env.scoreboard.disc_windows - 1);

    // every REGISTER_REQ was taken, so no window was dropped or moved
    foreach (env.mac.reports[i])
      if (env.mac.reports[i].record[`KD_R_TYPE] == `KD_RT_REG_REQ) tb_error("a REGISTER_REQ is still on its way");
    sw.read(`KD_A_REGF_STATUS, value);
    if (value[4:0] != 6 || env.scoreboard.disc_requests != 6)
      tb_error($sformatf("REGF_STATUS reads %0d, %0d REGISTER_REQs sent", value[4:0], env.scoreboard.disc_requests));
    expect_counter(`KD_C_DROP_WINDOW, model.count[`KD_C_DROP_WINDOW], "REGISTER_REQs");
    expect_counter(`KD_C_DISC_OPEN, model.count[`KD_C_DISC_OPEN], "discovery windows");
    sw.set_param(`KD_GP_DISC_PERIOD, 0);
    commit_ok();
    env.clocks(5_000);
  endtask

  // Every gap is one period, the new one after the change.
  function void check_period(int unsigned first, int unsigned last);
    int unsigned changed = 0;
    for (int i = first + 1; i <= last; i++) begin
      int gap = tdiff(env.scoreboard.disc_times[i], env.scoreboard.disc_times[i-1]);
      int unsigned period = (gap > int'(PERIOD) + 250) ? PERIOD + 500 : PERIOD;
      if (period != PERIOD) changed++;
      if (gap < int'(period) - 64 || gap > int'(period) + 64)
        tb_error($sformatf("discovery windows %0d and %0d are %0d TQ apart", i - 1, i, gap));
    end
    if (changed == 0) tb_error("the new DISC_PERIOD never took effect");
  endfunction
endclass

// EVENT FIFO OVERFLOW
// Software reads no event until the end. Rangings, quarantines, undecoded
// rogues and drains raised close together overfill the FIFO, and every event
// is either read at the end or counted in EVT_OVF.
class kd_test_event_overflow extends kd_test_recovery;
  function new(kd_env env);
    super.new(env);
    links = 16;
    gmax = 300;
    use_isr = 0;
    irq_allowed[`KD_IRQ_OVERFLOW] = 1;
  endfunction

  function kd_upstream undecoded(bit [31:0] start);
    kd_upstream item = new();
    item.arrival = start;
    item.burst_end = start + 4;
    item.injected = 1;
    item.record = 0;
    item.record[`KD_B_TYPE] = `KD_BT_BURST;
    item.record[`KD_B_UNKNOWN] = 1;
    item.record[`KD_B_LINK] = 8'hff;
    item.record[`KD_B_START] = start;
    item.record[`KD_B_END] = start + 4;
    return item;
  endfunction

  task automatic body();
    bit [31:0] value;
    bit [31:0] status;
    bit [31:0] overflow;
    bit [31:0] popped[$];
    bit [31:0] raised[$];
    int unsigned limit;

    model.evt_fill = 0;
    start_traffic();
    env.clocks(10_000);
    limit = model.gp(`KD_GP_MISS_LIMIT);

    // eight quarantines at once, each followed by its RANGED event
    for (int i = 0; i < 8; i++) env.onus[2 * i].mute_windows = limit + 1;
    wait_count(`KD_C_MISS_QUAR, 8, 1_500_000, "muted ONUs");
    for (int i = 0; i < 8; i++) wait_state(2 * i, `KD_ST_ACTIVE, 400_000, "reranging");
    sw.read(`KD_A_EVT_STATUS, value);
    tb_info($sformatf("EVT_STATUS %0d, %0d events raised", value[5:0], model.events.size()));

    // undecoded rogues and drains on top of a full FIFO
    for (int k = 0; k < 3; k++) env.mac.push_burst(undecoded(env.tb.now + 20 + 8 * k));
    for (int i = 12; i < 16; i++) sw.write_link(i, link_entry(i, i, 0));
    commit_ok();
    env.clocks(20_000);

    read_counter(`KD_C_EVT_OVF, overflow);
    sw.read(`KD_A_IRQ_STATUS, status);
    sw.read(`KD_A_EVT_STATUS, value);
    if (value[5:0] != `KD_EVT_DEPTH) tb_error($sformatf("EVT_STATUS reads %0d, expected a full FIFO", value[5:0]));
    repeat (value[5:0]) begin
      bit [31:0] word;
      sw.read(`KD_A_EVT_DATA, word);
      popped.push_back(word);
    end
    sw.read(`KD_A_EVT_DATA, value);
    if (value != 0) tb_error($sformatf("EVT_DATA reads 0x%08x when empty", value));

    raised = model.events;
    foreach (popped[i]) begin
      int found[$] = raised.find_first_index(x) with (x == popped[i]);
      if (found.size() == 0) tb_error($sformatf("event 0x%08x read but never raised", popped[i]));
      else raised.delete(found[0]);
    end
    tb_info($sformatf("%0d events raised, %0d read, EVT_OVF %0d", model.events.size(), popped.size(), overflow));
    if (raised.size() != overflow)
      tb_error($sformatf("%0d events neither read nor counted (EVT_OVF %0d)", raised.size(), overflow));
    if (overflow == 0) tb_error("the FIFO never overflowed");
    if (!status[`KD_IRQ_OVERFLOW]) tb_error("OVERFLOW cause not set");
    if (!status[`KD_IRQ_EVENT]) tb_error("EVENT cause not set");
    model.events.delete();
    model.evt_fill = 0;
  endtask
endclass

// RECORDS THE BURST MONITOR DOES NOT JUDGE
// A muted window of link 1 gets three records of other types where its
// segment would be. They count BURST_DROP and match nothing, so the window
// retires as a miss. Then, with CTRL.ENABLE at 0, every record counts
// BURST_DROP, and two segments of link 1 past every window raise no alarm.
class kd_test_burst_drop extends kd_test_recovery;
  function new(kd_env env);
    super.new(env);
    links = 3;
    gmax = 300;
    watchdog_cycles = 600_000;
  endfunction

  task automatic wait_until(bit [31:0] time_tq);
    while (tdiff(env.tb.now, time_tq) < 0) env.clocks(20);
  endtask

  task automatic body();
    int kinds[3] = '{0, 2, 15};
    bit [31:0] s;
    bit [31:0] e;
    bit [31:0] drops;
    bit [31:0] drops_before;
    bit [127:0] blocked;
    int unsigned misses;
    int unsigned dropped_from;

    sw.set_param(`KD_GP_MISS_TMO, 400);
    start_traffic();
    env.clocks(5_000);

    // other record types where a segment was due
    read_counter(`KD_C_BURST_DROP, drops_before);
    misses = model.count[`KD_C_BURST_MISS];
    env.onus[1].mute_windows = 1;
    next_window(1, s, e);
    foreach (kinds[k]) env.mac.push_burst(record_at(kinds[k], 1, s, e - s));
    wait_until(e + model.gp(`KD_GP_MISS_TMO) + 50);
    read_counter(`KD_C_BURST_DROP, drops);
    if (drops != drops_before + 3)
      tb_error($sformatf("BURST_DROP moved by %0d for three records of other types", drops - drops_before));
    if (model.count[`KD_C_BURST_MISS] != misses + 1) tb_error("the model did not count the muted window as a miss");
    expect_counter(`KD_C_BURST_MISS, misses + 1, "window with records of other types");
    expect_counter(`KD_C_BURST_OK, model.count[`KD_C_BURST_OK], "window with records of other types");
    wait_gates(1, 2, 100_000);

    // every record dropped while disabled
    env.mac.hold = 1;
    env.mac.burst_hold = 1;
    env.clocks(4);
    sw.write(`KD_A_CTRL, 0);
    env.clocks(4);
    env.mac.hold = 0;
    env.mac.burst_hold = 0;
    env.clocks(3_000);
    read_counter(`KD_C_BURST_DROP, drops_before);
    dropped_from = env.scoreboard.bmon.dropped;
    s = tmax(env.scoreboard.bmon.latest_end(), env.tb.now) + 100;
    env.mac.push_burst(record_at(`KD_BT_BURST, 1, s, 8));
    env.mac.push_burst(record_at(`KD_BT_BURST, 1, s + 20, 8));
    while (env.mac.bursts.size() > 0) env.clocks(20);
    env.clocks(100);
    read_counter(`KD_C_BURST_DROP, drops);
    if (env.scoreboard.bmon.dropped - dropped_from < 2) tb_error("the model judged a segment while disabled");
    if (drops - drops_before != env.scoreboard.bmon.dropped - dropped_from)
      tb_error($sformatf("BURST_DROP moved by %0d while disabled, %0d records sent", drops - drops_before,
                         env.scoreboard.bmon.dropped - dropped_from));
    expect_counter(`KD_C_ROGUE, 0, "segments while disabled");
    read_blocked(blocked);
    if (blocked != 0) tb_error($sformatf("ONU_BLOCKED reads 0x%032x after segments while disabled", blocked));
  endtask
endclass

// SECOND SEGMENT FOR A MATCHED WINDOW
// A copy of an on-time segment of link 2 follows the original. The matched
// window is no own window of the copy but still overlaps it, so the copy is
// ignored. A later segment of link 2 inside a window of another ONU overlaps
// windows of other ONUs only, and it must raise a rogue alarm that blocks
// ONU 2. Link 2's amounts must count its segments once.
class kd_test_bmon_second_segment extends kd_test_recovery;
  localparam int LINK = 2;
  localparam int LENGTH = 8;

  function new(kd_env env);
    super.new(env);
    links = 3;
    gmax = 300;
    watchdog_cycles = 600_000;
  endfunction

  function kd_upstream copy_of_segment(int link);
    foreach (env.mac.bursts[i]) begin
      kd_upstream original = env.mac.bursts[i];
      if (!original.injected && original.record[`KD_B_LINK] == link) begin
        kd_upstream item = new();
        item.arrival = original.arrival;
        item.burst_end = original.burst_end;
        item.record = original.record;
        item.injected = 1;
        return item;
      end
    end
    return null;
  endfunction

  // A GATE window of another ONU that starts 200 TQ or more ahead, with a
  // segment start in its middle more than its tolerance from both ends. No
  // window of ONU 2 may follow it or have a span that holds that start, so
  // the segment has no own window among the windows judged.
  function bit foreign_start(output bit [31:0] start);
    kd_expected list[$] = env.scoreboard.bmon.list;
    int onu = model.link_active[LINK].onu;
    for (int i = 0; i + 1 < list.size(); i++) begin
      kd_expected x = list[i];
      bit clear;
      if (x.kind != `KD_GT_GATE || x.onu == onu || list[i+1].onu == onu) continue;
      if (tdiff(x.s, env.tb.now) < 200 || tdiff(x.e, x.s) < 2 * x.tol + 2 * LENGTH + 8) continue;
      start = x.s + (x.e - x.s) / 2 - LENGTH / 2;
      clear = 1;
      foreach (list[k])
        if (list[k].onu == onu && tdiff(start, list[k].s - list[k].tol) >= 0 &&
            tdiff(start, list[k].e + list[k].tol) <= 0)
          clear = 0;
      if (clear) return 1;
    end
    return 0;
  endfunction

  task automatic body();
    bit [31:0] s;
    bit [31:0] e;
    bit [31:0] start;
    bit [127:0] blocked;
    longint unsigned values[3];
    int unsigned model_rogues;
    int waited;
    kd_upstream copy;
    kd_upstream stray;

    sw.set_param(`KD_GP_MISS_TMO, 400);
    start_traffic();
    env.onus[LINK].drift_permille = 0;
    env.clocks(5_000);

    // copy of an on-time segment
    model_rogues = env.scoreboard.bmon.rogues;
    next_window(LINK, s, e);
    copy = copy_of_segment(LINK);
    if (copy == null) begin
      tb_error("no segment of link 2 on its way");
      return;
    end
    env.mac.push_burst(copy);
    while (tdiff(env.tb.now, copy.burst_end + 50) < 0) env.clocks(20);
    if (env.mac.bursts.find_first_index(x) with (x == copy).size() != 0) tb_error("the copy was not sent");
    if (env.scoreboard.bmon.rogues != model_rogues) tb_error("the model judged the copy a rogue");
    expect_counter(`KD_C_ROGUE, 0, "second segment for a matched window");
    expect_counter(`KD_C_BURST_OK, model.count[`KD_C_BURST_OK], "second segment for a matched window");
    expect_counter(`KD_C_BURST_EARLY, model.count[`KD_C_BURST_EARLY], "second segment for a matched window");
    expect_counter(`KD_C_BURST_LATE, model.count[`KD_C_BURST_LATE], "second segment for a matched window");
    read_blocked(blocked);
    if (blocked != 0) tb_error($sformatf("ONU_BLOCKED reads 0x%032x after the copy", blocked));

    // later segment of link 2 inside another ONU's window
    for (waited = 0; !foreign_start(start); waited += 20) begin
      if (waited > 50_000) begin
        tb_error("no window of another ONU found for the stray segment");
        return;
      end
      env.clocks(20);
    end
    stray = record_at(`KD_BT_BURST, LINK, start, LENGTH);
    env.mac.push_burst(stray);
    while (env.scoreboard.bmon.rogues == model_rogues && tdiff(env.tb.now, stray.burst_end + 1_000) < 0) env.clocks(10);
    if (env.scoreboard.bmon.rogues != model_rogues + 1) tb_error("the model did not judge the stray segment a rogue");
    env.clocks(300);
    expect_counter(`KD_C_ROGUE, 1, "segment of link 2 over another ONU's window");
    expect_counter(`KD_C_BURST_EARLY, model.count[`KD_C_BURST_EARLY], "segment of link 2 over another ONU's window");
    expect_counter(`KD_C_BURST_LATE, model.count[`KD_C_BURST_LATE], "segment of link 2 over another ONU's window");
    read_blocked(blocked);
    if (blocked != (128'd1 << 2)) tb_error($sformatf("ONU_BLOCKED reads 0x%032x, expected ONU 2", blocked));

    // every window of the blocked ONU retires before its amounts are read
    for (waited = 0; env.scoreboard.bmon.list.find_first_index(x) with (x.link == LINK).size() > 0; waited += 50) begin
      if (waited > 50_000) begin
        tb_error("windows of link 2 still listed while ONU 2 is blocked");
        return;
      end
      env.clocks(50);
    end
    env.clocks(100);
    sw.stat_read(LINK, 0, values);
    if (values[0] != model.stat.granted[LINK] || values[1] != model.stat.used[LINK] ||
        values[2] != model.stat.wasted[LINK])
      tb_error($sformatf("link 2 granted %0d used %0d wasted %0d, model %0d %0d %0d", values[0], values[1], values[2],
                         model.stat.granted[LINK], model.stat.used[LINK], model.stat.wasted[LINK]));
    if (values[0] != values[1] + values[2])
      tb_error($sformatf("link 2 granted %0d, used %0d plus wasted %0d", values[0], values[1], values[2]));
    if (!saw_event(`KD_EVC_ROGUE, 2)) tb_error("no ROGUE event naming ONU 2");
    sw.write(`KD_A_ONU_UNBLOCK, 2);
    model.unblock(2, env.tb.now);
    wait_gates(LINK, 2, 100_000);
  endtask
endclass

// TEST SELECTION
function automatic kd_test_base create_test_recovery(string name, kd_env env);
  case (name)
    "drop_report":     begin kd_test_drop_report t = new(env); return t; end
    "miss_quarantine": begin kd_test_miss_quarantine t = new(env); return t; end
    "early_late":      begin kd_test_early_late t = new(env); return t; end
    "rogue_block":     begin kd_test_rogue_block t = new(env); return t; end
    "discovery":       begin kd_test_discovery t = new(env); return t; end
    "bmon_reclaim":    begin kd_test_bmon_reclaim t = new(env); return t; end
    "commit_in_disc":  begin kd_test_commit_in_disc t = new(env); return t; end
    "event_overflow":  begin kd_test_event_overflow t = new(env); return t; end
    "burst_drop":      begin kd_test_burst_drop t = new(env); return t; end
    "bmon_second_segment": begin kd_test_bmon_second_segment t = new(env); return t; end
    default: begin
      kd_test_base t = create_test_stat(name, env);
      if (t == null) t = create_test_fault(name, env);
      if (t == null) t = create_test_intake(name, env);
      if (t == null) t = create_test_frame(name, env);
      if (t == null) t = create_test_discovery(name, env);
      if (t == null) t = create_test_spacing(name, env);
      return t;
    end
  endcase
endfunction
