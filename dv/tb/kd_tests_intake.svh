// INTAKE TEST BASE
class kd_test_intake extends kd_test_base;
  function new(kd_env env);
    super.new(env);
    onu_params = '{guard: 2, report: 4, laser_on: 4, laser_off: 2, sync: 4};
  endfunction

  // Takes a link's queued REPORT away from the MAC, so the test decides when it is sent.
  function kd_upstream take_report(int link);
    int i = queued_report(link);
    kd_upstream item;
    if (i < 0) begin
      tb_error($sformatf("no queued REPORT for link %0d", link));
      return null;
    end
    item = env.mac.reports[i];
    env.mac.reports.delete(i);
    return item;
  endfunction

  // Sends a copy of the record with another LLID, ahead of every queued REPORT.
  function void send_llid(bit [127:0] record, bit [14:0] llid);
    kd_upstream item = new();
    item.record = record;
    item.record[`KD_R_LLID] = llid;
    env.mac.raw.push_back(item);
  endfunction

  // Holds every REPORT from the first clock in which all listed links await a
  // window, and returns once their REPORTs have reached the OLT.
  task automatic hold_awaiting(int links[$]);
    for (int tries = 0; ; tries++) begin
      bit ready = 1;
      if (tries > 4000) begin
        tb_error("hold point never reached");
        return;
      end
      env.clocks(1);
      env.mac.hold = 1;
      foreach (links[k]) if (!model.awaiting[links[k]]) ready = 0;
      if (ready) break;
      env.mac.hold = 0;
      env.clocks(13);
    end
    wait_queued(links);
    wait_arrived(links);
  endtask

  // No segment may meet the write, because the burst monitor's clock for the
  // enable is not specified.
  task automatic disable_intake();
    env.mac.burst_hold = 1;
    env.clocks(4);
    sw.write(`KD_A_CTRL, 0);
    env.clocks(4);
    env.mac.burst_hold = 0;
  endtask

  // Sends a copy of the record ahead of every queued REPORT.
  function void send_record(bit [127:0] record);
    kd_upstream item = new();
    item.record = record;
    env.mac.raw.push_back(item);
  endfunction

  // Returns once every record a test sent has passed s_rpt and been decided.
  task automatic wait_sent();
    while (env.mac.raw.size() > 0 || env.rpt_bus.tvalid) env.clocks(1);
    env.clocks(40);
  endtask

  task automatic expect_counter(int index, bit [31:0] expected, string label);
    bit [31:0] value;
    read_counter(index, value);
    if (value != expected) tb_error($sformatf("%s: counter %0d reads %0d, expected %0d", label, index, value, expected));
    if (model.count[index] != expected)
      tb_error($sformatf("%s: model counts %0d on counter %0d, expected %0d", label, model.count[index], index, expected));
  endtask

  // Waits for a GATE of the link beyond the count taken before its request.
  task automatic wait_next_gate(int link, int unsigned gates, string label);
    for (int waited = 0; env.scoreboard.gates_per_link[link] == gates && waited < 50_000; waited += 10) env.clocks(10);
    if (env.scoreboard.gates_per_link[link] == gates) tb_error($sformatf("%s: no GATE for link %0d", label, link));
  endtask

  // Reads LINK_STATUS of a link that awaits the REPORT of its last GATE.
  task automatic expect_awaiting(int link, int unsigned serial, int unsigned rtt, string label,
                                 output bit [31:0] dynamic);
    bit [31:0] words[4];
    bit [31:0] status;
    sw.read_link(link, 1, words, status, dynamic);
    if (status[2:0] != `KD_ST_ACTIVE || status[3] || !status[4] || status[5] || status[15:8] != serial[7:0] ||
        status[31:16] != rtt[15:0])
      tb_error($sformatf("%s: LINK_STATUS of link %0d reads 0x%08x, expected state %0d, awaiting, serial %0d, RTT %0d",
                         label, link, status, `KD_ST_ACTIVE, serial, rtt));
  endtask

  task automatic check_counter(int index, string label);
    bit [31:0] value;
    read_counter(index, value);
    if (value != model.count[index])
      tb_error($sformatf("%s: counter %0d reads %0d, model %0d", label, index, value, model.count[index]));
  endtask

  task automatic check_cycles(string label);
    bit [31:0] figures[4];
    string error;
    for (int i = 0; i < 4; i++) sw.read(`KD_A_CYCLE_LAST + 12'(4 * i), figures[i]);
    tb_info($sformatf("%s: CYCLE_LAST %0d MIN %0d MAX %0d COUNT %0d, model last [%0d, %0d] min [%0d, %0d] max [%0d, %0d] openings %0d",
                      label, figures[0], figures[1], figures[2], figures[3], model.stat.last_low, model.stat.last_high,
                      model.stat.min_low, model.stat.min_high, model.stat.max_low, model.stat.max_high,
                      model.stat.openings));
    error = model.stat.check_cycles(figures[0], figures[1], figures[2], figures[3], 1);
    if (error != "") tb_error($sformatf("%s: %s", label, error));
  endtask
endclass

// WRONG LLID
// REPORTs for link 2 with other LLIDs are dropped as DROP_LLID and leave its
// token alone, so its own REPORT behind them is granted. Link 3's REPORTs are
// then lost, and one with a wrong LLID reaches the intake near the clock in
// which the window retires, a clock later in each trial, so that it meets the
// RETIRE re-poll there. Either order gives DROP_LLID and a RETIRE grant.
class kd_test_drop_llid extends kd_test_intake;
  function new(kd_env env);
    super.new(env);
    model.retire_wait = 1;
  endfunction

  task automatic body();
    int two[$] = '{2};
    bit [127:0] record;
    int unsigned serial2;
    int unsigned drops;
    int unsigned retires;

    set_timing(40, 400, 64, 32);
    sw.set_param(`KD_GP_GMAX, 200);
    sw.set_param(`KD_GP_MISS_TMO, 100);
    setup_links(4, 1, 100, 300, KD_SRC_ON_OFF);
    enable();
    commit_ok();
    wait_active(4, 2_000_000);
    env.clocks(5_000);

    // wrong LLIDs inside the window
    hold_awaiting(two);
    record = env.mac.reports[queued_report(2)].record;
    serial2 = model.serial[2];
    send_llid(record, 15'h103);
    send_llid(record, `KD_LLID_BCAST);
    send_llid(record, 15'h4102);
    env.clocks(200);
    if (model.count[`KD_C_DROP_LLID] != 3) tb_error($sformatf("model counts %0d DROP_LLID", model.count[`KD_C_DROP_LLID]));
    check_counter(`KD_C_DROP_LLID, "three wrong LLIDs");
    check_counter(`KD_C_RPT_ACCEPT, "three wrong LLIDs");
    if (!model.awaiting[2]) tb_error("link 2 lost its token to a wrong LLID");
    release_report(2);
    env.mac.hold = 0;
    wait_gates(2, 1, 100_000);
    if (model.serial[2] != (serial2 + 1) % 256)
      tb_error($sformatf("link 2 serial %0d after its REPORT, expected %0d", model.serial[2], (serial2 + 1) % 256));
    env.clocks(2_000);

    // wrong LLID beside a RETIRE
    drops = model.count[`KD_C_DROP_LLID];
    retires = model.retires_served;
    for (int offset = 0; offset < 32; offset++) begin
      kd_upstream lost;
      bit [31:0] retire_now;
      wait_gates(3, 1, 100_000);
      lost = take_report(3);
      if (lost == null) return;
      retire_now = model.window_e[3] + model.gp(`KD_GP_MISS_TMO);
      while (tdiff(env.tb.now, retire_now - 1) < 0) @(negedge env.tb.clk);
      repeat (offset) @(negedge env.tb.clk);
      send_llid(lost.record, 15'h1ff);
    end
    wait_gates(3, 1, 100_000);
    if (model.count[`KD_C_DROP_LLID] != drops + 32)
      tb_error($sformatf("model counts %0d DROP_LLID, expected %0d", model.count[`KD_C_DROP_LLID], drops + 32));
    if (model.retires_served != retires + 32)
      tb_error($sformatf("model served %0d RETIREs, expected 32", model.retires_served - retires));
    check_counter(`KD_C_DROP_LLID, "wrong LLIDs beside RETIREs");
    check_counter(`KD_C_REPOLL, "wrong LLIDs beside RETIREs");
    env.clocks(5_000);
  endtask
endclass

// STALE RE-POLLS
// With CTRL.ENABLE at 0, link 2's GATE is cancelled behind link 1's stalled
// GATE and link 3's window retires without its REPORT, so a CANCEL and a
// RETIRE wait at the intake. A time load closes both tokens. When CTRL.ENABLE
// is set again, both re-polls are served ahead of the STARTs, fail the token
// rule and count DROP_STALE, and both links restart with their START.
class kd_test_repoll_stale extends kd_test_intake;
  function new(kd_env env);
    super.new(env);
    onu_params = '{guard: 1, report: 2, laser_on: 0, laser_off: 0, sync: 0};
    irq_allowed[`KD_IRQ_DEADLINE] = 1;
  endfunction

  task automatic body();
    int held[$] = '{1, 2, 3};
    int unsigned serial[4];
    int unsigned gates[4];
    int first[4];
    bit [31:0] cancels;
    bit [31:0] value;
    bit [31:0] retire_by;
    int unsigned stale_from;

    set_timing(40, 400, 12, 4);
    sw.set_param(`KD_GP_MISS_TMO, 300);
    setup_links(4, 1, 200, 200, KD_SRC_SILENT);
    foreach (env.onus[i]) if (env.onus[i] != null) env.onus[i].late_ok = 1;
    enable();
    commit_ok();
    wait_active(4, 1_000_000);
    env.clocks(10_000);

    hold_awaiting(held);
    for (int i = 1; i < 4; i++) serial[i] = model.serial[i];
    read_counter(`KD_C_GATE_CANCEL, cancels);
    stale_from = model.count[`KD_C_DROP_STALE];

    // CANCEL while disabled
    release_report(1);
    wait_busy(1, 200);
    stall_when_presented(1);
    env.clocks(20);
    release_report(2);
    wait_busy(2, 200);
    disable_intake();
    env.clocks(400);
    check_stall_done();
    read_counter(`KD_C_GATE_CANCEL, value);
    if (value != cancels + 1) begin
      tb_error($sformatf("GATE_CANCEL moved from %0d to %0d, expected link 2's cancel", cancels, value));
      return;
    end
    model.gate_cancelled(2, env.tb.now);

    // RETIRE while disabled
    retire_by = model.window_e[3] + model.gp(`KD_GP_MISS_TMO) + 20;
    while (tdiff(env.tb.now, retire_by) <= 0) env.clocks(50);
    if (model.retire_pending[3] != int'(serial[3])) tb_error("link 3's window retired without a pending RETIRE");
    check_counter(`KD_C_DROP_STALE, "re-polls pending");

    // both tokens close at the load, and the re-polls still wait
    time_load(env.tb.now + 5_000);
    env.clocks(400);
    check_counter(`KD_C_DROP_STALE, "after the load");
    check_counter(`KD_C_REPOLL, "after the load");

    for (int link = 2; link < 4; link++) gates[link] = env.scoreboard.gates_per_link[link];
    enable();
    env.mac.hold = 0;
    if (model.count[`KD_C_DROP_STALE] < stale_from + 2)
      tb_error($sformatf("model counts %0d stale re-polls, expected link 2's CANCEL and link 3's RETIRE",
                         model.count[`KD_C_DROP_STALE] - stale_from));

    // first GATE of each link after the enable
    first[2] = -1;
    first[3] = -1;
    for (longint unsigned waited = 0; waited < 100_000 && (first[2] < 0 || first[3] < 0); waited++) begin
      @(negedge env.tb.clk);
      for (int link = 2; link < 4; link++)
        if (first[link] < 0 && env.scoreboard.gates_per_link[link] != gates[link]) first[link] = model.serial[link];
    end
    for (int link = 2; link < 4; link++) begin
      int expected = (serial[link] + ((link == 2) ? 2 : 1)) % 256;
      if (first[link] < 0) tb_error($sformatf("link %0d not granted after the enable", link));
      else if (first[link] != expected)
        tb_error($sformatf("link %0d restarts with serial %0d, expected %0d", link, first[link], expected));
    end
    env.clocks(2_000);
    check_counter(`KD_C_DROP_STALE, "after the enable");
    check_counter(`KD_C_REPOLL, "after the enable");
    env.clocks(5_000);
  endtask
endclass

// TABLE REQUESTS BEHIND A COMMIT POINT
// Link 0's REPORT is the held request that lands a commit of GMAX. The
// REPORTs of six more links wait at the MAC meanwhile and follow it 20 clocks
// later, and four REPORTs whose drift exceeds DRIFT_LIMIT follow those two
// clocks apart, the first 28, 33 or 38 clocks behind link 0's. Link 0 and the
// six are granted, and the four links are quarantined, so their zeroing table
// requests end in kd_alloc while grants of the same epoch go to the timeline
// one every few clocks. Every
// quarantined link is reranged before the next trial. The report time of
// 32 TQ keeps a drifted REPORT inside its window, and the guard of 24 TQ
// keeps a drifted burst off its neighbours.
class kd_test_two_ends extends kd_test_intake;
  localparam int DRIFTING = 4;
  localparam int LINKS = 11;

  function new(kd_env env);
    super.new(env);
    onu_params = '{guard: 24, report: 32, laser_on: 4, laser_off: 2, sync: 4};
    model.retire_wait = 1;
  endfunction

  task automatic body();
    int opener[$] = '{0};
    bit [31:0] gmax = 40;

    set_timing(40, 200, 64, 32);
    sw.set_param(`KD_GP_GMAX, gmax);
    sw.set_param(`KD_GP_MIN_GRANT, 20);
    sw.set_param(`KD_GP_MISS_TMO, 20_000);
    setup_links(LINKS, 1, 60, 60, KD_SRC_SILENT);
    enable();
    commit_ok();
    wait_active(LINKS, 1_000_000);
    env.clocks(2_000);

    for (int trial = 0; trial < 3; trial++) begin
      kd_upstream reports[int];
      int unsigned gates[int];
      int unsigned drifts = model.count[`KD_C_DROP_DRIFT];
      longint unsigned waited;

      // the next REPORT of each drifting link shows 20 TQ of drift
      for (int link = 1; link <= DRIFTING; link++) begin
        env.onus[link].rtt = (env.onus[link].rtt == 60) ? 80 : 60;
        env.onus[link].rtt_nominal = env.onus[link].rtt;
        gates[link] = env.scoreboard.gates_per_link[link];
      end
      waited = 0;
      while (reports.size() < DRIFTING && waited < 100_000) begin
        env.clocks(10);
        waited += 10;
        for (int link = 1; link <= DRIFTING; link++)
          if (!reports.exists(link) && env.scoreboard.gates_per_link[link] != gates[link]) begin
            reports[link] = take_report(link);
            if (reports[link] == null) return;
          end
      end
      if (reports.size() < DRIFTING) begin
        tb_error($sformatf("trial %0d: %0d of %0d drifting links granted", trial, reports.size(), DRIFTING));
        return;
      end

      // link 0 opens the next cycle
      for (int tries = 0; ; tries++) begin
        if (tries > 4000) begin
          tb_error("hold point never reached");
          return;
        end
        env.clocks(1);
        env.mac.hold = 1;
        if (model.served[0] && model.awaiting[0] && queued_report(0) >= 0) break;
        env.mac.hold = 0;
        env.clocks(13);
      end
      wait_arrived(opener);
      gmax = (gmax == 40) ? 50 : 40;
      sw.set_param(`KD_GP_GMAX, gmax);
      commit_done = 0;
      fork
        begin
          commit_ok();
          commit_done = 1;
        end
      join_none
      env.clocks(4000);
      if (commit_done) tb_error("commit landed before link 0's REPORT");
      release_report(0);
      env.clocks(20);
      env.mac.hold = 0;
      env.clocks(8 + 5 * trial);
      for (int link = 1; link <= DRIFTING; link++) begin
        env.mac.raw.push_back(reports[link]);
        env.clocks(2);
      end
      wait (commit_done);

      // quarantine and reranging
      waited = 0;
      while ((model.count[`KD_C_DROP_DRIFT] != drifts + DRIFTING || model.active_links() != LINKS) &&
             waited < 300_000) begin
        env.clocks(100);
        waited += 100;
      end
      if (model.count[`KD_C_DROP_DRIFT] != drifts + DRIFTING) begin
        tb_error($sformatf("trial %0d: %0d of %0d drifts seen", trial, model.count[`KD_C_DROP_DRIFT] - drifts,
                           DRIFTING));
        return;
      end
      if (model.active_links() != LINKS) begin
        tb_error($sformatf("trial %0d: %0d links active after the reranging", trial, model.active_links()));
        return;
      end
      for (int link = 1; link <= DRIFTING; link++)
        if (model.rtt[link] != env.onus[link].rtt)
          tb_error($sformatf("trial %0d: link %0d reranged to RTT %0d, ONU RTT %0d", trial, link, model.rtt[link],
                             env.onus[link].rtt));
      check_counter(`KD_C_DROP_DRIFT, $sformatf("trial %0d", trial));
      tb_info($sformatf("trial %0d: %0d links quarantined and reranged by clock %0d", trial, DRIFTING, env.tb.cycle));
    end
    env.clocks(2_000);
  endtask
endclass

// POLLING CYCLE OPENED BY A RE-POLL
// One link alone opens a cycle with every request. Some of its REPORTs are
// lost, so the RETIRE of the window opens the next cycle instead. The cycle
// figures are read after every opening and held to the model's range for it,
// also for cycles from one RETIRE to the next.
class kd_test_cycle_repoll extends kd_test_intake;
  function new(kd_env env);
    super.new(env);
    model.retire_wait = 1;
  endfunction

  task automatic body();
    int lost[$] = '{3, 4, 7, 10, 11};

    set_timing(40, 400, 64, 32);
    sw.set_param(`KD_GP_MIN_GRANT, 40);
    sw.set_param(`KD_GP_MISS_TMO, 300);
    setup_links(1, 1, 250, 250, KD_SRC_SILENT);
    enable();
    commit_ok();
    wait_active(1, 1_000_000);
    env.clocks(5_000);

    // clear with no record moving
    env.mac.hold = 1;
    env.mac.burst_hold = 1;
    env.sink.stall_left = 40;
    env.clocks(6);
    sw.write(`KD_A_CNT_CLEAR, 1);
    env.clocks(4);
    env.mac.hold = 0;
    env.mac.burst_hold = 0;
    check_cycles("after CNT_CLEAR");

    for (int window = 0; window < 14; window++) begin
      int unsigned openings = model.stat.openings;
      longint unsigned waited = 0;
      foreach (lost[k]) if (lost[k] == window) env.mac.drop_link = 0;
      while (model.stat.openings == openings && waited < 200_000) begin
        env.clocks(10);
        waited += 10;
      end
      if (model.stat.openings == openings) begin
        tb_error($sformatf("window %0d: no cycle opened", window));
        return;
      end
      env.clocks(60);
      check_cycles($sformatf("window %0d, %0d re-poll openings", window, model.stat.repoll_openings));
    end
    if (model.stat.repoll_openings != lost.size())
      tb_error($sformatf("%0d cycles opened by a RETIRE, expected %0d", model.stat.repoll_openings, lost.size()));
    if (model.stat.late_requests != 0) tb_error("a re-poll was learned late");
  endtask
endclass

// RESTART WITH PENDING RETIRE RE-POLLS
// Every link is ranged with its REPORTs lost, so after the disable each one
// holds a pending RETIRE. The enable releases all 256 together, and weighted
// mode takes one granting request every 16 clocks or so, which is slower than
// the first links come back with their REPORTs. The intake's own cycle
// numbers must still show every link granted within two polling cycles.
class kd_test_restart_repolls extends kd_test_base;
  bit measure;  // silent links at the target REPORT rate, latency held to 96 clocks

  function new(kd_env env);
    super.new(env);
    onu_params = '{guard: 1, report: 2, laser_on: 1, laser_off: 0, sync: 0};
    watchdog_cycles = 1_500_000;
  endfunction

  task automatic body();
    kd_rand pick = rand_stream(test_seed, 5000);
    int worst = 0;
    int worst_link = -1;
    longint unsigned rise;
    kd_request released[$];

    set_timing(30, 110, 100, 64);
    sw.set_param(`KD_GP_MODE, `KD_MODE_WEIGHTED);
    sw.set_param(`KD_GP_BUDGET, 768);
    sw.set_param(`KD_GP_GMAX, 6);
    sw.set_param(`KD_GP_QSCALE, 40);
    // A pair of idle windows then takes 12 TQ, one REPORT every 32 clocks.
    if (measure) sw.set_param(`KD_GP_MIN_GRANT, 3);
    setup_links(256, 2, 40, 100, KD_SRC_SILENT);
    for (int l = 0; l < 256; l++) begin
      kd_link_entry_t entry = link_entry(l, l / 2);
      entry.weight = 8'(pick.range(100, 255));
      sw.write_link(l, entry);
    end
    bring_up_quiet(256, 2_500_000);
    rise = env.tb.cycle;
    foreach (model.inflight[l])
      if (model.inflight[l] != null && model.inflight[l].intake_clock == 0) released.push_back(model.inflight[l]);
    env.scoreboard.keep_latency = measure;
    env.scoreboard.keep_rx = measure;

    // Gaps of the bring-up are not judged, so every link counts from the
    // cycle in force at the enable.
    foreach (probe_served_cycle[l]) probe_served_cycle[l] = probe_cycle;

    // Silent links would give a REPORT every 16 clocks, faster than weighted
    // mode takes them. On-off sources keep the windows at about 3 TQ a link.
    if (!measure)
      foreach (env.onus[o])
        if (env.onus[o] != null)
          foreach (env.onus[o].sources[l]) begin
            env.onus[o].sources[l].frame_gap = 24;
            env.onus[o].sources[l].on_mean = 1500;
            env.onus[o].sources[l].off_mean = 1500;
            env.onus[o].sources[l].mode = KD_SRC_ON_OFF;
          end

    for (int step = 0; step < 200 && !test_done; step++) begin
      env.clocks(100);
      foreach (probe_served_cycle[l]) begin
        int gap = int'(16'(probe_cycle - probe_served_cycle[l]));
        if (model.link_is_active(l) && gap > worst) begin
          worst = gap;
          worst_link = l;
        end
      end
      if (worst > 2) begin
        tb_error($sformatf("link %0d not granted by the intake since its cycle %0d, now cycle %0d", worst_link,
                           probe_served_cycle[worst_link], probe_cycle));
        return;
      end
    end
    tb_info($sformatf("every link granted within %0d intake cycles, cycle %0d at the end", worst, probe_cycle));
    tb_info($sformatf("%0d releases replayed in the order of the window starts, %0d REPORTs between released re-polls, %0d grants moved by the order",
                      model.releases_replayed, model.release_reports, model.release_moved));
    if (measure) check_latency(rise, released);
  endtask

  // REPORT TO GATE ACROSS THE RELEASE
  // The release ends with the GATE of the last re-poll the enable released,
  // and a REPORT transferred before that clock counts as taken during it.
  // REPORTs queued at the MAC meanwhile follow in a burst, so the figures
  // after the release are split at the last transfer above 96 clocks.
  function void check_latency(longint unsigned rise, kd_request released[$]);
    kd_scoreboard sb = env.scoreboard;
    string phases[3] = '{"during the release", "after it up to the last miss", "after the last miss"};
    longint unsigned release_end = rise;
    longint unsigned last_miss = 0;
    int unsigned latency_max[3] = '{0, 0, 0};
    longint unsigned latency_sum[3] = '{0, 0, 0};
    int unsigned count[3] = '{0, 0, 0};
    int crowded = 0;
    real spacing;

    foreach (released[k])
      if (!released[k].seen) tb_error($sformatf("released re-poll of link %0d shows no GATE", released[k].link));
      else if (released[k].gate_clock > release_end) release_end = released[k].gate_clock;
    foreach (sb.latency_log[k])
      if (sb.latency_from[k] >= release_end && sb.latency_log[k] > 96) last_miss = sb.latency_from[k];
    foreach (sb.latency_log[k]) begin
      int phase = (sb.latency_from[k] < release_end) ? 0 : (sb.latency_from[k] <= last_miss) ? 1 : 2;
      count[phase]++;
      latency_sum[phase] += sb.latency_log[k];
      if (sb.latency_log[k] > latency_max[phase]) latency_max[phase] = sb.latency_log[k];
    end
    for (int i = 2; i < sb.rx_times.size(); i++)
      if (tdiff(sb.rx_times[i], sb.rx_times[i-2]) < 3) crowded++;
    spacing = (sb.rx_times.size() > 1) ?
              16.0 / 3.0 * tdiff(sb.rx_times[$], sb.rx_times[0]) / (sb.rx_times.size() - 1) : 0;

    tb_info($sformatf("%0d re-polls released, the last GATE %0d clocks after the enable, %0d REPORTs received, one every %0.1f clocks",
                      released.size(), release_end - rise, sb.rx_times.size(), spacing));
    if (last_miss != 0) tb_info($sformatf("last REPORT above 96 clocks transferred %0d clocks after the release",
                                          last_miss - release_end));
    foreach (phases[p])
      tb_info($sformatf("%s: %0d REPORTs, latency max %0d mean %0d clocks", phases[p], count[p], latency_max[p],
                        count[p] ? latency_sum[p] / count[p] : 0));
    if (crowded > 0) tb_error($sformatf("%0d times three REPORTs arrived within 16 clocks", crowded));
    if (spacing < 30.0 || spacing > 40.0) tb_error($sformatf("REPORTs every %0.1f clocks, not about 32", spacing));
    if (released.size() < 200) tb_error($sformatf("only %0d re-polls released", released.size()));
    if (count[0] == 0 || count[1] + count[2] < 200) tb_error("too few GATEs measured");
    if (umax(latency_max[0], latency_max[1]) > 96)
      tb_error($sformatf("s_rpt to m_gate latency up to %0d clocks during the release and %0d after it, above 96",
                         latency_max[0], latency_max[1]));
  endfunction
endclass

// RESTART LATENCY
// The same restart with silent links, so the REPORTs come at the target rate
// from the first windows the release places.
class kd_test_restart_latency extends kd_test_restart_repolls;
  function new(kd_env env);
    super.new(env);
    measure = 1;
  endfunction
endclass

// REPORTS BETWEEN RELEASED RE-POLLS
// Weighted links with backlogged sources hold large demands in the level
// table. In each round two thirds of the links lose one REPORT, and the block
// is disabled just after a polling cycle opens, so each of them holds a
// RETIRE at the enable, which zeroes its entry. The REPORTs of the other
// links wait at the MAC meanwhile, and all but one are of links not served in
// the cycle, so the intake takes them between the RETIREs and each grant
// depends on how many entries were zeroed before it. The model takes that
// order from the window starts.
class kd_test_restart_order extends kd_test_intake;
  int links = 24;

  function new(kd_env env);
    super.new(env);
    model.retire_wait = 1;
  endfunction

  task automatic body();
    kd_rand pick = rand_stream(test_seed, 5000);

    set_timing(30, 110, 100, 64);
    sw.set_param(`KD_GP_MODE, `KD_MODE_WEIGHTED);
    sw.set_param(`KD_GP_BUDGET, 240);
    sw.set_param(`KD_GP_GMAX, 240);
    sw.set_param(`KD_GP_QSCALE, 40);
    sw.set_param(`KD_GP_MISS_TMO, 2000);
    setup_links(links, 1, 40, 100, KD_SRC_SILENT);
    for (int l = 0; l < links; l++) begin
      kd_link_entry_t entry = link_entry(l, l);
      entry.weight = 8'(pick.range(1, 255));
      sw.write_link(l, entry);
    end
    enable();
    commit_ok();
    wait_active(links, 1_000_000);
    foreach (env.onus[o])
      if (env.onus[o] != null) foreach (env.onus[o].sources[l]) env.onus[o].sources[l].mode = KD_SRC_BACKLOG;
    env.clocks(20_000);

    for (int round = 0; round < 3 && !test_done; round++) restart_round(round);
    tb_info($sformatf("%0d releases replayed, %0d REPORTs taken between released re-polls, %0d grants moved by the order, %0d grants checked",
                      model.releases_replayed, model.release_reports, model.release_moved, model.grants_checked));
    if (model.releases_abandoned != 0) tb_error($sformatf("%0d releases checked in the model's first order",
                                                         model.releases_abandoned));
    if (model.release_reports == 0) tb_error("no REPORT was taken between released re-polls");
    if (model.release_moved == 0) tb_error("no grant depended on the order of the release");
  endtask

  task automatic restart_round(int round);
    int all[$];
    int lost[$];
    int kept[$];
    int unsigned gates[`KD_NLINK];
    bit [31:0] timeout = model.gp(`KD_GP_MISS_TMO);
    bit [31:0] retire_from;
    bit [31:0] retire_to;
    int opened;
    int unsigned replayed = model.releases_replayed;
    int unsigned between = model.release_reports;
    int unsigned moved = model.release_moved;
    longint unsigned waited = 0;
    bit ready = 0;

    for (int l = 0; l < links; l++) begin
      all.push_back(l);
      if (l % 3 != round) lost.push_back(l);
      else kept.push_back(l);
    end

    // one REPORT lost for each link of the round
    hold_awaiting(all);
    foreach (lost[k]) void'(take_report(lost[k]));
    retire_from = model.window_e[lost[0]] + timeout;
    retire_to = retire_from;
    foreach (lost[k]) begin
      bit [31:0] retire = model.window_e[lost[k]] + timeout;
      if (tdiff(retire, retire_from) < 0) retire_from = retire;
      if (tdiff(retire, retire_to) > 0) retire_to = retire;
    end

    // The kept links go on until each has a window placed after the lost
    // ones ended, and the block is disabled in the clock after the next cycle
    // opens, with the later REPORTs held.
    foreach (kept[k]) gates[kept[k]] = env.scoreboard.gates_per_link[kept[k]];
    env.mac.hold = 0;
    while (!ready && tdiff(env.tb.now, retire_from - 40) < 0) begin
      @(negedge env.tb.clk);
      ready = 1;
      foreach (kept[k]) if (env.scoreboard.gates_per_link[kept[k]] == gates[kept[k]]) ready = 0;
    end
    opened = model.cycle;
    while (model.cycle == opened && tdiff(env.tb.now, retire_from - 40) < 0) @(negedge env.tb.clk);
    env.mac.hold = 1;
    if (!ready || model.cycle == opened) begin
      tb_error($sformatf("round %0d: no polling cycle opened before the lost windows retire", round));
      return;
    end
    disable_intake();

    // every kept window retires later than all the lost ones
    while (tdiff(env.tb.now, retire_to + 20) <= 0 || !retire_clear(timeout)) env.clocks(10);
    foreach (lost[k])
      if (model.retire_pending[lost[k]] < 0) tb_error($sformatf("round %0d: link %0d holds no RETIRE", round, lost[k]));
    enable();
    env.mac.hold = 0;

    while (model.releases_replayed == replayed && waited < 100_000) begin
      env.clocks(50);
      waited += 50;
    end
    if (model.releases_replayed == replayed) tb_error($sformatf("round %0d: the release order never settled", round));
    tb_info($sformatf("round %0d: %0d RETIREs released, %0d REPORTs between them, %0d grants moved by the order",
                      round, lost.size(), model.release_reports - between, model.release_moved - moved));
    env.clocks(10_000);
  endtask
endclass

// CTRL.ENABLE FALLING NEXT TO INTAKE WORK
// No REPORT is held back at the disabling writes. One link is polled only by
// its retirements while the write of CTRL.ENABLE = 0 moves clock by clock
// across the clock in which its RETIRE entry is set. Then 64 links are ranged
// with their REPORTs lost, so the enable releases one RETIRE for each, and
// the enable falls while REPORTs of links served since the release wait in
// the intake for the re-polls still to come.
class kd_test_enable_fall extends kd_test_intake;
  int          links = 64;
  int unsigned seen_pending;
  int unsigned seen_issued;
  int          nearest_pending = -1000;  // largest b - s seen pending
  int          nearest_issued = 1000;    // smallest b - s seen issued

  function new(kd_env env);
    super.new(env);
    model.retire_wait = 1;
    watchdog_cycles = 1_500_000;
  endfunction

  task automatic body();
    set_timing(10, 60, 16, 8);
    sw.set_param(`KD_GP_GMAX, 100);
    sw.set_param(`KD_GP_MISS_TMO, 200);
    setup_links(1, 1, 30, 30, KD_SRC_SILENT);
    enable();
    commit_ok();
    wait_active(1, 400_000);
    retire_sweep();

    // weighted mode takes a granting request every 16 clocks or so, slower
    // than the first links come back with their REPORTs
    sw.set_param(`KD_GP_MODE, `KD_MODE_WEIGHTED);
    add_links();
    bring_up_quiet(links, 1_000_000);
    fall_behind_reports(0, 1);
    for (int round = 1; round < 3 && !test_done; round++) begin
      release_retires();
      fall_behind_reports(round, 1 + 4 * round);
    end
  endtask

  // RETIRE AROUND THE WRITE
  // The bench ticks now in the clocks whose count is 0, 5 or 10 modulo 16,
  // so the clock in which now passes E + MISS_TIMEOUT is known ahead. The
  // first write lands on it and measures the delays from the call to the
  // response and from that clock to the RETIRE entry, and the later ones aim
  // at the response clocks around the entry.
  function longint unsigned next_tick(longint unsigned clock);
    while (clock % 16 != 0 && clock % 16 != 5 && clock % 16 != 10) clock++;
    return clock;
  endfunction

  task automatic retire_sweep();
    int targets[$] = '{0, -3, -2, -1, 0, 1, 2, 3, 4, 5, 6, 2, 3, 2, 3, 12};
    bit [31:0] timeout = model.gp(`KD_GP_MISS_TMO);
    int response_delay = 0;
    int entry_delay = 0;
    env.mac.drop_permille = 1000;
    model.settle_tq = 150;
    env.clocks(16 * `KD_NLINK);
    foreach (targets[k]) begin
      longint unsigned waited = 0;
      longint unsigned crossing;
      longint unsigned call;
      int unsigned retires;
      int unsigned gates;
      longint unsigned b;
      longint unsigned s;
      int delta;
      bit issued;
      string label;
      if (test_done) return;

      while (!model.awaiting[0] && waited < 100_000) begin
        env.clocks(1);
        waited++;
      end
      if (!model.awaiting[0]) begin
        tb_error($sformatf("sweep %0d: link 0 awaits no window", k));
        return;
      end
      while (tdiff(env.tb.now, model.window_e[0] + timeout - 1) < 0) env.clocks(1);
      crossing = next_tick(next_tick(env.tb.cycle) + 1) + 1;
      call = crossing + entry_delay + targets[k] - response_delay;
      if (k == 0) call = crossing;
      if (call < env.tb.cycle) call = env.tb.cycle;

      retires = probe_retires;
      gates = env.scoreboard.gates_per_link[0];
      env.clocks(call - env.tb.cycle);
      sw.write(`KD_A_CTRL, 0);
      b = sw.response_clock;
      while (probe_retires == retires && waited < 120_000) begin
        env.clocks(1);
        waited++;
      end
      if (probe_retires == retires || probe_retire_link != 0) begin
        tb_error($sformatf("sweep %0d: no RETIRE entry of link 0 after the write", k));
        return;
      end
      s = probe_retire_clock;
      delta = int'(b) - int'(s);
      response_delay = int'(b - call);
      entry_delay = int'(s) - int'(crossing);

      // an issued RETIRE shows its GATE well within the model's settle time
      while (tdiff(env.tb.now, model.fall_now + model.settle_tq + 20) <= 0) env.clocks(10);
      issued = env.scoreboard.gates_per_link[0] != gates;
      label = $sformatf("RETIRE entry in clock s, write response in s%s%0d", delta < 0 ? "" : "+", delta);
      if (trace) tb_info($sformatf("%s: %s", label, issued ? "issued" : "pending"));
      if (issued && delta <= 2) tb_error($sformatf("%s: issued and granted, expected pending", label));
      if (!issued && delta >= 3) tb_error($sformatf("%s: left pending, expected issued", label));
      if (issued) begin
        seen_issued++;
        if (delta < nearest_issued) nearest_issued = delta;
      end else begin
        seen_pending++;
        if (delta > nearest_pending) nearest_pending = delta;
      end
      check_counter(`KD_C_REPOLL, label);

      // The rise sets the START bit of all 256 links, and the intake drops
      // them one at a time, so it is idle again only some thousand clocks later.
      enable();
      env.clocks(16 * `KD_NLINK);
    end
    tb_info($sformatf("RETIRE sweep: %0d left pending (b - s up to %0d), %0d issued (b - s from %0d), response %0d clocks after the call, entry %0d clocks after now passes E + MISS_TIMEOUT",
                      seen_pending, nearest_pending, seen_issued, nearest_issued, response_delay, entry_delay));
    if (nearest_pending != 2 || nearest_issued != 3)
      tb_error($sformatf("the sweep did not meet both sides of the boundary (pending up to %0d, issued from %0d)",
                         nearest_pending, nearest_issued));
    env.mac.drop_permille = 0;
    model.settle_tq = 1000;
  endtask

  // REPORTS WAITING AT THE FALL
  // Links 1 to 63 sit two to an ONU behind link 0.
  task automatic add_links();
    for (int o = 1; o <= (links - 1 + 1) / 2; o++) begin
      kd_onu onu = env.onu(o, env.rng.range(20, 40), onu_params);
      sw.write_onu(o, onu_params);
    end
    for (int i = 1; i < links; i++) begin
      kd_source source = new(rand_stream(test_seed, 1000 + i), KD_SRC_SILENT);
      env.onus[(i + 1) / 2].add_link(i, 15'h100 + i, source);
      sw.write_link(i, link_entry(i, (i + 1) / 2));
    end
  endtask

  // Every window retires while the block is disabled, so the enable releases
  // one RETIRE for each link.
  task automatic release_retires();
    env.mac.drop_permille = 1000;
    while (env.scoreboard.bmon.list.size() > 0 || !retire_clear(model.gp(`KD_GP_MISS_TMO))) env.clocks(20);
    env.clocks(200);
    env.mac.drop_permille = 0;
    enable();
  endtask

  // Waits for the given number of REPORTs taken since the release while at
  // least 16 released re-polls have shown no GATE, and disables the block.
  task automatic fall_behind_reports(int round, int reports);
    int unsigned accepted = model.count[`KD_C_RPT_ACCEPT];
    int unsigned disabled = model.count[`KD_C_DROP_DISABLE];
    int unsigned left = model.repolls_left;
    longint unsigned waited = 0;
    int open;
    string label = $sformatf("round %0d", round);

    forever begin
      env.clocks(1);
      open = 0;
      foreach (model.inflight[i])
        if (model.inflight[i] != null && model.inflight[i].intake_clock == 0) open++;
      if (model.count[`KD_C_RPT_ACCEPT] - accepted >= reports) break;
      if (open < 16 || ++waited > 20_000) begin
        tb_error($sformatf("%s: %0d re-polls without a GATE after %0d REPORTs", label, open,
                           model.count[`KD_C_RPT_ACCEPT] - accepted));
        return;
      end
    end

    // segments stay off the port, because the burst monitor has no rule for this clock
    env.mac.burst_hold = 1;
    sw.write(`KD_A_CTRL, 0);
    env.clocks(4);
    env.mac.burst_hold = 0;
    tb_info($sformatf("%s: disabled after %0d REPORTs with %0d released re-polls without a GATE, last REPORT taken %0d clocks before the write response",
                      label, model.count[`KD_C_RPT_ACCEPT] - accepted, open, sw.response_clock - model.last_accepted.intake_clock));

    while (tdiff(env.tb.now, model.fall_now + model.settle_tq + 50) <= 0) env.clocks(50);
    tb_info($sformatf("%s: %0d REPORTs taken, %0d dropped as disabled, %0d re-polls left pending", label,
                      model.count[`KD_C_RPT_ACCEPT] - accepted, model.count[`KD_C_DROP_DISABLE] - disabled,
                      model.repolls_left - left));
    check_counter(`KD_C_RPT_ACCEPT, label);
    check_counter(`KD_C_DROP_DISABLE, label);
    check_counter(`KD_C_REPOLL, label);
    foreach (model.inflight[i])
      if (model.inflight[i] != null)
        tb_error($sformatf("%s: %s of link %0d taken before the fall has no GATE", label,
                           model.kind_name(model.inflight[i].kind), i));
    if (model.repolls_left == left) tb_error($sformatf("%s: no re-poll was left pending by the fall", label));
  endtask
endclass

// REPORT AT THE WINDOW EDGES
// Copies of link 0's REPORT carry receive times one TQ outside both ends of
// [S - RX_TOLERANCE, E + RX_TOLERANCE], then one exactly on an end, each with
// the measured RTT of the REPORT it copies. The two outside count
// DROP_WINDOW and leave the token, and the one on the edge is accepted and
// grants the next window. RX_TOLERANCE is 13 rather than its reset value.
// Last, a commit made while the block is disabled lowers RX_TOLERANCE to 5
// with a window of the old value out, and that window's REPORT is then
// judged with 5.
class kd_test_report_edges extends kd_test_intake;
  localparam int TOLERANCE = 13;
  localparam int LOWERED = 5;

  function new(kd_env env);
    super.new(env);
  endfunction

  task automatic body();
    int zero[$] = '{0};

    set_timing(40, 400, 64, 32);
    sw.set_param(`KD_GP_GMAX, 200);
    sw.set_param(`KD_GP_RX_TOL, TOLERANCE);
    sw.set_param(`KD_GP_MISS_TMO, 3000);
    setup_links(2, 1, 100, 300, KD_SRC_ON_OFF);
    enable();
    commit_ok();
    wait_active(2, 2_000_000);
    env.clocks(2_000);

    for (int round = 0; round < 4; round++) begin
      kd_upstream report;
      bit [127:0] record;
      bit [31:0] measured;
      bit [31:0] low;
      bit [31:0] high;
      bit [31:0] dynamic;
      int unsigned serial;
      int unsigned gates;
      int unsigned windows_from = model.count[`KD_C_DROP_WINDOW];
      int unsigned accepted_from = model.count[`KD_C_RPT_ACCEPT];
      string label = $sformatf("round %0d", round);

      hold_awaiting(zero);
      report = take_report(0);
      if (report == null) return;
      record = report.record;
      measured = record[`KD_R_RXTIME] - record[`KD_R_TSTAMP];
      low = model.window_s[0] - TOLERANCE;
      high = model.window_e[0] + TOLERANCE;
      serial = model.serial[0];

      // one TQ outside each end
      record[`KD_R_RXTIME] = low - 1;
      record[`KD_R_TSTAMP] = low - 1 - measured;
      send_record(record);
      record[`KD_R_RXTIME] = high + 1;
      record[`KD_R_TSTAMP] = high + 1 - measured;
      send_record(record);
      wait_sent();
      expect_counter(`KD_C_DROP_WINDOW, windows_from + 2, {label, ", outside"});
      expect_counter(`KD_C_RPT_ACCEPT, accepted_from, {label, ", outside"});
      expect_awaiting(0, serial, measured, {label, ", outside"}, dynamic);

      // on the edge
      record[`KD_R_RXTIME] = (round % 2) ? high : low;
      record[`KD_R_TSTAMP] = record[`KD_R_RXTIME] - measured;
      gates = env.scoreboard.gates_per_link[0];
      send_record(record);
      wait_sent();
      expect_counter(`KD_C_RPT_ACCEPT, accepted_from + 1, {label, ", on the edge"});
      expect_counter(`KD_C_DROP_WINDOW, windows_from + 2, {label, ", on the edge"});
      wait_next_gate(0, gates, {label, ", on the edge"});
      if (model.serial[0] != (serial + 1) % 256)
        tb_error($sformatf("%s: GATE serial %0d, expected %0d", label, model.serial[0], (serial + 1) % 256));
      tb_info($sformatf("%s: window [%0d, %0d] dropped at %0d and %0d, accepted at %0d", label, low, high, low - 1,
                        high + 1, (round % 2) ? high : low));
      env.mac.hold = 0;
      env.clocks(500);
    end

    // tolerance lowered with the window out
    begin
      kd_upstream report;
      bit [127:0] record;
      bit [31:0] measured;
      bit [31:0] start;
      bit [31:0] stop;
      bit [31:0] dynamic;
      int unsigned serial;
      int unsigned gates;
      int unsigned windows_from;
      int unsigned accepted_from;

      hold_awaiting(zero);
      report = take_report(0);
      if (report == null) return;
      record = report.record;
      measured = record[`KD_R_RXTIME] - record[`KD_R_TSTAMP];
      start = model.window_s[0];
      stop = model.window_e[0];
      serial = model.serial[0];
      disable_intake();
      sw.set_param(`KD_GP_RX_TOL, LOWERED);
      commit_ok();
      enable();
      env.clocks(100);
      windows_from = model.count[`KD_C_DROP_WINDOW];
      accepted_from = model.count[`KD_C_RPT_ACCEPT];

      record[`KD_R_RXTIME] = start - TOLERANCE;
      record[`KD_R_TSTAMP] = record[`KD_R_RXTIME] - measured;
      send_record(record);
      record[`KD_R_RXTIME] = stop + LOWERED + 1;
      record[`KD_R_TSTAMP] = record[`KD_R_RXTIME] - measured;
      send_record(record);
      wait_sent();
      expect_counter(`KD_C_DROP_WINDOW, windows_from + 2, "lowered tolerance, outside");
      expect_counter(`KD_C_RPT_ACCEPT, accepted_from, "lowered tolerance, outside");
      expect_awaiting(0, serial, measured, "lowered tolerance, outside", dynamic);

      record[`KD_R_RXTIME] = start - LOWERED;
      record[`KD_R_TSTAMP] = record[`KD_R_RXTIME] - measured;
      gates = env.scoreboard.gates_per_link[0];
      send_record(record);
      wait_sent();
      expect_counter(`KD_C_RPT_ACCEPT, accepted_from + 1, "lowered tolerance, on the edge");
      wait_next_gate(0, gates, "lowered tolerance, on the edge");
      tb_info($sformatf("lowered tolerance: window [%0d, %0d) dropped at %0d and %0d, accepted at %0d",
                        start, stop, start - TOLERANCE,
                        stop + LOWERED + 1, start - LOWERED));
      env.mac.hold = 0;
      env.clocks(500);
    end
  endtask
endclass

// DRIFT LIMIT EDGES
// Link 0's REPORT is sent with a measured RTT exactly DRIFT_LIMIT above the
// stored one, and the next exactly DRIFT_LIMIT below the new value. Both are
// accepted and the stored RTT takes each measured value, and the ONU's RTT
// follows each step so that its next burst stays on time. REPORTs
// DRIFT_LIMIT + 1 below and then above the stored RTT quarantine the link,
// each with its QUARANTINE event, and the link is reranged after each.
// DRIFT_LIMIT is 11 rather than its reset value.
class kd_test_drift_edges extends kd_test_intake;
  localparam int LIMIT = 11;

  function new(kd_env env);
    super.new(env);
  endfunction

  task automatic body();
    int zero[$] = '{0};
    int steps[4] = '{LIMIT, -LIMIT, -LIMIT - 1, LIMIT + 1};
    kd_onu onu;

    set_timing(40, 400, 64, 32);
    sw.set_param(`KD_GP_GMAX, 200);
    sw.set_param(`KD_GP_DRIFT_LIMIT, LIMIT);
    setup_links(2, 1, 100, 300, KD_SRC_ON_OFF);
    onu = env.onus[0];
    enable();
    commit_ok();
    wait_active(2, 2_000_000);
    env.clocks(2_000);

    foreach (steps[k]) begin
      kd_upstream report;
      bit [127:0] record;
      bit [31:0] measured;
      bit [31:0] dynamic;
      bit [31:0] event_word;
      int unsigned serial;
      int unsigned gates;
      int unsigned quarantines = sw.irq_seen[`KD_IRQ_QUARANTINE];
      int unsigned accepted_from = model.count[`KD_C_RPT_ACCEPT];
      int unsigned drifts_from = model.count[`KD_C_DROP_DRIFT];
      bit quarantine = steps[k] > LIMIT || steps[k] < -LIMIT;
      string label = $sformatf("step %0d", steps[k]);

      hold_awaiting(zero);
      report = take_report(0);
      if (report == null) return;
      record = report.record;
      measured = record[`KD_R_RXTIME] - record[`KD_R_TSTAMP] + steps[k];
      record[`KD_R_TSTAMP] = record[`KD_R_RXTIME] - measured;
      serial = model.serial[0];
      gates = env.scoreboard.gates_per_link[0];
      if (!quarantine) begin
        onu.rtt = measured;
        onu.rtt_nominal = measured;
      end
      send_record(record);
      wait_sent();

      if (!quarantine) begin
        expect_counter(`KD_C_RPT_ACCEPT, accepted_from + 1, label);
        expect_counter(`KD_C_DROP_DRIFT, drifts_from, label);
        wait_next_gate(0, gates, label);
        expect_awaiting(0, (serial + 1) % 256, measured, label, dynamic);
        tb_info($sformatf("%s: accepted, stored RTT %0d", label, measured));
      end else begin
        bit [31:0] words[4];
        bit [31:0] status;
        int found[$];
        expect_counter(`KD_C_RPT_ACCEPT, accepted_from, label);
        expect_counter(`KD_C_DROP_DRIFT, drifts_from + 1, label);
        sw.read_link(0, 1, words, status, dynamic);
        if (status[2:0] != `KD_ST_QUARANTINED && status[2:0] != `KD_ST_RANGING)
          tb_error($sformatf("%s: link 0 in state %0d after the drift", label, status[2:0]));

        // reranged at the ONU's own RTT
        env.mac.hold = 0;
        for (int waited = 0; model.state[0] != `KD_ST_ACTIVE && waited < 400_000; waited += 50) env.clocks(50);
        if (model.state[0] != `KD_ST_ACTIVE) begin
          tb_error($sformatf("%s: link 0 not reranged", label));
          return;
        end
        env.clocks(200);
        event_word = {`KD_EVC_QUARANTINE, 4'd0, measured[15:0], 8'd0};
        found = sw.events_popped.find_first_index(e) with (e == event_word);
        if (found.size() == 0) tb_error($sformatf("%s: no QUARANTINE event 0x%08x", label, event_word));
        if (sw.irq_seen[`KD_IRQ_QUARANTINE] == quarantines) tb_error($sformatf("%s: IRQ_STATUS.QUARANTINE not set", label));
        sw.read_link(0, 1, words, status, dynamic);
        if (status[31:16] != onu.rtt) tb_error($sformatf("%s: reranged to RTT %0d, ONU RTT %0d", label, status[31:16], onu.rtt));
        tb_info($sformatf("%s: quarantined at a measured RTT of %0d, reranged to %0d", label, measured, status[31:16]));
      end
      env.mac.hold = 0;
      env.clocks(500);
    end
  endtask
endclass

// QUEUE LENGTH CONVERSION
// Link 0's REPORTs carry chosen queue lengths under three values of
// QUANTA_SCALE, on both sides of a rounding step and of saturation. Each
// demand is worked out here as ceil(bytes * QUANTA_SCALE / 2^16), saturated
// to 2^24 - 1, and must read back in LINK_DYN while the link awaits the
// window it was granted, with QUEUE_SAT counting each saturation. One
// product lies just above 2^48, where a product kept to 48 bits would give a
// demand of 2. Each new QUANTA_SCALE is committed while link 0's REPORT
// waits at the commit point, and that REPORT's grant differs between the two
// scales, so it must be converted with the new one. Then commits
// that lower RX_TOLERANCE and DRIFT_LIMIT land on REPORTs that pass under the
// old values and fail under the new. Last, a lost REPORT leaves the link to
// its RETIRE, which must clear the stored demand.
class kd_test_queue_convert extends kd_test_intake;
  localparam int LOWERED_TOLERANCE = 5;
  localparam int LOWERED_DRIFT = 11;

  function new(kd_env env);
    super.new(env);
    model.retire_wait = 1;
  endfunction

  // Holds REPORTs from a clock in which link 0 awaits its window and is
  // served, so its REPORT opens the next cycle, and takes that REPORT.
  task automatic hold_opener(output kd_upstream report);
    int zero[$] = '{0};
    report = null;
    for (int tries = 0; ; tries++) begin
      if (tries > 4000) begin
        tb_error("hold point never reached");
        return;
      end
      env.clocks(1);
      env.mac.hold = 1;
      if (model.served[0] && model.awaiting[0]) break;
      env.mac.hold = 0;
      env.clocks(13);
    end
    wait_queued(zero);
    wait_arrived(zero);
    report = take_report(0);
  endtask

  // Starts the commit, checks that it waits, then sends the record so that
  // the commit lands on it. The record goes 4000 clocks after the COMMIT
  // write because one sent after 200 clocks was not held, and MISS_TIMEOUT is
  // raised so that the window does not retire meanwhile.
  task automatic commit_on(bit [127:0] record, string label);
    commit_done = 0;
    fork
      begin
        commit_ok();
        commit_done = 1;
      end
    join_none
    env.clocks(4000);
    if (commit_done) tb_error($sformatf("%s: commit landed before link 0's REPORT", label));
    send_record(record);
    wait (commit_done);
    if (model.hold_request == null)
      tb_error($sformatf("%s: the commit landed with no request held", label));
    else if (model.hold_request.link != 0 || model.hold_request.kind != `KD_KIND_REPORT)
      tb_error($sformatf("%s: the commit landed on a %s of link %0d, not on link 0's REPORT", label,
                         model.kind_name(model.hold_request.kind), model.hold_request.link));
    wait_sent();
  endtask

  task automatic body();
    int zero[$] = '{0};
    int unsigned scales[11] = '{3277, 3277, 3277, 3277, 65536, 65536, 65536, 131071, 131071, 131071, 131071};
    bit [31:0] lengths[11] = '{0, 20, 65536, 65537, 3960, 32'h00ff_ffff, 32'h0100_0000, 100, 256, 32'h8000_4001,
                               32'hffff_ffff};
    int unsigned scale = 3277;
    int unsigned saturated = 0;

    set_timing(40, 400, 64, 32);
    sw.set_param(`KD_GP_GMAX, 200);
    sw.set_param(`KD_GP_MISS_TMO, 3000);
    setup_links(2, 1, 100, 300, KD_SRC_ON_OFF);
    enable();
    commit_ok();
    wait_active(2, 2_000_000);
    env.clocks(2_000);

    foreach (lengths[k]) begin
      kd_upstream report;
      bit [127:0] record;
      bit [31:0] measured;
      bit [31:0] dynamic;
      longint unsigned demand;
      int unsigned serial;
      int unsigned gates;
      string label = $sformatf("%0d bytes at scale %0d", lengths[k], scales[k]);

      demand = (longint'(lengths[k]) * scales[k] + 65535) >> 16;
      if (demand > 24'hff_ffff) begin
        demand = 24'hff_ffff;
        saturated++;
      end

      hold_opener(report);
      if (report == null) return;
      record = report.record;
      record[`KD_R_QBYTES] = lengths[k];
      measured = record[`KD_R_RXTIME] - record[`KD_R_TSTAMP];
      serial = model.serial[0];
      gates = env.scoreboard.gates_per_link[0];
      if (scales[k] != scale) begin
        scale = scales[k];
        sw.set_param(`KD_GP_QSCALE, scale);
        commit_on(record, label);
      end else begin
        send_record(record);
        wait_sent();
      end
      wait_next_gate(0, gates, label);

      expect_awaiting(0, (serial + 1) % 256, measured, label, dynamic);
      if (dynamic[23:0] != demand[23:0] || !dynamic[31])
        tb_error($sformatf("%s: LINK_DYN reads 0x%08x, expected demand %0d with the RTT valid", label, dynamic, demand));
      expect_counter(`KD_C_QUEUE_SAT, saturated, label);
      tb_info($sformatf("%s: demand %0d, %0d saturated", label, demand, saturated));
      env.mac.hold = 0;
      env.clocks(500);
    end

    // RX_TOLERANCE lowered under a REPORT on the old edge
    begin
      kd_upstream report;
      bit [127:0] record;
      bit [31:0] measured;
      bit [31:0] dynamic;
      int unsigned serial;
      int unsigned gates;
      int unsigned windows_from = model.count[`KD_C_DROP_WINDOW];
      int unsigned accepted_from = model.count[`KD_C_RPT_ACCEPT];
      bit [31:0] tolerance = model.gp(`KD_GP_RX_TOL);

      hold_opener(report);
      if (report == null) return;
      record = report.record;
      measured = record[`KD_R_RXTIME] - record[`KD_R_TSTAMP];
      serial = model.serial[0];
      record[`KD_R_RXTIME] = model.window_e[0] + tolerance;
      record[`KD_R_TSTAMP] = record[`KD_R_RXTIME] - measured;
      sw.set_param(`KD_GP_RX_TOL, LOWERED_TOLERANCE);
      commit_on(record, "lowered tolerance");
      expect_counter(`KD_C_DROP_WINDOW, windows_from + 1, "lowered tolerance");
      expect_counter(`KD_C_RPT_ACCEPT, accepted_from, "lowered tolerance");
      expect_awaiting(0, serial, measured, "lowered tolerance", dynamic);

      // the REPORT as the ONU sent it is still taken
      gates = env.scoreboard.gates_per_link[0];
      send_record(report.record);
      wait_sent();
      expect_counter(`KD_C_RPT_ACCEPT, accepted_from + 1, "lowered tolerance, own REPORT");
      wait_next_gate(0, gates, "lowered tolerance, own REPORT");
      tb_info($sformatf("lowered tolerance: REPORT at E + %0d dropped at the release", tolerance));
      env.mac.hold = 0;
      env.clocks(500);
    end

    // DRIFT_LIMIT lowered under a REPORT within the old limit
    begin
      kd_upstream report;
      bit [127:0] record;
      bit [31:0] measured;
      bit [31:0] dynamic;
      bit [31:0] words[4];
      bit [31:0] status;
      bit [31:0] event_word;
      int found[$];
      int unsigned quarantines = sw.irq_seen[`KD_IRQ_QUARANTINE];
      int unsigned drifts_from = model.count[`KD_C_DROP_DRIFT];
      int unsigned accepted_from = model.count[`KD_C_RPT_ACCEPT];

      hold_opener(report);
      if (report == null) return;
      record = report.record;
      measured = record[`KD_R_RXTIME] - record[`KD_R_TSTAMP] + LOWERED_DRIFT + 1;
      record[`KD_R_TSTAMP] = record[`KD_R_RXTIME] - measured;
      sw.set_param(`KD_GP_DRIFT_LIMIT, LOWERED_DRIFT);
      commit_on(record, "lowered drift limit");
      expect_counter(`KD_C_DROP_DRIFT, drifts_from + 1, "lowered drift limit");
      expect_counter(`KD_C_RPT_ACCEPT, accepted_from, "lowered drift limit");
      sw.read_link(0, 1, words, status, dynamic);
      if (status[2:0] != `KD_ST_QUARANTINED && status[2:0] != `KD_ST_RANGING)
        tb_error($sformatf("lowered drift limit: link 0 in state %0d after the release", status[2:0]));

      env.mac.hold = 0;
      for (int waited = 0; model.state[0] != `KD_ST_ACTIVE && waited < 400_000; waited += 50) env.clocks(50);
      if (model.state[0] != `KD_ST_ACTIVE) begin
        tb_error("lowered drift limit: link 0 not reranged");
        return;
      end
      env.clocks(200);
      event_word = {`KD_EVC_QUARANTINE, 4'd0, measured[15:0], 8'd0};
      found = sw.events_popped.find_first_index(e) with (e == event_word);
      if (found.size() == 0) tb_error($sformatf("lowered drift limit: no QUARANTINE event 0x%08x", event_word));
      if (sw.irq_seen[`KD_IRQ_QUARANTINE] == quarantines) tb_error("lowered drift limit: IRQ_STATUS.QUARANTINE not set");
      tb_info($sformatf("lowered drift limit: REPORT measuring %0d quarantined at the release", measured));
      env.clocks(500);
    end

    // the RETIRE of a window whose REPORT is lost clears the demand
    begin
      kd_upstream report;
      bit [31:0] measured;
      bit [31:0] dynamic;
      int unsigned serial;
      int unsigned gates;

      hold_awaiting(zero);
      report = take_report(0);
      if (report == null) return;
      measured = report.record[`KD_R_RXTIME] - report.record[`KD_R_TSTAMP];
      serial = model.serial[0];
      gates = env.scoreboard.gates_per_link[0];
      env.mac.hold = 0;
      for (int waited = 0; env.scoreboard.gates_per_link[0] == gates && waited < 100_000; waited++) @(negedge env.tb.clk);
      env.mac.hold = 1;
      if (env.scoreboard.gates_per_link[0] == gates) begin
        tb_error("no GATE after the lost REPORT");
        return;
      end
      expect_awaiting(0, (serial + 1) % 256, measured, "RETIRE", dynamic);
      if (dynamic[23:0] != 0) tb_error($sformatf("RETIRE: LINK_DYN reads 0x%08x, expected demand 0", dynamic));
      tb_info($sformatf("RETIRE: demand %0d", dynamic[23:0]));
      env.mac.hold = 0;
      env.clocks(500);
    end
  endtask
endclass

// START AGAINST THE RTT WRITE OF RANGING
// Link 0 carries traffic on ONU 0. Each round adds one more link on its own
// ONU and holds its REGISTER_ACK until CTRL.ENABLE has been written 0, so the
// ranging unit can write the measured RTT only after the next rise. The rise
// comes once a discovery window has fallen due, so the discovery request
// holds the ranging unit's port while the STARTs set for every link reach the
// intake. The link must read back the RTT it was ranged with, and its windows
// are placed with it. Each round moves the rise by a few clocks.
class kd_test_start_rtt_race extends kd_test_intake;
  localparam int ROUNDS = 8;

  function new(kd_env env);
    super.new(env);
    watchdog_cycles = 2_000_000;
    sw.commit_polls = 100_000;
  endfunction

  // Takes the link's REGISTER_ACK from the MAC once its ONU has answered the ranging GATE.
  task automatic take_ack(int link, output kd_upstream item);
    item = null;
    for (int waited = 0; item == null && waited < 400_000; waited += 2) begin
      for (int i = 0; i < env.mac.reports.size(); i++)
        if (env.mac.reports[i].record[`KD_R_TYPE] == `KD_RT_REG_ACK && env.mac.reports[i].record[`KD_R_LINK] == link) begin
          item = env.mac.reports[i];
          env.mac.reports.delete(i);
          break;
        end
      if (item == null) env.clocks(2);
    end
    if (item == null) tb_error($sformatf("no REGISTER_ACK for link %0d", link));
  endtask

  task automatic body();
    bit [31:0] words[4];
    bit [31:0] status;
    bit [31:0] dynamic;
    bit [31:0] ranged;

    set_timing(20, 200, 128, 64);
    sw.set_param(`KD_GP_RX_TOL, 8);
    sw.set_param(`KD_GP_GMAX, 100);
    sw.set_param(`KD_GP_DISC_PERIOD, 800);
    sw.set_param(`KD_GP_DISC_SPREAD, 10);
    setup_links(1, 1, 20, 200, KD_SRC_ON_OFF);
    enable();
    commit_ok();
    wait_active(1, 400_000);
    env.clocks(5_000);

    for (int round = 0; round < ROUNDS; round++) begin
      int link = round + 1;
      int unsigned rtt = env.rng.range(30, 190);
      kd_source source = new(rand_stream(test_seed, 1000 + link), KD_SRC_ON_OFF);
      kd_onu onu = env.onu(link, rtt, onu_params);
      kd_upstream ack;
      int unsigned gates;

      sw.write_onu(link, onu_params);
      onu.add_link(link, 15'h100 + link, source);
      sw.write_link(link, link_entry(link, link));
      commit_ok();
      take_ack(link, ack);
      if (ack == null) return;

      // the ACK passes s_rpt after the fall, so ranging holds the RTT until the rise
      while (tdiff(env.tb.now, ack.arrival) < 0) env.clocks(1);
      sw.write(`KD_A_CTRL, 0);
      read_counter(`KD_C_RANGE_OK, ranged);
      env.mac.raw.push_back(ack);
      while (env.mac.raw.size() > 0) env.clocks(1);
      env.clocks(5_000 + 7 * round);
      read_counter(`KD_C_RANGE_OK, words[0]);
      tb_info($sformatf("round %0d: link %0d RTT %0d, RANGE_OK %0d before the rise, %0d before the ACK", round, link,
                        rtt, words[0], ranged));
      sw.write(`KD_A_CTRL, 1);

      gates = env.scoreboard.gates_per_link[link];
      wait_next_gate(link, gates, "START after the rise");
      gates = env.scoreboard.gates_per_link[link];
      wait_next_gate(link, gates, "second GATE after the rise");
      sw.read_link(link, 1, words, status, dynamic);
      if (status[2:0] != `KD_ST_ACTIVE || status[31:16] != rtt[15:0] || !dynamic[31])
        tb_error($sformatf("round %0d: link %0d reads LINK_STATUS 0x%08x, LINK_DYN 0x%08x, expected ACTIVE with RTT %0d",
                           round, link, status, dynamic, rtt));
    end
    env.clocks(20_000);
  endtask
endclass

// COMMIT ON AN IDLE INTAKE
// Two backlogged links of weight 1 share B = 1000 in weighted mode, entered
// by a commit once both demands are in the level table, so no start-up grant
// is trimmed by the ledger and no carry holds owed quanta. Once one
// link has opened a new cycle and been granted half of B, the other link's
// REPORT is held back. The intake is disabled, a commit changes B and lands
// on the idle intake, and the intake is enabled again. The held REPORT, sent
// then, opens the next cycle, so its grant is half of the new B: 1000 after a
// raise to 2000, 250 after a cut to 500.
class kd_test_idle_commit_cycle extends kd_test_intake;
  int unsigned budgets[2] = '{2000, 500};

  function new(kd_env env);
    super.new(env);
    watchdog_cycles = 2_000_000;
    sw.commit_polls = 100_000;
  endfunction

  // Returns the link of the next GATE whose request opened a cycle.
  task automatic wait_opening(output int leader);
    int unsigned gates[2] = '{env.scoreboard.gates_per_link[0], env.scoreboard.gates_per_link[1]};
    leader = -1;
    for (int waited = 0; leader < 0 && waited < 100_000; waited++) begin
      env.clocks(1);
      for (int l = 0; l < 2; l++)
        if (env.scoreboard.gates_per_link[l] != gates[l]) begin
          gates[l] = env.scoreboard.gates_per_link[l];
          if (model.served[l] && !model.served[1-l]) leader = l;
        end
    end
    if (leader < 0) tb_error("no cycle opened");
  endtask

  task automatic body();
    int unsigned overhead = onu_params.laser_on + onu_params.sync + onu_params.report;
    int unsigned budget = 1000;

    set_timing(40, 200, 64, 32);
    sw.set_param(`KD_GP_MODE, `KD_MODE_LIMITED);
    sw.set_param(`KD_GP_GMAX, 250);
    sw.set_param(`KD_GP_BUDGET, budget);
    sw.set_param(`KD_GP_MIN_GRANT, 0);
    sw.set_param(`KD_GP_MISS_TMO, 30_000);
    setup_links(2, 1, 60, 180, KD_SRC_BACKLOG);
    enable();
    commit_ok();
    wait_active(2, 400_000);
    env.clocks(30_000);
    sw.set_param(`KD_GP_MODE, `KD_MODE_WEIGHTED);
    commit_ok();
    env.clocks(30_000);

    foreach (budgets[round]) begin
      kd_upstream held;
      int leader;
      int other;
      int unsigned gates;
      int unsigned grant;

      // the other link's REPORT for this cycle is kept back
      wait_opening(leader);
      if (leader < 0) return;
      other = 1 - leader;
      env.mac.hold = 1;
      held = take_report(other);
      if (held == null) return;
      grant = model.window_e[leader] - model.window_s[leader] - overhead;
      if (grant != budget / 2)
        tb_error($sformatf("round %0d: link %0d granted %0d in its new cycle, expected %0d", round, leader, grant,
                           budget / 2));

      // the commit lands while the intake is disabled
      disable_intake();
      budget = budgets[round];
      sw.set_param(`KD_GP_BUDGET, budget);
      commit_ok();
      enable();

      gates = env.scoreboard.gates_per_link[other];
      env.mac.raw.push_back(held);
      wait_next_gate(other, gates, "REPORT after the landing");
      grant = model.window_e[other] - model.window_s[other] - overhead;
      tb_info($sformatf("round %0d: B %0d, link %0d granted %0d", round, budget, other, grant));
      if (grant != budget / 2)
        tb_error($sformatf("round %0d: link %0d granted %0d after the landing, expected %0d", round, other, grant,
                           budget / 2));
      env.mac.hold = 0;
      env.clocks(30_000);
    end
  endtask
endclass

// TEST SELECTION
function automatic kd_test_base create_test_intake(string name, kd_env env);
  case (name)
    "drop_llid":    begin kd_test_drop_llid t = new(env); return t; end
    "repoll_stale": begin kd_test_repoll_stale t = new(env); return t; end
    "two_ends":     begin kd_test_two_ends t = new(env); return t; end
    "cycle_repoll": begin kd_test_cycle_repoll t = new(env); return t; end
    "restart_repolls": begin kd_test_restart_repolls t = new(env); return t; end
    "restart_latency": begin kd_test_restart_latency t = new(env); return t; end
    "restart_order":   begin kd_test_restart_order t = new(env); return t; end
    "enable_fall":  begin kd_test_enable_fall t = new(env); return t; end
    "report_edges": begin kd_test_report_edges t = new(env); return t; end
    "drift_edges":  begin kd_test_drift_edges t = new(env); return t; end
    "queue_convert": begin kd_test_queue_convert t = new(env); return t; end
    "start_rtt_race": begin kd_test_start_rtt_race t = new(env); return t; end
    "idle_commit_cycle": begin kd_test_idle_commit_cycle t = new(env); return t; end
    default:        return null;
  endcase
endfunction
