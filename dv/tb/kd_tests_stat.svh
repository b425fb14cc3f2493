// STATISTICS TEST BASE
// Links 0 to paired-1 share ONUs two by two, so bundles form, and the others
// sit alone on their ONUs, where shifted bursts cannot run into a follower.
class kd_test_stat extends kd_test_base;
  int unsigned     links = 24;
  int unsigned     paired = 12;
  int unsigned     gmax = 1000;
  int unsigned     fault_gap = 3000;  // mean clocks between injected faults
  int unsigned     frame_gap = 400;   // TQ between frames of a source that is on
  bit              quiet;             // bring the links up with their REPORTs lost
  bit              faults_on;
  int unsigned     faults_done[5];
  longint unsigned sums[`KD_NLINK][3];  // amounts read back with a clear

  function new(kd_env env);
    super.new(env);
    watchdog_cycles = 6_000_000;
    model.retire_wait = 1;
    sw.commit_polls = 40_000;
  endfunction

  function int onu_of(int link);
    return (link < paired) ? link / 2 : paired / 2 + link - paired;
  endfunction

  // On-off sources send at line rate while on. A wider frame gap brings the
  // load down, so grants vary in size instead of sitting at GMAX.
  task automatic start_links(kd_source_mode_e mode);
    int onus = onu_of(links - 1) + 1;
    set_timing(200, 700, 256, 64);
    sw.set_param(`KD_GP_GMAX, gmax);
    for (int o = 0; o < onus; o++) begin
      kd_onu onu = env.onu(o, env.rng.range(250, 650), onu_params);
      onu.drift_permille = 100;
      sw.write_onu(o, onu_params);
    end
    for (int i = 0; i < links; i++) begin
      kd_source source = new(rand_stream(test_seed, 1000 + i), mode);
      source.frame_gap = frame_gap;
      env.onus[onu_of(i)].add_link(i, 15'h100 + i, source);
      sw.write_link(i, link_entry(i, onu_of(i)));
    end
    env.sink.stall_permille = 4;
    if (quiet) begin
      bring_up_quiet(links, 2_000_000);
    end else begin
      enable();
      commit_ok();
      wait_active(links, 2_000_000);
    end
  endtask

  function void set_sources(kd_source_mode_e mode);
    for (int i = 0; i < links; i++) env.onus[onu_of(i)].sources[i].mode = mode;
  endfunction

  // Clears every counter while no record moves, so no update meets the clear.
  task automatic quiet_clear();
    env.mac.hold = 1;
    env.mac.burst_hold = 1;
    env.sink.stall_left = 40;
    env.clocks(6);
    sw.write(`KD_A_CNT_CLEAR, 1);
    env.clocks(4);
    env.mac.hold = 0;
    env.mac.burst_hold = 0;
  endtask

  // FAULTS
  // One fault every fault_gap clocks on average: a muted window, a lost
  // REPORT, a burst that reports more data than it carried, or an early or
  // late burst on a link that is alone on its ONU.
  task automatic inject_faults();
    kd_rand rng = rand_stream(test_seed, 500);
    int tolerance = model.gp(`KD_GP_RX_TOL);
    while (faults_on) begin
      int link = rng.range(0, links - 1);
      kd_onu onu = env.onus[onu_of(link)];
      int kind = rng.range(0, 4);
      env.clocks(rng.range(fault_gap / 2, fault_gap * 3 / 2));
      if (!faults_on) break;
      if (kind >= 3 && link < paired) kind = 2;
      if (onu.mute_windows + onu.shift_windows + onu.overcount_windows != 0 || env.mac.drop_link >= 0) continue;
      case (kind)
        0: onu.mute_windows = 1;
        1: env.mac.drop_link = link;
        2: begin
          onu.overcount_windows = 1;
          onu.overcount = rng.range(1, 200);
        end
        3: begin
          onu.shift_windows = 1;
          onu.tx_shift = -(tolerance + int'(rng.range(1, 12)));
        end
        default: begin
          onu.shift_windows = 1;
          onu.tx_shift = tolerance + int'(rng.range(1, 12));
        end
      endcase
      faults_done[kind]++;
    end
  endtask

  // CHECKS
  task automatic expect_stats(int link, longint unsigned values[3], longint unsigned expected[3], string label);
    string names[3] = '{"granted", "used", "wasted"};
    for (int k = 0; k < 3; k++)
      if (values[k] != expected[k])
        tb_error($sformatf("%s: link %0d %s %0d, model %0d", label, link, names[k], values[k], expected[k]));
  endtask

  function void model_stats(int link, output longint unsigned values[3]);
    values[0] = model.stat.granted[link];
    values[1] = model.stat.used[link];
    values[2] = model.stat.wasted[link];
  endfunction

  task automatic check_cycles(bit count_exact, string label);
    bit [31:0] figures[4];
    string error;
    for (int i = 0; i < 4; i++) sw.read(`KD_A_CYCLE_LAST + 12'(4 * i), figures[i]);
    tb_info($sformatf("%s: CYCLE_LAST %0d MIN %0d MAX %0d COUNT %0d; model %0d openings (%0d re-polls, %0d near a request of the other kind), last [%0d, %0d] min [%0d, %0d] max [%0d, %0d]",
                      label, figures[0], figures[1], figures[2], figures[3], model.stat.openings,
                      model.stat.repoll_openings, model.stat.ambiguous, model.stat.last_low, model.stat.last_high,
                      model.stat.min_low, model.stat.min_high, model.stat.max_low, model.stat.max_high));
    if (model.stat.late_requests != 0)
      tb_error($sformatf("%s: %0d re-polls were learned late, so the cycle figures are not checked", label,
                         model.stat.late_requests));
    error = model.stat.check_cycles(figures[0], figures[1], figures[2], figures[3], count_exact);
    if (error != "") tb_error($sformatf("%s: %s", label, error));
  endtask

  function void report_faults();
    tb_info($sformatf("faults: %0d muted, %0d REPORTs lost, %0d overcounted, %0d early, %0d late",
                      faults_done[0], faults_done[1], faults_done[2], faults_done[3], faults_done[4]));
    tb_info($sformatf("windows: %0d matched (%0d capped at G), %0d retired unmatched; segments %0d on time, %0d early, %0d late",
                      model.stat.matched_windows, model.stat.capped_windows, model.stat.wasted_windows,
                      env.scoreboard.bmon.on_time, env.scoreboard.bmon.early, env.scoreboard.bmon.late));
  endfunction
endclass

// PER-LINK COUNTERS AND CYCLE FIGURES
// Bursty traffic with every kind of fault, then a quiet end. Every link's
// three counters must equal the model's exactly and granted must equal used
// plus wasted. The cycle figures are held to the ranges of the model's
// openings, and CYCLE_COUNT is exact unless a re-poll met a REPORT at the
// intake. The links are brought up with their REPORTs lost, so no ranging
// window waits behind a cycle of long idle windows, and the counters are
// cleared before the traffic.
class kd_test_stat_counters extends kd_test_stat;
  function new(kd_env env);
    super.new(env);
    quiet = 1;
    ranging_lead = 72;
  endfunction

  task automatic body();
    longint unsigned values[3];
    longint unsigned expected[3];
    longint unsigned granted_total = 0;

    start_links(KD_SRC_SILENT);
    env.clocks(5_000);
    quiet_clear();
    set_sources(KD_SRC_ON_OFF);
    faults_on = 1;
    fork
      inject_faults();
    join_none
    env.clocks(300_000);
    faults_on = 0;
    env.clocks(20_000);
    quiesce();
    report_faults();

    for (int i = 0; i < links + 2; i++) begin
      int link = (i < links) ? i : env.rng.range(links, `KD_NLINK - 1);
      sw.stat_read(link, 0, values);
      model_stats(link, expected);
      expect_stats(link, values, expected, "after quiesce");
      if (values[0] != values[1] + values[2])
        tb_error($sformatf("link %0d granted %0d, used %0d plus wasted %0d", link, values[0], values[1], values[2]));
      if (expected[0] != expected[1] + expected[2])
        tb_error($sformatf("model link %0d granted %0d, used %0d plus wasted %0d", link, expected[0], expected[1],
                           expected[2]));
      granted_total += values[0];
    end
    tb_info($sformatf("%0d quanta granted over %0d links", granted_total, links));

    // every case must have happened for the comparison to mean anything
    if (model.stat.capped_windows == 0) tb_error("no segment reported more than its grant");
    if (model.stat.wasted_windows == 0) tb_error("no window retired unmatched");
    if (env.scoreboard.bmon.early == 0 || env.scoreboard.bmon.late == 0) tb_error("no early or no late segment");
    if (env.scoreboard.followers == 0) tb_error("no bundle follower");
    if (granted_total == 0) tb_error("nothing granted");

    check_cycles(model.stat.ambiguous == 0, "after quiesce");
  endtask
endclass

// READ WITH CLEAR UNDER TRAFFIC
// Snapshots with bit 8 set are taken while traffic runs, and their sum plus a
// final read must equal the model's totals. A write while BUSY must return
// SLVERR and change nothing, and CNT_CLEAR must clear every figure.
class kd_test_stat_read_clear extends kd_test_stat;
  int unsigned busy_seen;
  int unsigned busy_missed;
  int unsigned snapshots;

  function new(kd_env env);
    super.new(env);
    links = 12;
    paired = 4;
  endfunction

  task automatic reader(longint unsigned duration);
    kd_rand rng = rand_stream(test_seed, 600);
    longint unsigned stop_clock = env.tb.cycle + duration;
    while (env.tb.cycle < stop_clock) begin
      longint unsigned values[3];
      int link = rng.range(0, links - 1);
      sw.stat_read(link, 1, values);
      for (int k = 0; k < 3; k++) sums[link][k] += values[k];
      snapshots++;
      env.clocks(rng.range(100, 3000));
    end
  endtask

  // Two STAT_CMD writes, the second offered in the clock of the first
  // response, which is the earliest the slave can take it.
  task automatic write_pair(bit [31:0] first, bit [31:0] second, output bit [1:0] resp_first,
                            output bit [1:0] resp_second);
    virtual kd_axil_if bus = sw.bus;
    bit [31:0] data[2] = '{first, second};
    bit [1:0] resp[2];
    sw.lock.get();
    @(negedge bus.clk);
    bus.bready = 1;
    for (int n = 0; n < 2; n++) begin
      bit address_done = 0;
      bit data_done = 0;
      int unsigned waited = 0;
      bus.awvalid = 1;
      bus.awaddr = `KD_A_STAT_CMD;
      bus.wvalid = 1;
      bus.wdata = data[n];
      bus.wstrb = 4'hf;
      while (!(address_done && data_done) && waited < 100) begin
        #0.2;
        if (bus.awvalid && bus.awready) address_done = 1;
        if (bus.wvalid && bus.wready) data_done = 1;
        @(negedge bus.clk);
        if (address_done) bus.awvalid = 0;
        if (data_done) bus.wvalid = 0;
        waited++;
      end
      waited = 0;
      forever begin
        #0.2;
        if (bus.bvalid || waited > 100) break;
        @(negedge bus.clk);
        waited++;
      end
      resp[n] = bus.bresp;
      if (!bus.bvalid) tb_error("STAT_CMD write without response");
    end
    @(negedge bus.clk);
    bus.awvalid = 0;
    bus.wvalid = 0;
    bus.bready = 0;
    sw.lock.put();
    resp_first = resp[0];
    resp_second = resp[1];
  endtask

  // The counters of a quiet link: the model's totals less what was read.
  function void left_over(int link, output longint unsigned values[3]);
    model_stats(link, values);
    for (int k = 0; k < 3; k++) values[k] -= sums[link][k];
  endfunction

  task automatic busy_pairs();
    kd_rand rng = rand_stream(test_seed, 601);
    repeat (16) begin
      int first = rng.range(0, links - 1);
      int second = (first + rng.range(1, links - 1)) % links;
      bit [1:0] resp_first;
      bit [1:0] resp_second;
      longint unsigned values[3];
      longint unsigned expected[3];
      bit [31:0] words[6];

      write_pair(32'(first), 32'(second) | (32'd1 << `KD_CMD_CLEAR), resp_first, resp_second);
      sw.wait_command(`KD_A_STAT_CMD);
      for (int i = 0; i < 6; i++) sw.read(`KD_A_STAT_DATA0 + 12'(4 * i), words[i]);
      for (int k = 0; k < 3; k++) values[k] = {words[2*k+1][15:0], words[2*k]};
      if (resp_first != 0) tb_error($sformatf("first STAT_CMD write: response %0d", resp_first));
      if (resp_second == 2) begin
        busy_seen++;
        left_over(first, expected);
        expect_stats(first, values, expected, "snapshot after a write while BUSY");
      end else if (resp_second == 0) begin
        busy_missed++;
        left_over(second, expected);
        expect_stats(second, values, expected, "second snapshot");
        for (int k = 0; k < 3; k++) sums[second][k] += values[k];
      end else begin
        tb_error($sformatf("second STAT_CMD write: response %0d", resp_second));
      end
    end
    tb_info($sformatf("write while BUSY: %0d of 16 answered SLVERR", busy_seen));
    if (busy_seen == 0) tb_error("no STAT_CMD write met BUSY, so SLVERR was never checked");
  endtask

  task automatic body();
    longint unsigned values[3];
    longint unsigned expected[3];
    int unsigned reads = 0;

    start_links(KD_SRC_ON_OFF);
    faults_on = 1;
    fork
      inject_faults();
    join_none
    reader(300_000);
    faults_on = 0;
    env.clocks(20_000);
    quiesce();
    report_faults();
    tb_info($sformatf("%0d snapshots with a clear under traffic", snapshots));
    check_cycles(model.stat.ambiguous == 0, "before CNT_CLEAR");

    busy_pairs();

    // the first half is read out with a clear, the rest without
    for (int link = 0; link < links; link++) begin
      bit clear = link < links / 2;
      sw.stat_read(link, clear, values);
      left_over(link, expected);
      expect_stats(link, values, expected, clear ? "final read" : "read without clear");
      if (clear) for (int k = 0; k < 3; k++) sums[link][k] += values[k];
      model_stats(link, expected);
      if (clear && (sums[link][0] != expected[0] || sums[link][1] != expected[1] || sums[link][2] != expected[2]))
        tb_error($sformatf("link %0d snapshots sum to %0d %0d %0d, model %0d %0d %0d", link, sums[link][0],
                           sums[link][1], sums[link][2], expected[0], expected[1], expected[2]));
      if (expected[0] != expected[1] + expected[2])
        tb_error($sformatf("model link %0d granted %0d, used %0d plus wasted %0d", link, expected[0], expected[1],
                           expected[2]));
      if (expected[0] == 0) tb_error($sformatf("link %0d was never granted data", link));
    end
    for (int k = 0; k < 3; k++) for (int link = 0; link < links; link++) if (sums[link][k] != 0) reads++;
    if (reads == 0) tb_error("no snapshot held data");

    // CNT_CLEAR
    sw.write(`KD_A_CNT_CLEAR, 1);
    for (int link = 0; link < links; link++) begin
      sw.stat_read(link, 0, values);
      if (values[0] != 0 || values[1] != 0 || values[2] != 0)
        tb_error($sformatf("link %0d reads %0d %0d %0d after CNT_CLEAR", link, values[0], values[1], values[2]));
    end
    check_cycles(1, "after CNT_CLEAR");
  endtask
endclass

// LINK ENTRY WRITTEN UNDER A BLOCK
// A rogue segment from a disabled link of ONU 4 blocks that ONU. Software
// then writes the entry of its enabled link 4 again and commits, so the
// entry lands in the other bank while the ONU is blocked. The link must stay
// blocked in that bank: LINK_STATUS shows the block, its REPORTs are dropped
// as DROP_STATE and it gets no GATE until ONU_UNBLOCK, and is granted after.
class kd_test_block_new_link extends kd_test_stat;
  localparam int BLOCKED_ONU = 4;
  localparam int BLOCKED_LINK = 4;
  localparam int ROGUE_LINK = 5;

  function new(kd_env env);
    super.new(env);
    links = 5;
    paired = 0;
  endfunction

  function kd_upstream rogue_segment(bit [31:0] start);
    kd_upstream item = new();
    item.arrival = start;
    item.burst_end = start + 8;
    item.injected = 1;
    item.record = 0;
    item.record[`KD_B_TYPE] = `KD_BT_BURST;
    item.record[`KD_B_LINK] = 8'(ROGUE_LINK);
    item.record[`KD_B_START] = start;
    item.record[`KD_B_END] = start + 8;
    return item;
  endfunction

  function kd_upstream report_record();
    kd_upstream item = new();
    item.record = 0;
    item.record[`KD_R_TYPE] = `KD_RT_REPORT;
    item.record[`KD_R_LINK] = 8'(BLOCKED_LINK);
    item.record[`KD_R_LLID] = 15'h100 + BLOCKED_LINK;
    item.record[`KD_R_QBYTES] = 5000;
    item.record[`KD_R_TSTAMP] = env.tb.now - model.rtt[BLOCKED_LINK];
    item.record[`KD_R_RXTIME] = env.tb.now;
    return item;
  endfunction

  task automatic blocked_status(bit expected, string label);
    bit [31:0] words[4];
    bit [31:0] status;
    bit [31:0] dynamic;
    sw.read_link(BLOCKED_LINK, 1, words, status, dynamic);
    if (status[2:0] != `KD_ST_ACTIVE || status[3] != expected)
      tb_error($sformatf("%s: LINK_STATUS of link %0d reads state %0d blocked %0d, expected state %0d blocked %0d",
                         label, BLOCKED_LINK, status[2:0], status[3], `KD_ST_ACTIVE, expected));
    if (words[0][31:24] != model.link_active[BLOCKED_LINK].weight)
      tb_error($sformatf("%s: active weight %0d, expected %0d", label, words[0][31:24],
                         model.link_active[BLOCKED_LINK].weight));
  endtask

  task automatic body();
    bit [31:0] s;
    bit [31:0] e;
    bit [31:0] drops;
    int unsigned granted;
    kd_link_entry_t entry;

    sw.write_link(ROGUE_LINK, link_entry(ROGUE_LINK, BLOCKED_ONU, 0));
    start_links(KD_SRC_ON_OFF);
    env.clocks(20_000);

    // block the ONU with a segment over the window of link 1
    begin
      int unsigned from = env.scoreboard.gates_per_link[1];
      while (env.scoreboard.gates_per_link[1] == from) env.clocks(10);
      s = model.window_s[1];
      e = model.window_e[1];
    end
    env.mac.push_burst(rogue_segment(s + (e - s) / 2));
    while (!model.blocked[BLOCKED_ONU] && tdiff(env.tb.now, e + 200) < 0) env.clocks(10);
    if (!model.blocked[BLOCKED_ONU]) begin
      tb_error("rogue segment did not block the ONU in the model");
      return;
    end
    env.clocks(5_000);
    blocked_status(1, "blocked");

    // the same entry with a new weight, committed into the other bank
    entry = link_entry(BLOCKED_LINK, BLOCKED_ONU);
    entry.weight = 7;
    sw.write_link(BLOCKED_LINK, entry);
    commit_ok();
    blocked_status(1, "entry written under the block");
    granted = env.scoreboard.gates_per_link[BLOCKED_LINK];

    repeat (3) begin
      env.mac.raw.push_back(report_record());
      while (env.mac.raw.size() > 0) env.clocks(10);
      env.clocks(200);
    end
    read_counter(`KD_C_DROP_STATE, drops);
    if (drops != model.count[`KD_C_DROP_STATE] || drops < 3)
      tb_error($sformatf("DROP_STATE reads %0d, model %0d, after three REPORTs of the blocked link", drops,
                         model.count[`KD_C_DROP_STATE]));
    env.clocks(25_000);
    if (env.scoreboard.gates_per_link[BLOCKED_LINK] != granted)
      tb_error($sformatf("blocked link %0d granted %0d times", BLOCKED_LINK,
                         env.scoreboard.gates_per_link[BLOCKED_LINK] - granted));
    for (int i = 0; i < BLOCKED_LINK; i++) wait_gates(i, 2, 100_000);

    // unblock restores polling
    sw.write(`KD_A_ONU_UNBLOCK, BLOCKED_ONU);
    model.unblock(BLOCKED_ONU, env.tb.now);
    wait_gates(BLOCKED_LINK, 3, 200_000);
    blocked_status(0, "after ONU_UNBLOCK");
    env.clocks(5_000);
  endtask
endclass

// UTILIZATION INTERVAL
// Runs one interval of whole polling cycles, alongside the scoreboard's
// measurement, started half a cycle after a window of the measured link was
// finished, so both ends lie far from that link's window-use updates.
// UTIL_GRANTED and UTIL_USED must equal the sums of the updates the model
// logged in the interval, give or take the updates logged within band TQ of
// an end, and UTIL_GRANTED / I must match the measured granted utilization
// within the same edge amount over I.
class kd_util_probe;
  kd_env           env;
  int unsigned     interval;
  bit              done;
  bit [31:0]       sequence_number;
  bit [31:0]       granted;
  bit [31:0]       used;
  longint unsigned expected_granted;
  longint unsigned expected_used;
  longint unsigned edge_granted;
  longint unsigned edge_used;

  function new(kd_env env);
    this.env = env;
  endfunction

  function bit finished(int link);
    foreach (env.model.stat.use_log[i])
      if (env.model.stat.use_log[i].link == link && env.model.stat.use_log[i].quanta > 0) return 1;
    return 0;
  endfunction

  task automatic run(int link, int unsigned cycle_tq, int unsigned cycles);
    kd_stat_model stat = env.model.stat;
    bit [31:0] finish;
    bit [31:0] write_low;
    bit [31:0] write_high;
    int unsigned band;
    longint unsigned waited = 0;

    done = 0;
    sequence_number = 0;
    interval = cycle_tq * cycles;
    stat.use_log.delete();
    stat.log_enable = 1;
    while (!finished(link) && waited < 64'(cycle_tq) * 12) begin
      env.clocks(20);
      waited += 20;
    end
    finish = env.tb.now;
    while (tdiff(env.tb.now, finish + cycle_tq / 2) < 0) env.clocks(20);
    stat.use_log.delete();

    write_low = env.tb.now;
    env.sw.write(`KD_A_UTIL_IVL, interval);
    write_high = env.tb.now;
    waited = 0;
    while (sequence_number == 0 && waited < 64'(interval) * 8) begin
      env.clocks(2000);
      waited += 2000;
      env.sw.read(`KD_A_UTIL_SEQ, sequence_number);
    end
    env.sw.read(`KD_A_UTIL_GRANTED, granted);
    env.sw.read(`KD_A_UTIL_USED, used);
    env.sw.write(`KD_A_UTIL_IVL, 0);
    stat.log_enable = 0;

    // An update reaches the unit up to KD_STAT_LAT clocks, 2 TQ, after the
    // model logs it, and the start is known to within the write.
    band = tdiff(write_high, write_low) + 3;
    stat.interval_sum(write_low, write_low + interval, band, expected_granted, expected_used, edge_granted, edge_used);
    done = 1;
  endtask

  task automatic wait_done();
    while (!done) env.clocks(200);
  endtask

  // measured: the scoreboard's granted utilization in percent
  function void judge(real measured);
    real block = 100.0 * granted / interval;
    real tolerance = 100.0 * edge_granted / interval + 0.01;
    if (sequence_number != 1) begin
      tb_error($sformatf("UTIL_SEQ reads %0d at the end of the first interval, expected 1", sequence_number));
      return;
    end
    tb_info($sformatf("UTIL_INTERVAL %0d TQ: UTIL_GRANTED %0d, logged %0d +- %0d; UTIL_USED %0d, logged %0d +- %0d",
                      interval, granted, expected_granted, edge_granted, used, expected_used, edge_used));
    tb_info($sformatf("block granted utilization %0.2f%%, measured %0.2f%% +- %0.2f", block, measured, tolerance));
    if (granted + edge_granted < expected_granted || granted > expected_granted + edge_granted)
      tb_error($sformatf("UTIL_GRANTED %0d, logged %0d +- %0d", granted, expected_granted, edge_granted));
    if (used + edge_used < expected_used || used > expected_used + edge_used)
      tb_error($sformatf("UTIL_USED %0d, logged %0d +- %0d", used, expected_used, edge_used));
    if (block < measured - tolerance || block > measured + tolerance)
      tb_error($sformatf("block granted utilization %0.2f%%, measured %0.2f%% +- %0.2f", block, measured, tolerance));
    if (expected_granted == 0) tb_error("nothing granted in the interval");
  endfunction
endclass

// TEST SELECTION
function automatic kd_test_base create_test_stat(string name, kd_env env);
  case (name)
    "stat_counters":   begin kd_test_stat_counters t = new(env); return t; end
    "stat_read_clear": begin kd_test_stat_read_clear t = new(env); return t; end
    "block_new_link":  begin kd_test_block_new_link t = new(env); return t; end
    default:           return null;
  endcase
endfunction
