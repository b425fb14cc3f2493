// ALLOCATION TEST BASE
class kd_test_alloc extends kd_test_base;
  int       mode = `KD_MODE_WEIGHTED;
  kd_rand   pick;

  function new(kd_env env);
    super.new(env);
    pick = rand_stream(test_seed, 5000);
    // a commit may wait two polling cycles, which are long in these tests
    sw.commit_polls = 100_000;
    ranging_lead = 40;
  endfunction

  // +ALLOC_MODE=<n> runs a test in another mode, to try its stimulus in limited mode.
  function int chosen_mode(int wanted);
    int forced;
    if ($value$plusargs("ALLOC_MODE=%d", forced)) return forced;
    return wanted;
  endfunction

  function kd_link_entry_t sla_entry(int link, int onu, int weight, int fixed = 0, int assured = 0,
                                     int peak = 0, bit enable = 1);
    kd_link_entry_t entry = link_entry(link, onu, enable);
    entry.weight = 8'(weight);
    entry.f = 24'(fixed);
    entry.a = 24'(assured);
    entry.p = 24'(peak);
    return entry;
  endfunction

  // Tiered entry drawn at random, with F + A kept under the peak.
  function kd_link_entry_t random_sla(int link, int onu, int fixed_max, int assured_max, int peak_max);
    int fixed = pick.range(0, fixed_max);
    int assured = pick.range(0, assured_max);
    int peak = pick.chance(500) ? 0 : pick.range(fixed + assured, umax(peak_max, fixed + assured));
    return sla_entry(link, onu, pick.range(1, 255), fixed, assured, peak);
  endfunction

  function void set_sources(int from, int to, kd_source_mode_e source_mode);
    for (int l = from; l <= to; l++)
      foreach (env.onus[o])
        if (env.onus[o] != null && env.onus[o].sources.exists(l)) env.onus[o].sources[l].mode = source_mode;
  endfunction

  function kd_source source_of(int link);
    foreach (env.onus[o])
      if (env.onus[o] != null && env.onus[o].sources.exists(link)) return env.onus[o].sources[link];
    return null;
  endfunction

  task automatic wait_cycles(int count, longint unsigned limit);
    int target = model.cycle + count;
    longint unsigned waited = 0;
    while (model.cycle < target && !test_done) begin
      env.clocks(500);
      waited += 500;
      if (waited > limit) begin
        tb_error($sformatf("cycle %0d not reached within %0d clocks (cycle %0d)", target, limit, model.cycle));
        return;
      end
    end
  endtask

  // Every GATE must have been checked, and the looser checks must stay rare.
  function void grant_summary(string label);
    tb_info($sformatf("%s: %0d grants checked, %0d loose, %0d under the later table order, %0d ledger binds (%0d with a reserve, %0d with an assured base)",
                      label, model.grants_checked, model.grants_loose, model.grants_ordered, model.ledger_binds,
                      model.ledger_binds_reserve, model.ledger_binds_assured));
    if (model.grants_checked == 0) tb_error("no grant was checked");
  endfunction
endclass

// LATENCY IN EVERY MODE
// Two links share each ONU, so a follower's REPORT comes 2 TQ (11 clocks)
// after its leader's. A pair takes 1 + 2 + 2 + 1 = 6 TQ of overheads, and the
// budget or GMAX gives 3 TQ a link on average, so REPORTs arrive one every
// 6 TQ (32 clocks) on average, and never three within 3 TQ (16 clocks).
// Links 254 and 255 are removed and added again before the measurement, so
// their STARTs reach the intake among the REPORTs.
class kd_test_latency_modes extends kd_test_alloc;
  function new(kd_env env, int mode);
    super.new(env);
    this.mode = chosen_mode(mode);
    onu_params = '{guard: 1, report: 2, laser_on: 1, laser_off: 0, sync: 0};
    watchdog_cycles = 3_000_000;
  endfunction

  task automatic body();
    kd_scoreboard sb = env.scoreboard;
    int unsigned starts_from;
    int crowded = 0;
    real spacing;

    set_timing(30, 110, 100, 64);
    sw.set_param(`KD_GP_MODE, mode);
    sw.set_param(`KD_GP_BUDGET, (mode == `KD_MODE_LIMITED) ? 256 * 6 : 768);
    sw.set_param(`KD_GP_GMAX, 6);
    sw.set_param(`KD_GP_QSCALE, 40);
    setup_links(256, 2, 40, 100, KD_SRC_SILENT);
    for (int l = 0; l < 256; l++)
      if (mode == `KD_MODE_TIERED) sw.write_link(l, random_sla(l, l / 2, 1, 2, 4));
      else sw.write_link(l, sla_entry(l, l / 2, pick.range(100, 255)));
    bring_up_quiet(256, 4_000_000);

    // Frames are at most 1538 bytes, under 1 TQ at this scale, so the demand
    // follows the on-off source closely. In limited mode a frame every 130 TQ
    // while on offers about 3 TQ a link per 1536-TQ cycle. The other modes
    // offer more than B, so the level holds the grants to 3 TQ on average.
    for (int l = 0; l < 256; l++) begin
      kd_source source = source_of(l);
      source.frame_gap = (mode == `KD_MODE_LIMITED) ? 130 : 24;
      source.on_mean = 1500;
      source.off_mean = 1500;
      source.mode = KD_SRC_ON_OFF;
    end
    env.clocks(30_000);
    sw.write_link(254, sla_entry(254, 127, 7, 0, 0, 0, 0));
    sw.write_link(255, sla_entry(255, 127, 9, 0, 0, 0, 0));
    commit_ok();
    while ((model.state[254] != `KD_ST_FREE || model.state[255] != `KD_ST_FREE) && !test_done) env.clocks(100);
    sw.write_link(254, sla_entry(254, 127, 7));
    sw.write_link(255, sla_entry(255, 127, 9));
    commit_ok();
    env.clocks(200);

    sb.latency_max = 0;
    sb.latency_sum = 0;
    sb.latency_count = 0;
    sb.rx_times.delete();
    sb.keep_rx = 1;
    starts_from = model.count[`KD_C_RANGE_OK];
    env.clocks(150_000);
    sb.keep_rx = 0;

    for (int i = 2; i < sb.rx_times.size(); i++)
      if (tdiff(sb.rx_times[i], sb.rx_times[i-2]) < 3) crowded++;
    spacing = (sb.rx_times.size() > 1) ?
              16.0 / 3.0 * tdiff(sb.rx_times[$], sb.rx_times[0]) / (sb.rx_times.size() - 1) : 0;
    report_latency($sformatf("latency, mode %0d", mode));
    tb_info($sformatf("mode %0d: %0d REPORTs, one every %0.1f clocks, %0d STARTs from ranging in the run",
                      mode, sb.rx_times.size(), spacing, model.count[`KD_C_RANGE_OK] - starts_from));
    grant_summary("latency_modes");
    if (crowded > 0) tb_error($sformatf("%0d times three REPORTs arrived within 16 clocks", crowded));
    if (spacing < 30.0 || spacing > 40.0) tb_error($sformatf("REPORTs every %0.1f clocks, not about 32", spacing));
    if (model.count[`KD_C_RANGE_OK] - starts_from < 2) tb_error("the re-added links were not ranged during the run");
    if (sb.latency_count < 2000) tb_error("too few GATEs measured");
    if (sb.latency_max > 96)
      tb_error($sformatf("s_rpt to m_gate latency %0d clocks, above 96", sb.latency_max));
  endtask
endclass

// FAIRNESS OVER 64 CYCLES
// Time is scaled by 128: B is 125000 / 128 = 977 TQ and RTTs reach
// 12500 / 128 = 98 TQ. Link 0 has weight 1 among backlogged links of weight
// 64. The other links carry on-off sources of random load and weight, so
// some are held by the level and some by their own demand. The weighted run
// keeps fewer heavy links and lighter weights, so the level stays near 2.
// The weights are half those of the run at scale 64. The level is in TQ per
// unit of weight, so the halved budget would otherwise halve it and leave
// the weight-1 link too little for its carry to show. F, A, P and the on
// and off times are scaled with the budget, and the frame gaps are kept, so
// each source offers the same rate. MIN_GRANT stays 2 in the tiered run,
// because most of the weight-1 link's allocation there is its base.
// The sources start in limited mode, which leaves the carries alone, and a
// commit then moves to the test's mode. Started in that mode, the first
// REPORTs after the silent bring-up would be cut by the ledger, and the
// quanta owed from those cuts would be paid back inside the measured cycles.
class kd_test_fair extends kd_test_alloc;
  int links = 32;
  int cycles = 64;

  function new(kd_env env, int mode);
    super.new(env);
    this.mode = mode;
    onu_params = '{guard: 4, report: 2, laser_on: 1, laser_off: 1, sync: 1};
    watchdog_cycles = 5_000_000;
  endfunction

  task automatic body();
    int misses = 0;
    real worst = 0;
    real floor_error;
    int heavy = (mode == `KD_MODE_WEIGHTED) ? 5 : 8;
    int light_weight = (mode == `KD_MODE_WEIGHTED) ? 16 : 64;

    set_timing(10, 100, 128, 64);
    sw.set_param(`KD_GP_MODE, `KD_MODE_LIMITED);
    sw.set_param(`KD_GP_BUDGET, 977);
    sw.set_param(`KD_GP_GMAX, 30);
    sw.set_param(`KD_GP_MIN_GRANT, (mode == `KD_MODE_TIERED) ? 2 : 0);
    setup_links(links, 1, 13, 98, KD_SRC_SILENT);
    for (int l = 0; l < links; l++) begin
      kd_link_entry_t entry;
      if (l == 0) entry = sla_entry(0, 0, 1);
      else if (l < heavy) entry = sla_entry(l, l, 64);
      else entry = sla_entry(l, l, pick.range(1, light_weight));
      if (mode == `KD_MODE_TIERED && l > 0) begin
        entry.f = 24'(pick.range(0, 7));
        entry.a = 24'(pick.range(0, 15));
        entry.p = pick.chance(500) ? 24'd0 : 24'(entry.f + entry.a + pick.range(0, 75));
      end
      sw.write_link(l, entry);
    end
    foreach (env.onus[o]) if (env.onus[o] != null) env.onus[o].drift_permille = 50;
    env.sink.stall_permille = 2;
    enable();
    commit_ok();
    wait_active(links, 2_000_000);

    set_sources(0, heavy - 1, KD_SRC_BACKLOG);
    for (int l = heavy; l < links; l++) begin
      kd_source source = source_of(l);
      source.frame_gap = pick.range(40, 2000);
      source.on_mean = pick.range(500, 5000);
      source.off_mean = pick.range(500, 5000);
      source.mode = KD_SRC_ON_OFF;
    end
    wait_cycles(2, 1_000_000);
    sw.set_param(`KD_GP_MODE, mode);
    commit_ok();
    wait_cycles(3, 1_000_000);
    model.fair_from_cycle = model.cycle + 1;
    model.fair_to_cycle = model.fair_from_cycle + cycles;
    wait_cycles(cycles + 3, 4_500_000);

    // share: the sum of a link's grants over the 64 cycles; allocation: the
    // sum of base + min(D, w * L) at the exact real level each request saw
    for (int l = 0; l < links; l++) begin
      real allocation = model.fair_ideal[l];
      real share = model.fair_granted[l];
      real limit = (allocation * 0.01 > 1.0) ? allocation * 0.01 : 1.0;
      real off = (share > allocation) ? share - allocation : allocation - share;
      if (allocation > 0 && off / allocation > worst) worst = off / allocation;
      if (off > limit) begin
        misses++;
        tb_error($sformatf("link %0d weight %0d: %0.0f TQ granted over %0d cycles, allocation %0.1f", l,
                           model.link_active[l].weight, share, cycles, allocation));
      end
    end
    floor_error = model.fair_ideal[0] - model.fair_floor[0];
    tb_info($sformatf("mode %0d: %0d requests in cycles %0d to %0d, worst share error %0.3f%%, %0d links outside 1%%",
                      mode, model.fair_requests, model.fair_from_cycle, model.fair_to_cycle - 1, 100.0 * worst, misses));
    tb_info($sformatf("weight-1 link: allocation %0.1f TQ, granted %0d TQ, rounding down without the carry gives %0.1f TQ",
                      model.fair_ideal[0], model.fair_granted[0], model.fair_floor[0]));
    grant_summary("fair");
    if (model.fair_ideal[0] < 100) tb_error("the weight-1 link's allocation is too small to judge");
    if (mode == `KD_MODE_WEIGHTED && floor_error <= model.fair_ideal[0] * 0.01)
      tb_error("the weight-1 link would meet 1% without the carry, so the test cannot see it");
  endtask
endclass

// COMMITS DURING TRAFFIC, WEIGHTED AND TIERED
// Each commit changes a random mix of weights, SLA fields, budget, mode,
// MIN_GRANT and GMAX, and adds or removes the links of ONU 8.
class kd_test_reconfig extends kd_test_alloc;
  int links = 18;
  int commits = 10;

  function new(kd_env env, int mode);
    super.new(env);
    this.mode = chosen_mode(mode);
    onu_params = '{guard: 8, report: 4, laser_on: 2, laser_off: 2, sync: 2};
    watchdog_cycles = 6_000_000;
  endfunction

  task automatic body();
    int modes_seen[int];
    set_timing(100, 800, 128, 64);
    sw.set_param(`KD_GP_MODE, mode);
    sw.set_param(`KD_GP_BUDGET, 1500);
    sw.set_param(`KD_GP_GMAX, 60);
    sw.set_param(`KD_GP_LOOKAHEAD, 1 << 20);
    setup_links(links, 2, 150, 750, KD_SRC_ON_OFF);
    for (int l = 0; l < links; l++) sw.write_link(l, draw_entry(l, l < 16));
    set_sources(0, 5, KD_SRC_BACKLOG);
    env.sink.stall_permille = 2;
    enable();
    commit_ok();
    wait_active(16, 2_000_000);

    for (int c = 0; c < commits && !test_done; c++) begin
      env.clocks(pick.range(5_000, 30_000));
      change(c);
      modes_seen[model.gp(`KD_GP_MODE)]++;
    end
    env.clocks(40_000);

    tb_info($sformatf("%0d commits, each landed within %0d polling cycles, modes used %0d", commits,
                      model.commit_cycles_max, modes_seen.num()));
    grant_summary("reconfig");
    if (model.commit_cycles_max > 2) tb_error($sformatf("a commit took %0d polling cycles", model.commit_cycles_max));
    if (!modes_seen.exists(mode)) tb_error("the test mode was never active after a commit");
  endtask

  function kd_link_entry_t draw_entry(int link, bit enable);
    kd_link_entry_t entry = (mode == `KD_MODE_TIERED) ? random_sla(link, link / 2, 20, 40, 200)
                                                      : sla_entry(link, link / 2, pick.range(1, 255));
    entry.enable = enable;
    return entry;
  endfunction

  task automatic change(int index);
    kd_link_entry_t entry;
    int enabled = 0;
    longint unsigned bases = 0;
    int next_mode = mode;
    int budget = pick.range(1000, 2000);
    int min_grant = pick.chance(300) ? pick.range(1, 20) : 0;
    string what = "";

    for (int l = 0; l < 16; l++)
      if (pick.chance(400)) begin
        entry = draw_entry(l, 1);
        sw.write_link(l, entry);
      end
    if (pick.chance(400)) begin
      bit on = !model.link_shadow[16].enable;
      // a removed link is added again only once it has drained
      if (!on || (model.state[16] == `KD_ST_FREE && model.state[17] == `KD_ST_FREE)) begin
        sw.write_link(16, draw_entry(16, on));
        sw.write_link(17, draw_entry(17, on));
        what = on ? " add 16-17" : " remove 16-17";
      end
    end
    if (pick.chance(300)) next_mode = `KD_MODE_LIMITED;
    else if (mode == `KD_MODE_TIERED && pick.chance(200)) next_mode = `KD_MODE_WEIGHTED;

    foreach (model.link_shadow[l])
      if (model.link_shadow[l].enable) begin
        longint unsigned fa = (next_mode == `KD_MODE_TIERED) ?
                              longint'(model.link_shadow[l].f) + model.link_shadow[l].a : 0;
        enabled++;
        bases += umax(fa, min_grant);
      end
    if (bases > budget) budget = bases + 100;
    sw.set_param(`KD_GP_MODE, next_mode);
    sw.set_param(`KD_GP_BUDGET, budget);
    sw.set_param(`KD_GP_MIN_GRANT, min_grant);
    sw.set_param(`KD_GP_GMAX, umax(min_grant, budget / umax(enabled, 1) - 20));
    tb_info($sformatf("commit %0d: mode %0d, B %0d, MIN_GRANT %0d%s", index, next_mode, budget, min_grant, what));
    commit_ok();
  endtask
endclass

// RE-DERIVATION AGAINST A STALLED OLD-EPOCH REQUEST
// 32 backlogged links with short windows bring a REPORT about every 32
// clocks. While a weight change is pending, m_gate is held low for the
// longest legal stall with 20 ready clocks in between, so the commit point
// almost always comes while earlier requests of the old epoch are still in
// flight. GATE_LEAD 200 and MAC_MARGIN 64 leave 136 TQ (725 clocks) before a
// deadline, so the stalls cancel nothing.
class kd_test_fair_rederive extends kd_test_alloc;
  function new(kd_env env);
    super.new(env);
    onu_params = '{guard: 1, report: 2, laser_on: 1, laser_off: 0, sync: 0};
    watchdog_cycles = 4_000_000;
  endfunction

  task automatic body();
    int commits = 8;
    mode = chosen_mode(`KD_MODE_WEIGHTED);
    set_timing(30, 110, 200, 64);
    sw.set_param(`KD_GP_MODE, mode);
    sw.set_param(`KD_GP_BUDGET, 96);
    sw.set_param(`KD_GP_GMAX, 3);
    sw.set_param(`KD_GP_QSCALE, 40);
    setup_links(32, 2, 40, 100, KD_SRC_BACKLOG);
    for (int l = 0; l < 32; l++) sw.write_link(l, sla_entry(l, l / 2, pick.range(1, 255)));
    enable();
    commit_ok();
    wait_active(32, 2_000_000);
    env.clocks(20_000);

    for (int c = 0; c < commits && !test_done; c++) begin
      for (int l = 0; l < 32; l++) sw.write_link(l, sla_entry(l, l / 2, pick.range(1, 255)));
      commit_done = 0;
      fork
        begin
          commit_ok();
          commit_done = 1;
        end
      join_none
      while (!commit_done && !test_done) begin
        stall_gate(`KD_GATE_STALL_MAX);
        env.clocks(`KD_GATE_STALL_MAX + 20);
      end
      env.clocks(pick.range(2_000, 8_000));
    end
    env.clocks(10_000);

    tb_info($sformatf("%0d commits, %0d old-epoch requests still before m_gate at their commit points, longest stall %0d clocks",
                      commits, model.old_epoch_overlaps, env.sink.longest_stall));
    grant_summary("fair_rederive");
    if (model.old_epoch_overlaps < commits)
      tb_error("too few old-epoch requests were in flight at the commit points");
    if (model.count[`KD_C_GATE_CANCEL] != 0) tb_error("a stall cancelled a GATE, so some grants were checked loosely");
  endtask
endclass

// HOLD AT THE COMMIT POINT
class kd_test_commit_hold extends kd_test_alloc;
  function new(kd_env env);
    super.new(env);
    onu_params = '{guard: 1, report: 2, laser_on: 1, laser_off: 0, sync: 0};
    watchdog_cycles = 3_000_000;
  endfunction

  task automatic body();
    int sizes[3] = '{1, 16, 256};
    mode = chosen_mode(`KD_MODE_WEIGHTED);
    set_timing(30, 110, 100, 64);
    sw.set_param(`KD_GP_MODE, mode);
    sw.set_param(`KD_GP_BUDGET, 768);
    sw.set_param(`KD_GP_GMAX, 3);
    sw.set_param(`KD_GP_QSCALE, 40);
    setup_links(256, 2, 40, 100, KD_SRC_SILENT);
    for (int l = 0; l < 256; l++) sw.write_link(l, sla_entry(l, l / 2, pick.range(1, 255)));
    bring_up_quiet(256, 4_000_000);
    set_sources(0, 255, KD_SRC_BACKLOG);
    env.clocks(20_000);

    foreach (sizes[k]) begin
      int first = pick.range(0, 256 - sizes[k]);
      for (int l = first; l < first + sizes[k]; l++) sw.write_link(l, sla_entry(l, l / 2, pick.range(1, 255)));
      measure($sformatf("%0d links changed", sizes[k]));
    end
    sw.set_param(`KD_GP_MODE, (mode == `KD_MODE_TIERED) ? `KD_MODE_WEIGHTED : `KD_MODE_TIERED);
    measure("mode change");
    grant_summary("commit_hold");
  endtask

  task automatic measure(string label);
    kd_request held;
    longint unsigned waited = 0;
    commit_ok();
    held = model.hold_request;
    if (held == null) begin
      tb_error($sformatf("%s: no request held at the commit point", label));
      return;
    end
    while (!held.seen && waited < 50_000) begin
      env.clocks(10);
      waited += 10;
    end
    if (!held.seen) tb_error($sformatf("%s: the held request never left", label));
    else if (held.intake_clock == 0) tb_error($sformatf("%s: the held request was a re-poll", label));
    else tb_info($sformatf("commit hold, %s: the held REPORT left %0d clocks after its s_rpt transfer", label,
                           held.gate_clock - held.intake_clock));
    env.clocks(20_000);
  endtask
endclass

// LEDGER BINDING
// First 56 backlogged and 200 idle links with MIN_GRANT, where the reserve
// of unserved links must keep the ledger from binding after the first
// cycles. Then the idle links turn bursty, so demands shift inside a cycle
// and the ledger binds with the reserve in force. Last, tiered mode with F
// and A on every link, where the bases of unserved links carry assured parts.
class kd_test_ledger_binds extends kd_test_alloc;
  bit tiered_phase;  // go on to the tiered phase
  int rises = 1;     // rate rises of the idle links in the tiered phase
  int fixed_of[256];
  int assured_of[256];

  function new(kd_env env);
    super.new(env);
    onu_params = '{guard: 1, report: 2, laser_on: 1, laser_off: 0, sync: 0};
    watchdog_cycles = 5_000_000;
  endfunction

  task automatic body();
    int binds;
    int reserve_binds;
    set_timing(30, 110, 100, 64);
    sw.set_param(`KD_GP_MODE, `KD_MODE_LIMITED);
    sw.set_param(`KD_GP_BUDGET, 3906);
    sw.set_param(`KD_GP_GMAX, 15);
    if (!tiered_phase) sw.set_param(`KD_GP_MIN_GRANT, 4);
    setup_links(256, 2, 40, 100, KD_SRC_SILENT);
    for (int l = 0; l < 256; l++) sw.write_link(l, sla_entry(l, l / 2, pick.range(1, 255)));
    bring_up_quiet(256, 4_000_000);

    // 56 backlogged, 200 idle
    // The backlogged demands reach the level table in limited mode, which
    // leaves the carries at zero, and a commit then moves to weighted mode.
    // In the tiered run the same commit sets MIN_GRANT, so it re-derives
    // every live entry. From zero carries the shares of one cycle rise above
    // X by under 1 TQ a link, so the ledger trims the last grants of a cycle
    // by less than 56 TQ in the first cycles. It must never cut a grant below
    // its base, which is what the reserve is for.
    set_sources(0, 55, KD_SRC_BACKLOG);
    wait_cycles(2, 600_000);
    sw.set_param(`KD_GP_MODE, `KD_MODE_WEIGHTED);
    if (tiered_phase) sw.set_param(`KD_GP_MIN_GRANT, 4);
    commit_ok();
    wait_cycles(2, 600_000);
    binds = model.ledger_binds;
    model.ledger_cut_max = 0;
    model.ledger_cut_base = 0;
    wait_cycles(2, 600_000);
    tb_info($sformatf("56 backlogged and 200 idle: %0d binds in 2 steady cycles, largest cut %0d TQ, %0d below a base",
                      model.ledger_binds - binds, model.ledger_cut_max, model.ledger_cut_base));
    if (model.ledger_cut_base != 0) tb_error("the ledger cut a grant below its base with 200 idle links");
    if (model.ledger_cut_max >= 56) tb_error("the ledger cut more than the carries of one cycle can explain");

    // demand shifts within a cycle
    for (int l = 56; l < 256; l++) begin
      kd_source source = source_of(l);
      source.frame_gap = 10;
      source.on_mean = 300;
      source.off_mean = 3000;
      source.mode = KD_SRC_ON_OFF;
    end
    binds = model.ledger_binds;
    reserve_binds = model.ledger_binds_reserve;
    wait_cycles(3, 1_000_000);
    tb_info($sformatf("weighted, shifting demands: %0d binds, %0d with a reserve", model.ledger_binds - binds,
                      model.ledger_binds_reserve - reserve_binds));
    if (model.ledger_binds_reserve - reserve_binds < 3) tb_error("the ledger did not bind with a reserve in weighted mode");
    if (!tiered_phase) begin
      grant_summary("ledger_binds");
      return;
    end

    // tiered with fixed and assured parts
    // MIN_GRANT 0 leaves F + a as the base. The idle links send at a steady
    // rate that keeps each demand between F and F + A, so every base they
    // hold in the table carries part of its assured amount. Their rate then
    // rises above F + A for two cycles: each link's base grows when
    // it reports, after the backlogged links have taken the excess of the
    // cycle, and the ledger binds while the links still to report hold their
    // smaller bases, assured parts included, in the reserve. QUANTA_SCALE 40
    // makes every frame shorter than 1 TQ, so demands follow the rate.
    for (int l = 0; l < 256; l++) begin
      fixed_of[l] = pick.range(0, 2);
      assured_of[l] = pick.range(4, 12);
      sw.write_link(l, sla_entry(l, l / 2, pick.range(1, 255), fixed_of[l], assured_of[l]));
    end
    sw.set_param(`KD_GP_MODE, `KD_MODE_TIERED);
    sw.set_param(`KD_GP_MIN_GRANT, 0);
    sw.set_param(`KD_GP_QSCALE, 40);
    tiered_rates(0);
    commit_ok();
    wait_cycles(2, 600_000);
    binds = model.ledger_binds_assured;
    repeat (rises) begin
      tiered_rates(1);
      wait_cycles(2, 600_000);
      tiered_rates(0);
      wait_cycles(2, 600_000);
    end
    tb_info($sformatf("tiered: %0d binds with an assured part in the reserve over %0d rises", model.ledger_binds_assured - binds,
                      rises));
    if (model.ledger_binds_assured - binds < 3) tb_error("the ledger did not bind with assured bases in reserve");
    grant_summary("ledger_binds_tiered");
  endtask

  // Rates of links 56 to 255 that give each, over a cycle of B plus the
  // overheads of 128 pairs, a demand of F + 1 (low) or F + A + 6 (high).
  function void tiered_rates(bit high);
    real cycle = 3906.0 + 128 * 6;
    for (int l = 56; l < 256; l++) begin
      kd_source source = source_of(l);
      real demand = high ? fixed_of[l] + assured_of[l] + 6 : fixed_of[l] + 1;
      source.rate = demand * 65536.0 / 40.0 / cycle;
      if (source.mode != KD_SRC_RATE) source.started = 0;
      source.mode = KD_SRC_RATE;
    end
  endfunction
endclass

class kd_test_ledger_binds_tiered extends kd_test_ledger_binds;
  function new(kd_env env);
    super.new(env);
    tiered_phase = 1;
  endfunction
endclass

// LEVEL TABLE MODEL ON HAND-WORKED CASES
// Runs the allocation part of the model without the block.
class kd_test_alloc_model_check extends kd_test_alloc;
  function new(kd_env env);
    super.new(env);
    use_isr = 0;
    check_counters_at_end = 0;
  endfunction

  // The ledger starts empty and no link counts as skipped, so each case
  // sees the level and the reserve alone.
  function void expect_grant(kd_ref_model m, int link, int kind, int unsigned grant, string label);
    kd_request r;
    m.ledger = 0;
    foreach (m.last_request_cycle[i]) m.last_request_cycle[i] = m.cycle + 1;
    r = m.accept(link, kind, 0, 1);
    if (r.grant != grant) tb_error($sformatf("model, %s: link %0d granted %0d, expected %0d", label, link, r.grant, grant));
    m.inflight[link] = null;
    m.busy[link] = 0;
  endfunction

  task automatic body();
    kd_ref_model m = new();
    int unsigned thirds[4] = '{33, 33, 33, 34};
    for (int i = 0; i < 4; i++) begin
      m.link_active[i] = sla_entry(i, i, i + 1);
      m.state[i] = `KD_ST_ACTIVE;
    end
    m.gp_active[`KD_GP_MODE] = `KD_MODE_WEIGHTED;
    m.gp_active[`KD_GP_BUDGET] = 100;

    // one live link takes the whole excess, then weights 1 and 2 split it
    m.demand[1] = 1000;
    expect_grant(m, 1, `KD_KIND_REPORT, 100, "single live entry");
    m.demand[0] = 1000;
    foreach (thirds[k]) expect_grant(m, 0, `KD_KIND_REPORT, thirds[k], $sformatf("carry step %0d", k));
    if (m.level_table.level(100) != (64'd100 << 16) / 3) tb_error("model: level of 100 over weights 1 and 2");

    // START and RETIRE write a zero demand, CANCEL the stored one
    m.demand[1] = 0;
    expect_grant(m, 1, `KD_KIND_START, 0, "START");
    expect_grant(m, 0, `KD_KIND_REPORT, 100, "after the START of link 1");
    m.demand[1] = 1000;
    expect_grant(m, 1, `KD_KIND_CANCEL, 66, "CANCEL with the stored demand");

    // a link that stops being active leaves the table
    m.state[1] = `KD_ST_QUARANTINED;
    m.zero_entry(1);
    if (m.live[1] || m.level_table.weight[1] != 0) tb_error("model: quarantined link still live");
    m.floating.delete();
    expect_grant(m, 0, `KD_KIND_REPORT, 100, "after link 1 left");

    // tiered: base max(F + a, MIN_GRANT), peak caps the excess, reserve from unserved live bases
    m.gp_active[`KD_GP_MODE] = `KD_MODE_TIERED;
    m.gp_active[`KD_GP_BUDGET] = 1000;
    m.gp_active[`KD_GP_MIN_GRANT] = 10;
    m.state[1] = `KD_ST_ACTIVE;
    m.link_active[0] = sla_entry(0, 0, 1, 100, 50, 300);
    m.link_active[1] = sla_entry(1, 1, 1, 200, 100, 0);
    m.link_active[2] = sla_entry(2, 2, 1, 0, 0, 0);
    m.state[3] = `KD_ST_FREE;
    m.demand[0] = 400;
    m.demand[1] = 250;
    m.demand[2] = 5;
    expect_grant(m, 1, `KD_KIND_REPORT, 250, "tiered link 1 within its assured part");
    expect_grant(m, 2, `KD_KIND_REPORT, 10, "tiered MIN_GRANT");
    // bases 150, 250, 10 leave X = 590, D0 = 300 - 150 = 150 fits
    expect_grant(m, 0, `KD_KIND_REPORT, 300, "tiered peak");

    // the ledger keeps the unserved live bases
    m.served[0] = 1;
    m.served[1] = 0;
    m.served[2] = 0;
    m.ledger = 700;
    m.demand[2] = 5;
    begin
      kd_request r = m.accept(2, `KD_KIND_REPORT, 0, 1);
      // cap = 1000 - 700 - base of link 1 (250) = 50, wanted 10
      if (r.grant != 10 || r.caps[0] != 50) tb_error($sformatf("model: reserve cap %0d grant %0d", r.caps[0], r.grant));
    end
  endtask
endclass

// COMMIT ON AN IDLE INTAKE
// Links 0 and 1, weight 1 on ONUs 0 and 1, both backlogged. Link 0's REPORT
// opens a cycle in which link 1 still waits with its REPORT held at the MAC.
// A commit of a new budget then lands while CTRL.ENABLE is 0, and link 1's
// REPORT after the enable must open a cycle of the new epoch. The links run
// in limited mode first, which leaves the carries at zero, so no ledger cut
// at start-up leaves owed quanta that would lift the shares checked here.
class kd_test_commit_disabled_cycle extends kd_test_alloc;
  function new(kd_env env);
    super.new(env);
    watchdog_cycles = 2_000_000;
  endfunction

  task automatic body();
    set_timing(100, 900, 128, 64);
    sw.set_param(`KD_GP_MODE, `KD_MODE_LIMITED);
    sw.set_param(`KD_GP_BUDGET, 1000);
    sw.set_param(`KD_GP_GMAX, 500);
    sw.set_param(`KD_GP_MIN_GRANT, 0);
    // held REPORTs must not see their windows retire
    sw.set_param(`KD_GP_MISS_TMO, 10_000);
    setup_links(2, 1, 200, 800, KD_SRC_BACKLOG);
    enable();
    commit_ok();
    wait_active(2, 2_000_000);
    env.clocks(20_000);
    sw.set_param(`KD_GP_MODE, `KD_MODE_WEIGHTED);
    commit_ok();
    env.clocks(20_000);

    idle_landing(2000);
    sw.set_param(`KD_GP_BUDGET, 1000);
    commit_ok();
    env.clocks(20_000);
    idle_landing(500);
    env.clocks(20_000);
    grant_summary("commit_disabled_cycle");
  endtask

  // Two backlogged links of weight 1 share the budget equally.
  task automatic idle_landing(int unsigned budget);
    int unsigned old_share = model.gp(`KD_GP_BUDGET) / 2;
    int unsigned new_share = budget / 2;
    bit [31:0] count_from;
    bit [31:0] count_to;
    kd_request opener;
    kd_request waiter;
    kd_request follower;

    // both links served, so link 0's REPORT opens a cycle without link 1
    env.mac.hold = 1;
    wait_queued('{0, 1});
    while (!model.served[0] || !model.served[1]) begin
      next_grant(model.served[0] ? 1 : 0, opener);
      wait_queued('{0, 1});
    end
    read_cycle_count(count_from);
    next_grant(0, opener);
    read_cycle_count(count_to);
    if (count_to != count_from + 1) tb_error("link 0's REPORT opened no polling cycle");
    if (opener.observed != old_share)
      tb_error($sformatf("link 0 opening the cycle granted %0d, expected %0d", opener.observed, old_share));

    sw.write(`KD_A_CTRL, 0);
    sw.set_param(`KD_GP_BUDGET, budget);
    commit_ok();
    read_cycle_count(count_from);
    enable();
    env.clocks(200);
    next_grant(1, waiter);
    read_cycle_count(count_to);
    tb_info($sformatf("B %0d to %0d on an idle intake: link 1 granted %0d, CYCLE_COUNT %0d to %0d",
                      old_share * 2, budget, waiter.observed, count_from, count_to));
    if (count_to != count_from + 1) tb_error("link 1's REPORT after the idle landing opened no polling cycle");
    if (waiter.observed != new_share)
      tb_error($sformatf("link 1 granted %0d after the idle landing, its share of the new budget is %0d",
                         waiter.observed, new_share));

    next_grant(0, follower);
    if (follower.observed != new_share)
      tb_error($sformatf("link 0 granted %0d behind link 1, expected %0d", follower.observed, new_share));
    if (waiter.observed + follower.observed > budget)
      tb_error($sformatf("the cycle after the landing grants %0d, above its budget %0d",
                         waiter.observed + follower.observed, budget));
    env.mac.hold = 0;
  endtask

  // Sends the link's held REPORT and returns its request once the GATE has left.
  task automatic next_grant(int link, output kd_request request);
    longint unsigned waited = 0;
    release_report(link);
    wait_busy(link);
    request = model.inflight[link];
    while (request != null && !request.seen && waited < 200_000) begin
      env.clocks(10);
      waited += 10;
    end
    if (request == null || !request.seen) tb_finish($sformatf("no GATE for link %0d's released REPORT", link));
  endtask

  task automatic read_cycle_count(output bit [31:0] value);
    sw.read(`KD_A_CYCLE_COUNT, value);
  endtask
endclass

// FAIRNESS UNDER LEDGER TRIMS
// Every link is backlogged, so the carries lift the shares of some cycles
// above X and the ledger trims the last grants. A link's share over 64
// cycles is checked against its weighted max-min allocation, computed here
// from the configuration as base + min(D, w * level) with the exact real
// level of the static table, times 64. Unlike the fair tests, no ledger cap
// enters the allocation. The links are ranged while silent, which keeps the
// bring-up cycles short, and run in limited mode until every backlogged
// demand is in the level table. Limited mode leaves the carries at zero, and
// a commit then moves the links to the test's mode, so no start-up cut
// leaves owed quanta.
class kd_test_fair_trim extends kd_test_alloc;
  int links;
  int per_onu;
  int unsigned budget;
  int unsigned min_grant;
  int cycles = 64;
  int warm_up = 4;

  function new(kd_env env, int mode, int links, int per_onu, int unsigned budget, int unsigned min_grant);
    super.new(env);
    this.mode = mode;
    this.links = links;
    this.per_onu = per_onu;
    this.budget = budget;
    this.min_grant = min_grant;
    onu_params = '{guard: 4, report: 2, laser_on: 1, laser_off: 1, sync: 1};
    watchdog_cycles = 2_000_000;
  endfunction

  virtual function kd_link_entry_t draw_entry(int link);
    return sla_entry(link, link / per_onu, 7);
  endfunction

  task automatic body();
    int misses = 0;
    real worst = 0;
    real allocation[];

    set_timing(10, 100, 128, 64);
    sw.set_param(`KD_GP_MODE, `KD_MODE_LIMITED);
    sw.set_param(`KD_GP_BUDGET, budget);
    sw.set_param(`KD_GP_GMAX, budget / links);
    sw.set_param(`KD_GP_MIN_GRANT, min_grant);
    setup_links(links, per_onu, 13, 98, KD_SRC_SILENT);
    for (int l = 0; l < links; l++) sw.write_link(l, draw_entry(l));
    enable();
    commit_ok();
    wait_active(links, 2_000_000);
    set_sources(0, links - 1, KD_SRC_BACKLOG);
    wait_cycles(2, 1_000_000);
    sw.set_param(`KD_GP_MODE, mode);
    commit_ok();

    wait_cycles(warm_up, 1_000_000);
    model.fair_from_cycle = model.cycle + 1;
    model.fair_to_cycle = model.fair_from_cycle + cycles;
    wait_cycles(cycles + 2, 2_000_000);

    max_min(allocation);
    for (int l = 0; l < links; l++) begin
      real share = model.fair_granted[l];
      real limit = (allocation[l] * 0.01 > 1.0) ? allocation[l] * 0.01 : 1.0;
      real off = (share > allocation[l]) ? share - allocation[l] : allocation[l] - share;
      if (off / allocation[l] > worst) worst = off / allocation[l];
      if (off > limit) begin
        misses++;
        tb_error($sformatf("link %0d weight %0d: %0.0f TQ granted over %0d cycles, allocation %0.1f", l,
                           model.link_active[l].weight, share, cycles, allocation[l]));
      end
    end
    tb_info($sformatf("mode %0d, %0d links, B %0d: %0d requests in cycles %0d to %0d, worst share error %0.3f%%, %0d links outside 1%%",
                      mode, links, budget, model.fair_requests, model.fair_from_cycle, model.fair_to_cycle - 1,
                      100.0 * worst, misses));
    grant_summary("fair_trim");
    if (model.fair_requests != cycles * links)
      tb_error($sformatf("%0d requests in %0d cycles of %0d backlogged links", model.fair_requests, cycles, links));
  endtask

  // Weighted max-min split of X over the excess demands, each link's base
  // added and the sum taken over the cycles measured. A link whose demand
  // fits under the level is fixed at its demand and the level is found again
  // over the rest.
  function void max_min(output real allocation[]);
    real base[];
    real excess[];
    real share[];
    bit fixed[];
    real room = budget;
    real weights = 0;
    bit changed = 1;

    allocation = new[links];
    base = new[links];
    excess = new[links];
    share = new[links];
    fixed = new[links];
    for (int l = 0; l < links; l++) begin
      kd_link_entry_t entry = model.link_active[l];
      real demand = model.demand[l];
      real peak = demand;
      if (demand <= budget) tb_error($sformatf("link %0d demand %0.0f is not above B", l, demand));
      base[l] = min_grant;
      if (mode == `KD_MODE_TIERED) begin
        real assured = (demand > entry.f) ? demand - entry.f : 0;
        if (assured > entry.a) assured = entry.a;
        if (entry.f + assured > base[l]) base[l] = entry.f + assured;
        if (entry.p != 0 && entry.p < demand) peak = entry.p;
      end
      excess[l] = (peak > base[l]) ? peak - base[l] : 0;
      room -= base[l];
      weights += entry.weight;
    end
    if (room < 0) room = 0;

    while (changed) begin
      real level = (weights > 0) ? room / weights : 0;
      changed = 0;
      for (int l = 0; l < links; l++)
        if (!fixed[l] && excess[l] <= model.link_active[l].weight * level) begin
          fixed[l] = 1;
          share[l] = excess[l];
          room -= excess[l];
          weights -= model.link_active[l].weight;
          changed = 1;
        end
    end
    for (int l = 0; l < links; l++) begin
      if (!fixed[l]) share[l] = model.link_active[l].weight * room / weights;
      allocation[l] = cycles * (base[l] + share[l]);
    end
  endfunction
endclass

// 16 links of weights 40 to 255, four on each ONU
class kd_test_fair_trim_weighted extends kd_test_fair_trim;
  function new(kd_env env);
    super.new(env, `KD_MODE_WEIGHTED, 16, 4, 1200, 0);
  endfunction

  function kd_link_entry_t draw_entry(int link);
    return sla_entry(link, link / per_onu, pick.range(40, 255));
  endfunction
endclass

// The weighted links with F 0 to 29, A 0 to 39, a peak on every third link
// and MIN_GRANT 5
class kd_test_fair_trim_tiered extends kd_test_fair_trim;
  function new(kd_env env);
    super.new(env, `KD_MODE_TIERED, 16, 4, 1200, 5);
  endfunction

  function kd_link_entry_t draw_entry(int link);
    int fixed = pick.range(0, 29);
    int assured = pick.range(0, 39);
    int peak = (link % 3 == 0) ? fixed + assured + pick.range(5, 40) : 0;
    return sla_entry(link, link / per_onu, pick.range(40, 255), fixed, assured, peak);
  endfunction
endclass

// TEST SELECTION
function automatic kd_test_base create_test_alloc(string name, kd_env env);
  case (name)
    "latency_modes_limited":  begin kd_test_latency_modes t = new(env, `KD_MODE_LIMITED); return t; end
    "latency_modes_weighted": begin kd_test_latency_modes t = new(env, `KD_MODE_WEIGHTED); return t; end
    "latency_modes_tiered":   begin kd_test_latency_modes t = new(env, `KD_MODE_TIERED); return t; end
    "fair_weighted":          begin kd_test_fair t = new(env, `KD_MODE_WEIGHTED); return t; end
    "fair_tiered":            begin kd_test_fair t = new(env, `KD_MODE_TIERED); return t; end
    "reconfig_weighted":      begin kd_test_reconfig t = new(env, `KD_MODE_WEIGHTED); return t; end
    "reconfig_tiered":        begin kd_test_reconfig t = new(env, `KD_MODE_TIERED); return t; end
    "fair_rederive":          begin kd_test_fair_rederive t = new(env); return t; end
    "commit_hold":            begin kd_test_commit_hold t = new(env); return t; end
    "ledger_binds":           begin kd_test_ledger_binds t = new(env); return t; end
    "ledger_binds_tiered":    begin kd_test_ledger_binds_tiered t = new(env); return t; end
    "alloc_model_check":      begin kd_test_alloc_model_check t = new(env); return t; end
    "commit_disabled_cycle":  begin kd_test_commit_disabled_cycle t = new(env); return t; end
    "fair_trim_equal":        begin kd_test_fair_trim t = new(env, `KD_MODE_WEIGHTED, 3, 1, 100, 0); return t; end
    "fair_trim_weighted":     begin kd_test_fair_trim_weighted t = new(env); return t; end
    "fair_trim_tiered":       begin kd_test_fair_trim_tiered t = new(env); return t; end
    default: return create_test_perf(name, env);
  endcase
endfunction
