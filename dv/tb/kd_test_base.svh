// TEST BASE
// A test sets its knobs in new(), overrides body() and leaves the result
// line to run().
class kd_test_base;
  kd_env         env;
  kd_ref_model   model;
  kd_axil_sw     sw;
  kd_onu_entry_t onu_params;
  bit            check_counters_at_end = 1;
  bit            use_isr = 1;
  bit [7:0]      irq_allowed;       // causes from OVERLAP to OVERFLOW the test provokes
  bit            commit_done;
  int unsigned   ranging_lead;      // GATE_LEAD of a quiet bring-up, 0 keeps the test's own

  function new(kd_env env);
    this.env = env;
    model = env.model;
    sw = env.sw;
    onu_params = '{guard: 32, report: 32, laser_on: 16, laser_off: 16, sync: 16};
  endfunction

  virtual task body();
  endtask

  task automatic run();
    env.tb.rst_n = 0;
    env.start();
    env.reset(8);
    if (use_isr) begin
      sw.write(`KD_A_IRQ_ENABLE, 32'hff & ~(32'd1 << `KD_IRQ_COMMIT) & ~(32'd1 << `KD_IRQ_COMMIT_ERR));
      fork
        sw.run_isr();
      join_none
    end
    body();
    if (check_counters_at_end) begin
      quiesce();
      check_counters();
      check_events();
    end
    tb_finish();
  endtask

  // CONFIGURATION
  function kd_link_entry_t link_entry(int link, int onu, bit enable = 1);
    kd_link_entry_t entry = '0;
    entry.llid = 15'h100 + 15'(link);
    entry.onu = 7'(onu);
    entry.weight = 1;
    entry.enable = enable;
    return entry;
  endfunction

  // Programs links 0 to count-1, per_onu links on each ONU, with true RTTs
  // drawn from [rtt_low, rtt_high], and builds their ONU models.
  task automatic setup_links(int count, int per_onu, int unsigned rtt_low, int unsigned rtt_high,
                             kd_source_mode_e mode);
    int onus = (count + per_onu - 1) / per_onu;
    for (int o = 0; o < onus; o++) begin
      kd_onu onu = env.onu(o, env.rng.range(rtt_low, rtt_high), onu_params);
      sw.write_onu(o, onu_params);
    end
    for (int i = 0; i < count; i++) begin
      kd_source source = new(rand_stream(test_seed, 1000 + i), mode);
      env.onus[i / per_onu].add_link(i, 15'h100 + i, source);
      sw.write_link(i, link_entry(i, i / per_onu));
    end
  endtask

  task automatic commit_ok();
    int cause;
    sw.commit(cause);
    if (cause != `KD_CE_NONE) tb_error($sformatf("commit rejected with cause %0d", cause));
  endtask

  task automatic enable();
    sw.write(`KD_A_CTRL, 1);
  endtask

  // Polls every 10 clocks and prints, for each group of 64 links, when the
  // last became ACTIVE and how the clocks of a ranging attempt were spent.
  task automatic wait_active(int count, longint unsigned limit);
    longint unsigned waited = 0;
    longint unsigned from = env.tb.cycle;
    longint unsigned last_active = env.tb.cycle;
    longint unsigned register_clocks = 0;
    longint unsigned gate_clocks = 0;
    longint unsigned ack_clocks = 0;
    longint unsigned ahead_tq = 0;
    int attempts = 0;
    int link = -1;
    bit register_seen;
    bit gate_seen;
    longint unsigned register_at;
    longint unsigned gate_at;
    int ahead;
    int active = model.active_links();
    int reported = active;

    while (active < count) begin
      env.clocks(10);
      waited += 10;

      // ranging phases
      if (model.active_links() > active) begin
        active = model.active_links();
        if (register_seen && gate_seen) begin
          register_clocks += register_at - last_active;
          gate_clocks += gate_at - register_at;
          ack_clocks += env.tb.cycle - gate_at;
          ahead_tq += ahead;
          attempts++;
        end
        last_active = env.tb.cycle;
        link = -1;
      end
      if (model.range_link != link) begin
        link = model.range_link;
        register_seen = 0;
        gate_seen = 0;
      end
      if (link >= 0 && !register_seen && model.range_register_seen) begin
        register_seen = 1;
        register_at = env.tb.cycle;
      end
      if (link >= 0 && register_seen && !gate_seen && model.range_window_valid) begin
        gate_seen = 1;
        gate_at = env.tb.cycle;
        ahead = tdiff(model.range_s, env.tb.now);
      end

      if (active >= reported + 64 || active >= count) begin
        if (attempts > 0)
          tb_info($sformatf("%0d links active at clock %0d, per link %0d clocks to REGISTER, %0d to ranging GATE, %0d to ACTIVE, window %0d TQ ahead of the GATE",
                            active, env.tb.cycle, register_clocks / attempts, gate_clocks / attempts,
                            ack_clocks / attempts, ahead_tq / attempts));
        reported = active;
        register_clocks = 0;
        gate_clocks = 0;
        ack_clocks = 0;
        ahead_tq = 0;
        attempts = 0;
      end
      if (waited > limit) begin
        tb_error($sformatf("%0d of %0d links active after %0d clocks", model.active_links(), count, limit));
        return;
      end
    end
    tb_info($sformatf("%0d links active at clock %0d, %0d clocks after the wait began", count, env.tb.cycle,
                      env.tb.cycle - from));
  endtask

  // QUIET BRING-UP
  // Ranging waits behind every window already placed, and with all links
  // polled that is a whole cycle of idle grants for each link ranged. Here
  // every REPORT is lost on the fibre and MISS_TIMEOUT is long while the links
  // are ranged, so an active link is polled again only when its window
  // retires and the timeline stays nearly empty.
  task automatic bring_up_quiet(int count, longint unsigned limit);
    bit [31:0] timeout = model.gp_shadow[`KD_GP_MISS_TMO];
    bit [31:0] lead = model.gp_shadow[`KD_GP_GATE_LEAD];
    bit [31:0] margin = model.gp_shadow[`KD_GP_MAC_MARGIN];
    bit retire_wait = model.retire_wait;
    bit [31:0] settle_by;
    model.retire_wait = 1;
    env.mac.drop_permille = 1000;
    // 8000 TQ keeps the expected-window list far below 512 windows and every
    // link below 128 windows within the timeout
    sw.set_param(`KD_GP_MISS_TMO, 8000);
    // A ranging attempt takes about GATE_LEAD plus two RTTs, so a short lead
    // saves most of it. MAC_MARGIN 32 covers the longest m_gate stall. A test
    // with stalls needs a lead well above 40, because a queued GATE reaches
    // its deadline GATE_LEAD - MAC_MARGIN after its placement.
    if (ranging_lead != 0) begin
      sw.set_param(`KD_GP_GATE_LEAD, ranging_lead);
      sw.set_param(`KD_GP_MAC_MARGIN, 32);
    end
    enable();
    commit_ok();
    wait_active(count, limit);

    // Polling restarts from a disable. Every window of the bring-up then
    // retires while no grant is given, and the enable serves their RETIRE
    // re-polls together in link order. Windows still in flight at the
    // disable retire as misses.
    env.clocks(500);
    while (!retire_clear(8000)) env.clocks(5);
    env.mac.burst_hold = 1;
    env.clocks(4);
    sw.write(`KD_A_CTRL, 0);
    env.clocks(4);
    env.mac.burst_hold = 0;

    sw.set_param(`KD_GP_MISS_TMO, timeout);
    if (ranging_lead != 0) begin
      sw.set_param(`KD_GP_GATE_LEAD, lead);
      sw.set_param(`KD_GP_MAC_MARGIN, margin);
    end
    commit_ok();
    settle_by = env.scoreboard.bmon.latest_end() + timeout + 200;
    while (tdiff(env.tb.now, settle_by) < 0) env.clocks(50);

    env.mac.drop_permille = 0;
    enable();
    model.retire_wait = retire_wait;
    tb_info($sformatf("polling restarted at clock %0d", env.tb.cycle));
  endtask

  // A RETIRE entry within a few clocks of a disabling write may be issued or
  // left pending, so no retirement may land within 16 TQ of it.
  function bit retire_clear(bit [31:0] timeout);
    kd_bmon_model bmon = env.scoreboard.bmon;
    if (bmon.retire_now.size() > 0 && tdiff(env.tb.now, bmon.retire_now[$]) < 16) return 0;
    if (bmon.list.size() > 0 && tdiff(bmon.list[0].e + timeout, env.tb.now) < 16) return 0;
    return 1;
  endfunction

  // END OF TEST
  // Disabling stops every new grant, so the counters settle once the
  // outstanding GATEs have left and their REPORTs have been dropped. A full
  // cycle of long grants can lie far ahead of now, so the time allowed runs
  // from the end of the latest window known, or from now when none is.
  task automatic quiesce();
    bit [31:0] settle_by;
    // REPORTs and segments wait at the disabling write, so the counters read
    // at the end do not rest on the clock at which the enable falls, which
    // enable_fall covers for REPORTs and nothing specifies for segments.
    env.mac.hold = 1;
    env.mac.burst_hold = 1;
    env.clocks(4);
    sw.write(`KD_A_CTRL, 0);
    env.clocks(4);
    env.mac.hold = 0;
    env.mac.burst_hold = 0;
    settle_by = env.tb.now + 60_000;
    forever begin
      bit busy = env.sink.pending || env.mac.reports.size() > 0;
      if (env.map_sink != null) busy |= env.map_sink.pending || env.scoreboard.split.size() > 0;
      foreach (model.inflight[i]) if (model.inflight[i] != null) busy = 1;
      if (!busy) break;
      foreach (model.awaiting[i])
        if (model.awaiting[i]) settle_by = tmax(settle_by, model.window_e[i] + 20_000);
      foreach (env.mac.reports[i]) settle_by = tmax(settle_by, env.mac.reports[i].arrival + 20_000);
      env.clocks(50);
      if (tdiff(env.tb.now, settle_by) > 0) begin
        tb_error("traffic does not settle after disable");
        break;
      end
    end
    settle_by = env.scoreboard.bmon.latest_end() + model.gp(`KD_GP_MISS_TMO) + 100;
    while (env.scoreboard.bmon.list.size() > 0 && tdiff(env.tb.now, settle_by) <= 0) env.clocks(50);
    env.clocks(500);
    env.scoreboard.step(env.tb.now, 1);
    if (env.map_sink != null) settle_maps();
  endtask

  // Maps keep leaving while the block is disabled, so the counters are read
  // just after one. A header one TQ from its deadline may count either way.
  task automatic settle_maps();
    bit [31:0] late;
    bit [31:0] full;
    kd_frame_model frames = env.scoreboard.frames;
    env.map_sink.wait_map_done(64'd4 * model.gp(`KD_GP_FRAME_LEN) * 6 + 200_000);
    read_counter(`KD_C_MAP_LATE, late);
    if (late >= model.count[`KD_C_MAP_LATE] && late <= model.count[`KD_C_MAP_LATE] + frames.late_maybe)
      model.count[`KD_C_MAP_LATE] = late;
    // a move past a full frame counts only while that frame was open
    read_counter(`KD_C_MAP_FULL, full);
    if (full >= model.count[`KD_C_MAP_FULL] && full <= model.count[`KD_C_MAP_FULL] + frames.full_moves)
      model.count[`KD_C_MAP_FULL] = full;
    // splits and moves of windows that a time load discarded were counted
    // when they were placed, and the model never saw them
    if (env.scoreboard.load_seen)
      foreach (frames.placed_counters[i]) begin
        bit [31:0] value;
        read_counter(frames.placed_counters[i], value);
        if (value >= model.count[frames.placed_counters[i]]) model.count[frames.placed_counters[i]] = value;
      end
  endtask

  task automatic check_counters();
    bit [31:0] value;
    for (int i = 0; i < `KD_NCNT; i++) begin
      if (i == `KD_C_BURST_DROP) continue;  // depends on whether the burst monitor is built
      sw.read(`KD_A_COUNTER + 12'(4 * i), value);
      if (value != model.count[i])
        tb_error($sformatf("counter %0d reads %0d, model %0d", i, value, model.count[i]));
    end
  endtask

  task automatic check_events();
    if (!use_isr) return;
    sw.service();
    foreach (sw.events_popped[i]) begin
      int found[$] = model.events.find_first_index(e) with (e == sw.events_popped[i]);
      if (found.size() == 0) tb_error($sformatf("unexpected event 0x%08x", sw.events_popped[i]));
      else model.events.delete(found[0]);
    end
    sw.events_popped.delete();
    foreach (model.events[i]) tb_error($sformatf("event 0x%08x never seen", model.events[i]));
    for (int i = `KD_IRQ_OVERLAP; i <= `KD_IRQ_OVERFLOW; i++)
      if (sw.irq_seen[i] != 0 && !irq_allowed[i]) tb_error($sformatf("interrupt cause %0d raised", i));
    if (model.deregisters_due != env.scoreboard.deregisters)
      tb_error($sformatf("%0d DEREGISTER records, %0d drains", env.scoreboard.deregisters, model.deregisters_due));
  endtask

  // DIRECTED TIMING
  task automatic set_timing(int unsigned rtt_min, int unsigned rtt_max, int unsigned gate_lead,
                            int unsigned mac_margin);
    sw.set_param(`KD_GP_RTT_MIN, rtt_min);
    sw.set_param(`KD_GP_RTT_MAX, rtt_max);
    sw.set_param(`KD_GP_GATE_LEAD, gate_lead);
    sw.set_param(`KD_GP_MAC_MARGIN, mac_margin);
  endtask

  task automatic wait_busy(int link, longint unsigned limit = 400_000);
    longint unsigned waited = 0;
    while (model.inflight[link] == null && waited < limit) begin
      @(negedge env.tb.clk);
      waited++;
    end
    if (waited >= limit) tb_error($sformatf("no request for link %0d within %0d clocks", link, limit));
  endtask

  task automatic wait_gates(int link, int count, longint unsigned limit);
    longint unsigned waited = 0;
    int unsigned from = env.scoreboard.gates_per_link[link];
    while (env.scoreboard.gates_per_link[link] - from < count && waited < limit) begin
      env.clocks(50);
      waited += 50;
    end
    if (waited >= limit)
      tb_error($sformatf("link %0d got %0d of %0d GATEs within %0d clocks", link,
                         env.scoreboard.gates_per_link[link] - from, count, limit));
  endtask

  // Waits until the held REPORT of every listed link is queued at the MAC.
  task automatic wait_queued(int links[$], longint unsigned limit = 400_000);
    longint unsigned waited = 0;
    forever begin
      int missing = 0;
      foreach (links[k]) if (queued_report(links[k]) < 0) missing++;
      if (missing == 0) return;
      env.clocks(20);
      waited += 20;
      if (waited > limit) begin
        tb_error("held REPORTs never queued");
        return;
      end
    end
  endtask

  // Waits until the held REPORTs of the listed links have reached the OLT,
  // so their windows lie behind now and no longer set SEI.
  task automatic wait_arrived(int links[$]);
    bit [31:0] latest = env.tb.now;
    foreach (links[k]) begin
      int i = queued_report(links[k]);
      if (i >= 0) latest = tmax(latest, env.mac.reports[i].arrival);
    end
    while (tdiff(env.tb.now, latest) <= 0) env.clocks(10);
  endtask

  function int queued_report(int link);
    foreach (env.mac.reports[i])
      if (env.mac.reports[i].record[`KD_R_TYPE] == `KD_RT_REPORT && env.mac.reports[i].record[`KD_R_LINK] == link)
        return i;
    return -1;
  endfunction

  // Sends one held REPORT now, ahead of the others.
  function void release_report(int link);
    int i = queued_report(link);
    if (i < 0) begin
      tb_error($sformatf("no queued REPORT for link %0d", link));
      return;
    end
    env.mac.raw.push_back(env.mac.reports[i]);
    env.mac.reports.delete(i);
  endfunction

  task automatic stall_gate(int unsigned clocks);
    env.sink.stall_left = clocks;
  endtask

  // Holds m_gate_tready low for the longest legal stall, from the clock in
  // which the link's next record of that type is presented.
  function void stall_when_presented(int link, int kind = `KD_GT_GATE);
    env.sink.stall_kind = kind;
    env.sink.stall_link = link;
  endfunction

  function void check_stall_done();
    if (env.sink.stall_link >= 0) tb_error($sformatf("GATE of link %0d was never presented", env.sink.stall_link));
    else if (env.sink.longest_stall < `KD_GATE_STALL_MAX) tb_error("stall shorter than intended");
  endfunction

  // With keep_now set, the load writes the value now holds in the clock of the load.
  task automatic time_load(bit [31:0] value, bit keep_now = 0);
    int presented_link;
    bit [31:0] old_now;
    // segments of the old time base are lost with it
    env.mac.burst_hold = 1;
    while (env.burst_bus.tvalid) @(negedge env.tb.clk);
    @(negedge env.tb.clk);
    old_now = env.tb.now;
    if (keep_now) value = old_now;
    env.tb.load = 1;
    env.tb.load_time = value;
    @(negedge env.tb.clk);
    env.tb.load = 0;
    presented_link = env.sink.pending ? int'(env.sink.pending_data[`KD_G_LINK]) : -1;
    if (env.sink.pending && env.sink.pending_data[`KD_G_TYPE] != `KD_GT_GATE) presented_link = -1;
    env.scoreboard.load(value, presented_link, env.tb.cycle - 1, old_now);
    env.mac.burst_hold = 0;
  endtask

  // Starts a commit and leaves it to land while the test goes on.
  task automatic pend_commit();
    commit_done = 0;
    fork
      begin
        commit_ok();
        commit_done = 1;
      end
    join_none
    env.clocks(3000);
  endtask

  task automatic read_counter(int index, output bit [31:0] value);
    sw.read(`KD_A_COUNTER + 12'(4 * index), value);
  endtask


  function void report_latency(string label);
    kd_scoreboard sb = env.scoreboard;
    tb_info($sformatf("%s: %0d GATEs, latency max %0d clocks, mean %0d clocks", label,
                      sb.latency_count, sb.latency_max,
                      sb.latency_count ? sb.latency_sum / sb.latency_count : 0));
  endfunction
endclass
