// LINK ADD THROUGH RANGING
class kd_test_link_add extends kd_test_base;
  function new(kd_env env);
    super.new(env);
  endfunction

  task automatic body();
    bit [31:0] words[4];
    bit [31:0] status;
    bit [31:0] dynamic;
    int gates_before;
    kd_onu onu;
    kd_source source = new(rand_stream(test_seed, 7), KD_SRC_ON_OFF);

    sw.set_param(`KD_GP_RTT_MIN, 500);
    sw.set_param(`KD_GP_RTT_MAX, 1500);
    onu = env.onu(3, env.rng.range(600, 1400), onu_params);
    onu.add_link(5, 15'h105, source);
    sw.write_onu(3, onu_params);
    sw.write_link(5, link_entry(5, 3));
    enable();
    commit_ok();
    if (model.state[5] != `KD_ST_RANGING) tb_error("link 5 not ranging after the commit");
    wait_active(1, 200_000);
    gates_before = env.scoreboard.gates_seen;
    env.clocks(60_000);
    if (env.scoreboard.gates_seen - gates_before < 5) begin
      bit [31:0] repolls;
      bit [31:0] sent;
      bit [31:0] cancels;
      tb_error($sformatf("only %0d GATEs after ranging", env.scoreboard.gates_seen - gates_before));
      sw.read_link(5, 1, words, status, dynamic);
      sw.read(`KD_A_COUNTER + 4 * `KD_C_REPOLL, repolls);
      sw.read(`KD_A_COUNTER + 4 * `KD_C_GATE_SENT, sent);
      sw.read(`KD_A_COUNTER + 4 * `KD_C_GATE_CANCEL, cancels);
      tb_info($sformatf("LINK_STATUS 0x%08x, REPOLL %0d, GATE_SENT %0d, GATE_CANCEL %0d", status, repolls, sent, cancels));
    end

    sw.read_link(5, 1, words, status, dynamic);
    if (status[2:0] != `KD_ST_ACTIVE) tb_error($sformatf("LINK_STATUS state %0d", status[2:0]));
    if (words[0][14:0] != 15'h105 || words[0][22:16] != 3) tb_error("active link entry differs");
    if (model.count[`KD_C_RANGE_OK] != 1) tb_error("ranging did not complete once");
  endtask
endclass

// STEADY LIMITED-MODE TRAFFIC
// RTTs of 144 to 200 us, GMAX, the budget and the overheads of the port are
// divided by a common scale, so a polling cycle and each ranging window take
// a sixteenth of the clocks while their proportions stay those of the port.
class kd_test_steady extends kd_test_base;
  int              links = 16;
  int              per_onu = 1;
  int unsigned     scale = 16;
  int unsigned     rtt_low;
  int unsigned     rtt_high;
  int unsigned     rtt_margin;
  int unsigned     gmax;
  int unsigned     budget;
  longint unsigned duration;
  int unsigned     min_windows = 32;    // checked after bring-up
  bit              quiet;
  int unsigned     windows_from;
  int unsigned     followers_from;

  function new(kd_env env);
    super.new(env);
    watchdog_cycles = 3_000_000;
    rtt_low = 9000 / scale;
    rtt_high = 12500 / scale;
    rtt_margin = 100 / scale;
    gmax = 7812 / scale;
    budget = 125000 / scale;
    duration = 400_000 / scale;
    onu_params = '{guard: 16'(32 / scale), report: 16'(32 / scale), laser_on: 16'(16 / scale),
                   laser_off: 16'(16 / scale), sync: 16'(16 / scale)};
  endfunction

  task automatic body();
    sw.set_param(`KD_GP_RTT_MIN, rtt_low - rtt_margin);
    sw.set_param(`KD_GP_RTT_MAX, rtt_high + rtt_margin);
    sw.set_param(`KD_GP_GATE_LEAD, 128);
    sw.set_param(`KD_GP_MAC_MARGIN, 64);
    sw.set_param(`KD_GP_GMAX, gmax);
    sw.set_param(`KD_GP_BUDGET, budget);
    setup_links(links, per_onu, rtt_low, rtt_high, KD_SRC_SILENT);
    env.sink.stall_permille = 4;

    // Traffic starts once every link is ranged. Earlier traffic only fills
    // the timeline ahead of each ranging window and slows ranging down.
    // Drift starts after a quiet bring-up, because its lost REPORTs leave the
    // OLT nothing to follow a drift with, and bursts would overlap.
    if (quiet) begin
      bring_up_quiet(links, 4_000_000);
      foreach (env.onus[i]) if (env.onus[i] != null) env.onus[i].drift_permille = 100;
    end else begin
      foreach (env.onus[i]) if (env.onus[i] != null) env.onus[i].drift_permille = 100;
      enable();
      commit_ok();
      wait_active(links, 4_000_000);
    end
    windows_from = env.scoreboard.windows_checked;
    followers_from = env.scoreboard.followers;
    foreach (env.onus[o])
      if (env.onus[o] != null) foreach (env.onus[o].sources[l]) env.onus[o].sources[l].mode = KD_SRC_ON_OFF;
    env.clocks(duration);
    tb_info($sformatf("%0d windows checked, %0d followers, %0d SEI starts, longest stall %0d clocks",
                      env.scoreboard.windows_checked, env.scoreboard.followers,
                      env.scoreboard.sei_starts, env.sink.longest_stall));
    tb_info($sformatf("traffic phase: %0d windows checked, %0d followers",
                      env.scoreboard.windows_checked - windows_from, env.scoreboard.followers - followers_from));
    report_latency("steady");
    if (env.scoreboard.windows_checked - windows_from < min_windows)
      tb_error($sformatf("%0d windows checked in the traffic phase, expected at least %0d",
                         env.scoreboard.windows_checked - windows_from, min_windows));
    if (per_onu > 1 && env.scoreboard.followers == followers_from)
      tb_error("no bundle follower in the traffic phase");
  endtask
endclass

// The links are ranged with every REPORT lost, and GMAX and the budget are
// divided by 8, so the traffic phase holds several polling cycles of on-off
// grants in place of the idle cycles that a busy bring-up would check.
class kd_test_steady_256 extends kd_test_steady;
  function new(kd_env env);
    super.new(env);
    scale = 8;
    links = 256;
    per_onu = 2;
    rtt_low = 100;
    rtt_high = 300;
    rtt_margin = 20;
    gmax = (125000 / 256 + scale / 2) / scale;
    budget = 125000 / scale;
    duration = 300_000;
    min_windows = 1000;
    quiet = 1;
    ranging_lead = 72;
    // Short overheads keep the 256 zero grants of a cycle short. The guard
    // of 4 TQ still covers two ONUs drifting apart by two steps each.
    onu_params = '{guard: 4, report: 2, laser_on: 1, laser_off: 1, sync: 1};
  endfunction
endclass

// LATENCY AT ONE REPORT EVERY 32 CLOCKS
// Every window is 3 TQ long with 3 TQ of guard, so back-to-back windows bring
// one REPORT every 6 TQ, which is 32 clocks at 3 ticks per 16 clocks. RTTs of
// 40 to 100 TQ and GATE_LEAD 100 keep each ranging attempt near 1,000 clocks,
// and the cycle of 256 links stays far longer than any of them.
class kd_test_latency extends kd_test_base;
  function new(kd_env env);
    super.new(env);
    onu_params = '{guard: 3, report: 3, laser_on: 0, laser_off: 0, sync: 0};
    ranging_lead = 40;
  endfunction

  task automatic body();
    longint unsigned clock_from;
    int unsigned reports_from;
    sw.set_param(`KD_GP_RTT_MIN, 30);
    sw.set_param(`KD_GP_RTT_MAX, 110);
    sw.set_param(`KD_GP_GATE_LEAD, 100);
    sw.set_param(`KD_GP_GMAX, 125000 / 256);
    setup_links(256, 2, 40, 100, KD_SRC_SILENT);
    bring_up_quiet(256, 4_000_000);
    env.clocks(20_000);
    env.scoreboard.latency_max = 0;
    env.scoreboard.latency_sum = 0;
    env.scoreboard.latency_count = 0;
    clock_from = env.tb.cycle;
    reports_from = env.scoreboard.reports_seen;
    env.clocks(160_000);
    report_latency("latency");
    tb_info($sformatf("REPORT rate: one every %0d clocks",
                      (env.tb.cycle - clock_from) / umax(1, env.scoreboard.reports_seen - reports_from)));
    if (env.scoreboard.latency_count < 1000) tb_error("too few GATEs measured");
    if (env.scoreboard.latency_max > 96)
      tb_error($sformatf("s_rpt to m_gate latency %0d clocks, above 96", env.scoreboard.latency_max));
  endtask
endclass

// LIMITED-MODE UTILIZATION
// The paper's Gmax 125 us, g 5 us and r 0.512 us at scale 8, rounded to whole
// 16 ns quanta, with the target recomputed from them. The pipeline delay,
// GATE_LEAD and MAC_MARGIN only move a start when now + GATE_LEAD + RTT
// exceeds SEI. With every RTT well below the 645 TQ that the other 15 links
// take, SEI sets every start, so they cannot change the figure.
class kd_test_util_limited extends kd_test_base;
  int unsigned scale = 8;
  int unsigned links = 16;
  int unsigned gmax;

  function new(kd_env env);
    super.new(env);
    gmax = scaled_tq(125.0, scale);
    onu_params = '{guard: 16'(scaled_tq(5.0, scale)), report: 16'(scaled_tq(0.512, scale)), laser_on: 0,
                   laser_off: 0, sync: 0};
  endfunction

  task automatic body();
    int unsigned cycle_tq = gmax + links * (onu_params.report + onu_params.guard);
    longint unsigned cycle_clocks = (64'(cycle_tq) * 16 + 2) / 3;
    real target = 100.0 * gmax / cycle_tq;
    real granted;
    real used;
    kd_scoreboard sb = env.scoreboard;
    kd_util_probe probe = new(env);

    sw.set_param(`KD_GP_GMAX, gmax);
    sw.set_param(`KD_GP_BUDGET, links * gmax);
    sw.set_param(`KD_GP_GATE_LEAD, 72);
    sw.set_param(`KD_GP_MAC_MARGIN, 64);
    sw.set_param(`KD_GP_RTT_MIN, 400 / scale);
    sw.set_param(`KD_GP_RTT_MAX, 2100 / scale);
    setup_links(links, 1, 500 / scale, 2000 / scale, KD_SRC_SILENT);
    enable();
    commit_ok();

    // Link 0 turns backlogged once every link is ranged, so no ranging
    // window waits behind its long grants.
    wait_active(links, 2_000_000);
    env.onus[0].sources[0].mode = KD_SRC_BACKLOG;
    env.clocks(3 * cycle_clocks);

    sb.util_link = 0;
    sb.util_enable = 1;
    fork
      probe.run(0, cycle_tq, 3);
    join_none
    env.clocks(5 * cycle_clocks);
    sb.util_enable = 0;
    probe.wait_done();
    if (sb.util_cycles < 3) begin
      tb_error($sformatf("only %0d cycles measured", sb.util_cycles));
      return;
    end
    granted = 100.0 * sb.util_grant / sb.util_time;
    used = 100.0 * (real'(sb.util_used) * model.gp(`KD_GP_QSCALE) / 65536.0) / sb.util_time;
    tb_info($sformatf("limited utilization over %0d cycles (s = %0d, Gmax %0d, r %0d, g %0d): granted %0.2f%%, used %0.2f%%, target %0.2f%%",
                      sb.util_cycles, scale, gmax, onu_params.report, onu_params.guard, granted, used, target));
    if (granted < target - 0.5 || granted > target + 0.5)
      tb_error($sformatf("utilization %0.2f%% outside %0.2f%% +- 0.5", granted, target));
    if (sb.util_rtt_starts != 0)
      tb_error($sformatf("%0d measured windows of link 0 started at now + GATE_LEAD + RTT, not at SEI",
                         sb.util_rtt_starts));
    probe.judge(granted);
  endtask
endclass

// RESET IN MID-TRAFFIC
class kd_test_reset_traffic extends kd_test_base;
  function new(kd_env env);
    super.new(env);
  endfunction

  task automatic bring_up(int links);
    sw.set_param(`KD_GP_RTT_MIN, 200);
    sw.set_param(`KD_GP_RTT_MAX, 900);
    setup_links(links, 1, 300, 800, KD_SRC_ON_OFF);
    enable();
    commit_ok();
    wait_active(links, 500_000);
  endtask

  task automatic traffic_again();
    sw.write(`KD_A_IRQ_ENABLE, 32'hff & ~32'h3);
    fork
      sw.run_isr();
    join_none
    bring_up(4);
    env.clocks(30_000);
  endtask

  // Releases reset at the next falling edge. The first clock after it offers a register
  // write and a REPORT, and neither may be taken at the first rising edge with rst_n high.
  task automatic release_with_access();
    virtual kd_axil_if bus = env.axil;
    virtual kd_stream_if rpt = env.rpt_bus;
    bit [127:0] record = 0;
    bit [31:0] value;
    int unsigned waited;
    bit write_done = 0;
    bit rpt_done = 0;
    bit address_seen;
    bit data_seen;

    record[`KD_R_TYPE] = `KD_RT_REPORT;
    record[`KD_R_LINK] = 1;
    record[`KD_R_LLID] = 15'h101;
    @(negedge bus.clk);
    env.tb.rst_n = 1;
    bus.awvalid = 1;
    bus.awaddr = `KD_A_IRQ_ENABLE;
    bus.wvalid = 1;
    bus.wdata = 32'h55;
    bus.wstrb = 4'hf;
    bus.bready = 1;
    rpt.tvalid = 1;
    rpt.tdata = record;
    #0.2;
    if (bus.awready || bus.wready || rpt.tready)
      tb_error("a port accepts a transfer in the first clock after reset");

    // A valid seen with its ready just after a falling edge transfers at the
    // next rising edge, so it is dropped only at the falling edge after that.
    address_seen = bus.awready;
    data_seen = bus.wready;
    waited = 0;
    while (!(write_done && rpt_done) && waited < 32) begin
      @(negedge bus.clk);
      if (address_seen) bus.awvalid = 0;
      if (data_seen) bus.wvalid = 0;
      if (!bus.awvalid && !bus.wvalid) write_done = 1;
      #0.2;
      if (bus.awvalid && bus.awready) address_seen = 1;
      if (bus.wvalid && bus.wready) data_seen = 1;
      if (rpt.tvalid === 0) rpt_done = 1;
      waited++;
    end
    if (!write_done) tb_error("register write after reset not accepted within 32 clocks");
    if (!rpt_done) tb_error("s_rpt record after reset not accepted within 32 clocks");
    waited = 0;
    while (!bus.bvalid && waited < 64) begin
      @(negedge bus.clk);
      #0.2;
      waited++;
    end
    @(negedge bus.clk);
    bus.bready = 0;
    sw.read(`KD_A_IRQ_ENABLE, value);
    if (value != 32'h55) tb_error($sformatf("IRQ_ENABLE reads 0x%0x after the write", value));
    sw.read(`KD_A_COUNTER + 4 * `KD_C_DROP_DISABLE, value);
    if (value != 1) tb_error($sformatf("DROP_DISABLE reads %0d, the REPORT after reset was not taken once", value));
    sw.read(`KD_A_COMMIT_STAT, value);
    if (value != 0) tb_error($sformatf("COMMIT_STATUS 0x%0x after reset", value));
    sw.read(`KD_A_ACTIVE + 4 * `KD_GP_RTT_MAX, value);
    if (value != 12500) tb_error("active RTT_MAX not back to its reset value");
  endtask

  // Snapshots of link 1 are asked for back to back, and rst_n falls for one or two clocks
  // so that a counter update entering a statistics bank is in the first reset clock while a
  // snapshot command taken in the last four clocks is still in flight. Reset is asserted
  // just after the falling edge, so no monitor takes the coming rising edge for a transfer.
  task automatic reset_in_stat_update();
    virtual kd_axil_if bus = env.axil;
    int unsigned length = env.rng.range(1, 2);
    int unsigned since_taken = 100;
    bit address_seen = 0;
    bit data_seen = 0;
    bit hit = 0;

    bus.bready = 1;
    for (int unsigned clock = 0; clock < 400_000 && !hit; clock++) begin
      @(negedge bus.clk);
      if (address_seen) bus.awvalid = 0;
      if (data_seen) bus.wvalid = 0;
      if (since_taken < 100) since_taken++;
      if (address_seen && data_seen) begin
        since_taken = 0;
        address_seen = 0;
        data_seen = 0;
      end else if (!bus.awvalid && !bus.wvalid && !address_seen && !data_seen && since_taken > 6) begin
        bus.awvalid = 1;
        bus.awaddr = `KD_A_STAT_CMD;
        bus.wvalid = 1;
        bus.wdata = 32'd1;
        bus.wstrb = 4'hf;
      end
      #0.1;
      hit = probe_stat_update && since_taken <= 3;
      if (hit) break;
      #0.1;
      if (bus.awvalid && bus.awready) address_seen = 1;
      if (bus.wvalid && bus.wready) data_seen = 1;
    end
    if (!hit) begin
      tb_error("no counter update met a snapshot in flight within 400,000 clocks");
      return;
    end
    tb_info($sformatf("reset for %0d clocks with a counter update and a snapshot in flight", length));
    env.reset_assert_now();
    repeat (length - 1) @(negedge bus.clk);
  endtask

  task automatic body();
    bring_up(4);
    env.clocks(30_000);

    // reset while a GATE is presented and stalled
    sw.stop_isr();
    env.clocks(4);
    for (int tries = 0; tries < 50 && !(env.gate_bus.tvalid && env.sink.stall_left > 8); tries++) begin
      stall_gate(`KD_GATE_STALL_MAX - 16);
      repeat (100) begin
        @(negedge env.tb.clk);
        if (env.gate_bus.tvalid && env.sink.stall_left > 8) break;
      end
      // let the stall end so that tready is never low for longer than allowed
      if (!(env.gate_bus.tvalid && env.sink.stall_left > 8)) begin
        wait (env.sink.stall_left == 0);
        env.clocks(2);
      end
    end
    if (!env.gate_bus.tvalid) tb_error("no GATE presented when reset is asserted");
    env.reset_assert();

    // m_gate_tvalid is sampled just before every rising edge in reset
    repeat (5) begin
      #1.4;
      if (env.gate_bus.tvalid !== 1'b0) tb_error("m_gate_tvalid is high while rst_n is low");
      @(negedge env.tb.clk);
    end
    release_with_access();
    traffic_again();

    // short reset while statistics are in flight
    sw.stop_isr();
    env.clocks(4);
    reset_in_stat_update();
    release_with_access();
    traffic_again();
  endtask
endclass

// REGISTER MAP
class kd_test_regmap extends kd_test_base;
  function new(kd_env env);
    super.new(env);
    use_isr = 0;
    check_counters_at_end = 0;
  endfunction

  task automatic expect_read(bit [11:0] addr, bit [31:0] expected, string name);
    bit [31:0] value;
    sw.read(addr, value);
    if (value != expected) tb_error($sformatf("%s (0x%03x) reads 0x%08x, expected 0x%08x", name, addr, value, expected));
  endtask

  task automatic expect_slverr(bit [11:0] addr);
    bit [31:0] value;
    bit [1:0] resp;
    sw.raw_read(addr, value, resp);
    if (resp != 2 || value != 0) tb_error($sformatf("read 0x%03x: response %0d data 0x%0x, expected SLVERR", addr, resp, value));
    sw.raw_write(addr, 32'hffff_ffff, 4'hf, resp);
    if (resp != 2) tb_error($sformatf("write 0x%03x: response %0d, expected SLVERR", addr, resp));
  endtask

  task automatic expect_cause(int expected, string label);
    int cause;
    bit [31:0] value;
    sw.commit(cause);
    if (cause != expected) tb_error($sformatf("%s: cause %0d, expected %0d", label, cause, expected));
    expect_read(`KD_A_COUNTER + 4 * `KD_C_COMMIT_ERR, model.count[`KD_C_COMMIT_ERR], "COMMIT_ERR counter");
    sw.read(`KD_A_IRQ_STATUS, value);
    if (expected != `KD_CE_NONE && !value[`KD_IRQ_COMMIT_ERR]) tb_error($sformatf("%s: IRQ_STATUS.COMMIT_ERR not set", label));
    sw.write(`KD_A_IRQ_STATUS, value);
  endtask

  // Writes raw staging words, so bits the driver leaves at zero can be set.
  task automatic write_link_words(int index, bit [31:0] words[4]);
    kd_link_entry_t entry;
    for (int i = 0; i < 4; i++) sw.write(`KD_A_LINK_DATA0 + 12'(4 * i), words[i]);
    sw.write(`KD_A_LINK_CMD, 32'(index) | (32'd1 << `KD_CMD_WRITE));
    sw.wait_command(`KD_A_LINK_CMD);
    entry.llid = words[0][14:0];
    entry.onu = words[0][22:16];
    entry.weight = words[0][31:24];
    entry.f = words[1][23:0];
    entry.enable = words[1][31];
    entry.a = words[2][23:0];
    entry.p = words[3][23:0];
    model.link_shadow[index] = entry;
    model.link_dirty[index] = 1;
  endtask

  task automatic write_onu_words(int index, bit [31:0] words[3]);
    for (int i = 0; i < 3; i++) sw.write(`KD_A_ONU_DATA0 + 12'(4 * i), words[i]);
    sw.write(`KD_A_ONU_CMD, 32'(index) | (32'd1 << `KD_CMD_WRITE));
    sw.wait_command(`KD_A_ONU_CMD);
    model.onu_shadow[index] = '{guard: words[0][15:0], report: words[0][31:16], laser_on: words[1][15:0],
                                laser_off: words[1][31:16], sync: words[2][15:0]};
  endtask

  task automatic expect_link(int index, bit active, bit [31:0] expected[4], string label);
    bit [31:0] words[4];
    bit [31:0] status;
    bit [31:0] dynamic;
    sw.read_link(index, active, words, status, dynamic);
    for (int i = 0; i < 4; i++)
      if (words[i] != expected[i])
        tb_error($sformatf("%s: link %0d word %0d reads 0x%08x, expected 0x%08x", label, index, i, words[i],
                           expected[i]));
  endtask

  task automatic expect_onu(int index, bit active, bit [31:0] expected[3], string label);
    bit [31:0] value;
    sw.write(`KD_A_ONU_CMD, 32'(index) | (32'(active) << `KD_CMD_ACTIVE));
    sw.wait_command(`KD_A_ONU_CMD);
    for (int i = 0; i < 3; i++) begin
      sw.read(`KD_A_ONU_DATA0 + 12'(4 * i), value);
      if (value != expected[i])
        tb_error($sformatf("%s: ONU %0d word %0d reads 0x%08x, expected 0x%08x", label, index, i, value,
                           expected[i]));
    end
  endtask

  // Bits 30:10, and bit 7 of ONU_CMD, have no defined value, so they are masked.
  task automatic expect_command(bit [11:0] addr, bit [31:0] command, string when);
    bit [31:0] mask = (addr == `KD_A_ONU_CMD) ? 32'h8000_037f : 32'h8000_03ff;
    string name = (addr == `KD_A_ONU_CMD) ? "ONU_CMD" : "LINK_CMD";
    bit [31:0] value;
    sw.read(addr, value);
    if ((value & mask) != command)
      tb_error($sformatf("%s reads 0x%08x %s, expected 0x%08x under mask 0x%08x", name, value, when, command,
                         mask));
  endtask

  // Every write differs from the command in its low ten bits. IRQ_ENABLE and
  // the shadow DISC_OH get their old values back at the end.
  task automatic disturb_command(bit [11:0] addr, bit [31:0] command);
    bit [11:0] others[4] = '{`KD_A_LINK_DATA2, `KD_A_IRQ_ENABLE, `KD_A_ONU_DATA1,
                             `KD_A_SHADOW + 12'(4 * `KD_GP_DISC_OH)};
    bit [31:0] values[4] = '{32'h5a5a_a1c6, 32'h0000_0235, 32'h3c3c_00d3, 32'h0000_03a7};
    string labels[4] = '{"LINK_DATA2", "IRQ_ENABLE", "ONU_DATA1", "shadow DISC_OH"};
    bit [31:0] old_enable;
    bit [31:0] old_overhead;

    sw.read(`KD_A_IRQ_ENABLE, old_enable);
    sw.read(`KD_A_SHADOW + 12'(4 * `KD_GP_DISC_OH), old_overhead);
    foreach (others[i]) begin
      sw.write(others[i], values[i]);
      expect_command(addr, command, {"after a ", labels[i], " write"});
    end

    sw.write(`KD_A_IRQ_ENABLE, old_enable);
    sw.set_param(`KD_GP_DISC_OH, old_overhead);
    expect_command(addr, command, "after IRQ_ENABLE and DISC_OH are restored");
  endtask

  // REGISTRATION FIFO
  function kd_upstream register_request(bit [47:0] mac, bit [31:0] stamp, bit [31:0] receive);
    kd_upstream item = new();
    item.record = 0;
    item.record[`KD_R_TYPE] = `KD_RT_REG_REQ;
    item.record[`KD_R_MAC] = mac;
    item.record[`KD_R_TSTAMP] = stamp;
    item.record[`KD_R_RXTIME] = receive;
    return item;
  endfunction

  task automatic send_raw(kd_upstream items[$]);
    foreach (items[i]) env.mac.raw.push_back(items[i]);
    while (env.mac.raw.size() > 0) env.clocks(10);
    env.clocks(60);
  endtask

  // Pops every expected entry in order and checks the count before each pop.
  task automatic drain_regfifo(kd_upstream expected[$], string label);
    bit [31:0] value;
    foreach (expected[i]) begin
      bit [127:0] record = expected[i].record;
      bit [31:0] measured = record[`KD_R_RXTIME] - record[`KD_R_TSTAMP];
      bit [15:0] rtt = (measured > 32'hffff) ? 16'hffff : measured[15:0];
      expect_read(`KD_A_REGF_STATUS, 32'(expected.size() - i), $sformatf("%s REGF_STATUS", label));
      expect_read(`KD_A_REGF_DATA0, record[95:64], $sformatf("%s entry %0d REGF_DATA0", label, i));
      expect_read(`KD_A_REGF_DATA1, {rtt, record[111:96]}, $sformatf("%s entry %0d REGF_DATA1", label, i));
      expect_read(`KD_A_REGF_DATA2, record[`KD_R_RXTIME], $sformatf("%s entry %0d REGF_DATA2", label, i));
    end
    expect_read(`KD_A_REGF_STATUS, 0, $sformatf("%s REGF_STATUS when drained", label));
  endtask

  task automatic body();
    bit [31:0] value;
    bit [1:0] resp;
    kd_link_entry_t entry;
    bit [11:0] undefined[$] = '{12'h01c, 12'h028, 12'h02c, 12'h04c, 12'h074, 12'h07c, 12'h098, 12'h09c,
                                12'h0bc, 12'h0e8, 12'h0fc,
                                `KD_A_SHADOW + 12'(4 * `KD_NGP), `KD_A_ACTIVE + 12'(4 * `KD_NGP),
                                `KD_A_COUNTER + 12'(4 * `KD_NCNT), 12'h300, 12'hffc};

    // reset values
    expect_read(`KD_A_ID, `KD_ID_VALUE, "ID");
    expect_read(`KD_A_VERSION, `KD_VERSION_VALUE, "VERSION");
    expect_read(`KD_A_CTRL, 0, "CTRL");
    expect_read(`KD_A_BUILD, (32'(`KD_NLINK) << 16) | (32'(`KD_NONU - 1) << 8), "BUILD");
    expect_read(`KD_A_COMMIT_STAT, 0, "COMMIT_STATUS");
    expect_read(`KD_A_IRQ_STATUS, 0, "IRQ_STATUS");
    expect_read(`KD_A_IRQ_ENABLE, 0, "IRQ_ENABLE");
    for (bit [11:0] a = `KD_A_LINK_CMD; a <= `KD_A_LINK_DYN; a += 4) expect_read(a, 0, "link staging");
    for (bit [11:0] a = `KD_A_ONU_CMD; a <= `KD_A_ONU_DATA2; a += 4) expect_read(a, 0, "ONU staging");
    for (int k = 0; k < 4; k++) expect_read(`KD_A_ONU_BLOCKED0 + 12'(4 * k), 0, "ONU_BLOCKED");
    for (bit [11:0] a = `KD_A_REGF_STATUS; a <= `KD_A_EVT_DATA; a += 4) expect_read(a, 0, "FIFO status");
    for (int i = 0; i < `KD_NGP; i++) begin
      expect_read(`KD_A_SHADOW + 12'(4 * i), gp_reset(i), $sformatf("shadow parameter %0d", i));
      expect_read(`KD_A_ACTIVE + 12'(4 * i), gp_reset(i), $sformatf("active parameter %0d", i));
    end
    for (int i = 0; i < `KD_NCNT; i++) expect_read(`KD_A_COUNTER + 12'(4 * i), 0, $sformatf("counter %0d", i));
    expect_read(`KD_A_STAT_CMD, 0, "STAT_CMD");
    for (int i = 0; i < 6; i++) expect_read(`KD_A_STAT_DATA0 + 12'(4 * i), 0, $sformatf("STAT_DATA%0d", i));
    expect_read(`KD_A_CYCLE_LAST, 0, "CYCLE_LAST");
    expect_read(`KD_A_CYCLE_MIN, 32'hffff_ffff, "CYCLE_MIN");
    expect_read(`KD_A_CYCLE_MAX, 0, "CYCLE_MAX");
    expect_read(`KD_A_CYCLE_COUNT, 0, "CYCLE_COUNT");
    expect_read(`KD_A_UTIL_IVL, 0, "UTIL_INTERVAL");
    expect_read(`KD_A_UTIL_GRANTED, 0, "UTIL_GRANTED");
    expect_read(`KD_A_UTIL_USED, 0, "UTIL_USED");
    expect_read(`KD_A_UTIL_SEQ, 0, "UTIL_SEQ");
    expect_read(`KD_A_FRAME_NUMBER, 0, "FRAME_NUMBER");
    expect_read(`KD_A_FRAME_START, 0, "FRAME_START");
    if (env.tb.irq !== 0) tb_error("irq high after reset");

    // write-only registers read 0
    sw.write(`KD_A_ONU_UNBLOCK, 5);
    expect_read(`KD_A_COMMIT, 0, "COMMIT");
    expect_read(`KD_A_CNT_CLEAR, 0, "CNT_CLEAR");
    expect_read(`KD_A_ONU_UNBLOCK, 0, "ONU_UNBLOCK");

    // undefined addresses
    foreach (undefined[i]) expect_slverr(undefined[i]);

    // read-only and width rules
    sw.raw_write(`KD_A_ID, 32'h1234_5678, 4'hf, resp);
    if (resp != 0) tb_error("write to ID not OKAY");
    expect_read(`KD_A_ID, `KD_ID_VALUE, "ID after write");
    sw.raw_write(`KD_A_ACTIVE + 4 * `KD_GP_GMAX, 5, 4'hf, resp);
    if (resp != 0) tb_error("write to an active parameter not OKAY");
    expect_read(`KD_A_ACTIVE + 4 * `KD_GP_GMAX, 7812, "active GMAX after write");
    sw.raw_write(`KD_A_SHADOW + 4 * `KD_GP_GMAX, 32'hffff_ffff, 4'hf, resp);
    expect_read(`KD_A_SHADOW + 4 * `KD_GP_GMAX, 32'h00ff_ffff, "GMAX above its width");
    sw.raw_write(`KD_A_SHADOW + 4 * `KD_GP_GMAX, 32'h0000_0011, 4'h1, resp);
    expect_read(`KD_A_SHADOW + 4 * `KD_GP_GMAX, 32'h00ff_ff11, "GMAX byte write");
    sw.set_param(`KD_GP_GMAX, 7812);

    // statistics registers
    begin
      bit [11:0] read_only[$] = '{`KD_A_CYCLE_LAST, `KD_A_CYCLE_MIN, `KD_A_CYCLE_MAX, `KD_A_CYCLE_COUNT,
                                  `KD_A_UTIL_GRANTED, `KD_A_UTIL_USED, `KD_A_UTIL_SEQ, `KD_A_FRAME_NUMBER,
                                  `KD_A_FRAME_START};
      bit [31:0] old_value;
      for (int i = 0; i < 6; i++) read_only.push_back(`KD_A_STAT_DATA0 + 12'(4 * i));
      foreach (read_only[i]) begin
        sw.read(read_only[i], old_value);
        sw.raw_write(read_only[i], ~old_value, 4'hf, resp);
        if (resp != 0) tb_error($sformatf("write to read-only 0x%03x: response %0d", read_only[i], resp));
        expect_read(read_only[i], old_value, "read-only statistics register after a write");
      end

      // BUSY is read-only, so writing it starts an ordinary snapshot
      sw.raw_write(`KD_A_STAT_CMD, 32'h8000_01a5, 4'hf, resp);
      if (resp != 0) tb_error($sformatf("STAT_CMD write: response %0d", resp));
      sw.wait_command(`KD_A_STAT_CMD);
      sw.read(`KD_A_STAT_CMD, value);
      if ((value & 32'h8000_01ff) != 32'h0000_01a5) tb_error($sformatf("STAT_CMD reads 0x%08x after 0x800001a5", value));
      for (int i = 0; i < 6; i++)
        expect_read(`KD_A_STAT_DATA0 + 12'(4 * i), 0, $sformatf("STAT_DATA%0d of an idle link", i));

      sw.write(`KD_A_UTIL_IVL, 32'hffff_ffff);
      expect_read(`KD_A_UTIL_IVL, 32'h7fff_ffff, "UTIL_INTERVAL");
      sw.raw_write(`KD_A_UTIL_IVL, 32'h0000_0011, 4'h1, resp);
      expect_read(`KD_A_UTIL_IVL, 32'h7fff_ff11, "UTIL_INTERVAL byte write");
      sw.write(`KD_A_UTIL_IVL, 0);
      expect_read(`KD_A_UTIL_IVL, 0, "UTIL_INTERVAL stopped");
      expect_read(`KD_A_UTIL_SEQ, 0, "UTIL_SEQ before any interval ends");
    end

    // IRQ_STATUS write one to clear, irq pin
    sw.set_param(`KD_GP_MODE, 3);
    expect_cause(`KD_CE_MODE, "MODE");
    sw.set_param(`KD_GP_MODE, 3);
    begin
      int cause;
      sw.commit(cause);
    end
    sw.read(`KD_A_IRQ_STATUS, value);
    if (value != (32'd1 << `KD_IRQ_COMMIT_ERR)) tb_error($sformatf("IRQ_STATUS 0x%02x after a failed commit", value));
    sw.write(`KD_A_IRQ_STATUS, 0);
    expect_read(`KD_A_IRQ_STATUS, 32'd1 << `KD_IRQ_COMMIT_ERR, "IRQ_STATUS after writing 0");
    if (env.tb.irq !== 0) tb_error("irq high with IRQ_ENABLE 0");
    sw.write(`KD_A_IRQ_ENABLE, 32'd1 << `KD_IRQ_COMMIT_ERR);
    env.clocks(2);
    if (env.tb.irq !== 1) tb_error("irq low with an enabled cause");
    sw.write(`KD_A_IRQ_STATUS, 32'd1 << `KD_IRQ_COMMIT_ERR);
    env.clocks(2);
    if (env.tb.irq !== 0) tb_error("irq high after clearing the cause");
    expect_read(`KD_A_IRQ_STATUS, 0, "IRQ_STATUS after clearing");
    sw.set_param(`KD_GP_MODE, 0);

    // commit causes, each with every earlier check passing
    sw.set_param(`KD_GP_RTT_MIN, 200);
    sw.set_param(`KD_GP_RTT_MAX, 100);
    expect_cause(`KD_CE_RTT_RANGE, "RTT_RANGE");
    sw.set_param(`KD_GP_RTT_MIN, 0);
    sw.set_param(`KD_GP_RTT_MAX, 12500);

    sw.set_param(`KD_GP_GMAX, 125001);
    expect_cause(`KD_CE_GMAX, "GMAX");
    sw.set_param(`KD_GP_GMAX, 7812);

    sw.set_param(`KD_GP_GATE_LEAD, 100);
    sw.set_param(`KD_GP_MAC_MARGIN, 93);
    expect_cause(`KD_CE_MARGIN, "MARGIN");
    sw.set_param(`KD_GP_MAC_MARGIN, 92);
    sw.set_param(`KD_GP_LOOKAHEAD, 262144);

    for (int o = 0; o < 16; o++) sw.write_onu(o, onu_params);
    entry = link_entry(0, 0);
    entry.weight = 0;
    sw.write_link(0, entry);
    expect_cause(`KD_CE_WEIGHT, "WEIGHT");
    sw.write_link(0, link_entry(0, 0));

    sw.set_param(`KD_GP_MODE, `KD_MODE_TIERED);
    entry = link_entry(0, 0);
    entry.f = 100;
    entry.a = 100;
    entry.p = 150;
    sw.write_link(0, entry);
    expect_cause(`KD_CE_FA_PEAK, "FA_PEAK");
    sw.set_param(`KD_GP_MODE, `KD_MODE_LIMITED);
    sw.write_link(0, link_entry(0, 0, 0));

    sw.set_param(`KD_GP_MIN_GRANT, 70000);
    sw.write_link(1, link_entry(1, 1));
    sw.write_link(2, link_entry(2, 2));
    sw.set_param(`KD_GP_GMAX, 1000);
    expect_cause(`KD_CE_BASE_SUM, "BASE_SUM");
    sw.set_param(`KD_GP_MIN_GRANT, 0);
    sw.set_param(`KD_GP_GMAX, 7812);

    sw.set_param(`KD_GP_BUDGET, 31248);
    for (int i = 0; i < 16; i++) sw.write_link(i, link_entry(i, i));
    expect_cause(`KD_CE_LIMITED_SUM, "LIMITED_SUM");
    sw.set_param(`KD_GP_BUDGET, 125000);

    sw.set_param(`KD_GP_LOOKAHEAD, 1000);
    expect_cause(`KD_CE_LOOKAHEAD, "LOOKAHEAD");
    sw.set_param(`KD_GP_LOOKAHEAD, 262144);

    // failed commits leave the active set alone
    expect_read(`KD_A_ACTIVE + 4 * `KD_GP_GATE_LEAD, 256, "active GATE_LEAD after failures");
    expect_read(`KD_A_COMMIT_STAT, {16'd0, 8'd0, 4'(`KD_CE_LOOKAHEAD), 4'b0100}, "COMMIT_STATUS after failure");

    // a good commit
    for (int i = 0; i < 16; i++) sw.write_link(i, link_entry(i, i, 0));
    expect_cause(`KD_CE_NONE, "good commit");
    expect_read(`KD_A_ACTIVE + 4 * `KD_GP_GATE_LEAD, 100, "active GATE_LEAD after commit");
    sw.read(`KD_A_COMMIT_STAT, value);
    if (value[2] || value[15:8] != 1) tb_error($sformatf("COMMIT_STATUS 0x%0x after a good commit", value));
    expect_read(`KD_A_COUNTER + 4 * `KD_C_COMMIT, 1, "COMMITS");

    // table read-back
    entry = link_entry(9, 4);
    entry.f = 24'h12_3456;
    entry.p = 24'h65_4321;
    sw.write_link(9, entry);
    begin
      bit [31:0] words[4];
      bit [31:0] status;
      bit [31:0] dynamic;
      sw.read_link(9, 0, words, status, dynamic);
      if (words[0] != {8'd1, 1'b0, 7'd4, 1'b0, 15'h109} || words[1] != {1'b1, 7'd0, 24'h12_3456} ||
          words[2][23:0] != 0 || words[3][23:0] != 24'h65_4321)
        tb_error("shadow link entry read-back differs");
      if (!status[6]) tb_error("link entry not dirty after a write");
    end
    sw.write_link(9, link_entry(9, 4, 0));

    // active copy against shadow copy
    begin
      bit [31:0] link_old[4] = '{{8'd7, 1'b0, 7'd40, 1'b0, 15'h1234}, {1'b0, 7'd0, 24'h0a_0b0c},
                                 {8'h24, 24'h11_1213}, {8'h92, 24'h21_2223}};
      bit [31:0] link_new[4] = '{{8'd11, 1'b0, 7'd41, 1'b0, 15'h2345}, {1'b0, 7'd0, 24'h31_3233},
                                 {8'h17, 24'h41_4243}, {8'h45, 24'h51_5253}};
      bit [31:0] link_written[4];
      bit [31:0] onu_old[3] = '{32'h0102_0304, 32'h0506_0708, 32'h0000_090a};
      bit [31:0] onu_new[3] = '{32'h1112_1314, 32'h1516_1718, 32'h0000_191a};
      bit [31:0] onu_written[3];
      bit [31:0] link_read = 32'd9 | (32'd1 << `KD_CMD_ACTIVE);
      bit [31:0] link_write = 32'd20 | (32'd1 << `KD_CMD_WRITE);
      bit [31:0] onu_read = 32'd3 | (32'd1 << `KD_CMD_ACTIVE);
      bit [31:0] onu_write = 32'd40 | (32'd1 << `KD_CMD_WRITE);

      // Words 2 and 3 carry the true reciprocal of the weight in bits 31:24,
      // so the read-back holds whether the hardware stores or derives them.
      write_link_words(20, link_old);
      write_onu_words(40, onu_old);
      expect_cause(`KD_CE_NONE, "table commit");
      expect_link(20, 1, link_old, "active link after commit");
      expect_link(20, 0, link_old, "clean link without bit 8");
      expect_onu(40, 1, onu_old, "active ONU after commit");
      expect_onu(40, 0, onu_old, "clean ONU without bit 8");

      // reserved bits set on the uncommitted write
      link_written = link_new;
      link_written[0] |= 32'h0080_8000;
      link_written[1] |= 32'h7f00_0000;
      onu_written = onu_new;
      onu_written[2] |= 32'hffff_0000;
      write_link_words(20, link_written);
      write_onu_words(40, onu_written);
      expect_link(20, 1, link_old, "active link before commit");
      expect_link(20, 0, link_new, "shadow link before commit");
      expect_onu(40, 1, onu_old, "active ONU before commit");
      expect_onu(40, 0, onu_new, "shadow ONU before commit");

      expect_cause(`KD_CE_NONE, "second table commit");
      expect_link(20, 1, link_new, "active link after second commit");
      expect_link(20, 0, link_new, "shadow link after second commit");
      expect_onu(40, 1, onu_new, "active ONU after second commit");
      expect_onu(40, 0, onu_new, "shadow ONU after second commit");

      // command read-back
      sw.write(`KD_A_LINK_CMD, link_read);
      sw.wait_command(`KD_A_LINK_CMD);
      expect_command(`KD_A_LINK_CMD, link_read, "once the read is done");
      disturb_command(`KD_A_LINK_CMD, link_read);
      write_link_words(20, link_new);
      expect_command(`KD_A_LINK_CMD, link_write, "once the write is done");
      disturb_command(`KD_A_LINK_CMD, link_write);

      sw.write(`KD_A_ONU_CMD, onu_read);
      sw.wait_command(`KD_A_ONU_CMD);
      expect_command(`KD_A_ONU_CMD, onu_read, "once the read is done");
      disturb_command(`KD_A_ONU_CMD, onu_read);
      write_onu_words(40, onu_new);
      expect_command(`KD_A_ONU_CMD, onu_write, "once the write is done");
      disturb_command(`KD_A_ONU_CMD, onu_write);
    end

    // counters clear
    begin
      kd_upstream item = new();
      item.record = 0;
      env.mac.raw.push_back(item);
      env.clocks(40);
    end
    expect_read(`KD_A_COUNTER + 4 * `KD_C_DROP_MALF, 1, "DROP_MALF");
    sw.write(`KD_A_CNT_CLEAR, 1);
    for (int i = 0; i < `KD_NCNT; i++) expect_read(`KD_A_COUNTER + 12'(4 * i), 0, $sformatf("counter %0d after clear", i));

    // registration FIFO in order
    begin
      kd_rand rng = rand_stream(test_seed, 77);
      kd_upstream batch[$];
      kd_upstream expected[$];
      kd_upstream report = new();
      int requests;

      report.record = 0;
      report.record[`KD_R_TYPE] = `KD_RT_REPORT;
      report.record[`KD_R_LINK] = 3;
      report.record[`KD_R_LLID] = 15'h103;
      report.record[`KD_R_QBYTES] = 32'hdead_beef;
      report.record[`KD_R_TSTAMP] = 32'h100;
      report.record[`KD_R_RXTIME] = 32'h200;

      sw.write(`KD_A_IRQ_STATUS, 32'hff);
      expect_read(`KD_A_IRQ_STATUS, 0, "IRQ_STATUS before registrations");
      expected = '{register_request(48'h0011_2233_4455, 32'h0000_1000, 32'h0000_1234),
                   register_request(48'hfedc_ba98_7654, 32'hffff_ff00, 32'h0000_0100),
                   register_request(48'h8000_0000_0001, 32'h0001_0000, 32'h0001_ffff),
                   register_request(48'h0123_4567_89ab, 32'h0000_0000, 32'h0001_0000),
                   register_request(48'h7fff_ffff_fffe, 32'h1234_5678, 32'h5abc_def0)};
      batch = expected;
      batch.insert(1, report);
      send_raw(batch);
      requests = expected.size();
      expect_read(`KD_A_COUNTER + 4 * `KD_C_REG_REQ, requests, "REG_REQ");
      expect_read(`KD_A_IRQ_STATUS, 32'd1 << `KD_IRQ_REGFIFO, "IRQ_STATUS after registrations");
      drain_regfifo(expected, "registrations");

      // REPORT alone
      sw.write(`KD_A_IRQ_STATUS, 32'hff);
      send_raw('{report});
      expect_read(`KD_A_REGF_STATUS, 0, "REGF_STATUS after a REPORT");
      expect_read(`KD_A_IRQ_STATUS, 0, "IRQ_STATUS after a REPORT");
      expect_read(`KD_A_COUNTER + 4 * `KD_C_REG_REQ, requests, "REG_REQ after a REPORT");

      // a receive time before the timestamp is malformed
      send_raw('{register_request(48'h0000_0000_0bad, 32'h0000_2000, 32'h0000_1000)});
      requests++;
      expect_read(`KD_A_REGF_STATUS, 0, "REGF_STATUS after a negative round-trip time");
      expect_read(`KD_A_COUNTER + 4 * `KD_C_REG_REQ, requests, "REG_REQ after a negative round-trip time");
      expect_read(`KD_A_COUNTER + 4 * `KD_C_DROP_MALF, 1, "DROP_MALF after a negative round-trip time");

      // overflow keeps the oldest entries
      expected.delete();
      for (int i = 0; i < `KD_REGF_DEPTH + 2; i++) begin
        bit [31:0] stamp = rng.next();
        bit [31:0] receive = stamp + rng.range(0, 32'h1_8000);
        expected.push_back(register_request({16'(16'ha000 + i), rng.next()}, stamp, receive));
      end
      send_raw(expected);
      requests += expected.size();
      expect_read(`KD_A_COUNTER + 4 * `KD_C_REG_REQ, requests, "REG_REQ after overflow");
      expect_read(`KD_A_COUNTER + 4 * `KD_C_REGF_OVF, 2, "REGF_OVF");
      expect_read(`KD_A_IRQ_STATUS, (32'd1 << `KD_IRQ_REGFIFO) | (32'd1 << `KD_IRQ_OVERFLOW),
                  "IRQ_STATUS after overflow");
      expected = expected[0:`KD_REGF_DEPTH-1];
      drain_regfifo(expected, "overflow");
    end
  endtask
endclass

// REFERENCE MODEL SELF-CHECK
// Runs the model on hand-worked cases, without the block.
class kd_test_model_check extends kd_test_base;
  function new(kd_env env);
    super.new(env);
    use_isr = 0;
    check_counters_at_end = 0;
  endfunction

  task automatic body();
    kd_ref_model m = new();
    kd_window w;
    string error;

    // validation
    for (int i = 0; i < 16; i++) begin
      m.link_shadow[i] = link_entry(i, i);
      m.onu_shadow[i] = onu_params;
    end
    m.gp_shadow[`KD_GP_BUDGET] = 31248;
    if (m.validate() != `KD_CE_LIMITED_SUM) tb_error("model: LIMITED_SUM not found");
    m.gp_shadow[`KD_GP_BUDGET] = 125000;
    if (m.validate() != `KD_CE_NONE) tb_error($sformatf("model: default set rejected (%0d)", m.validate()));
    m.gp_shadow[`KD_GP_LOOKAHEAD] = 125000 + 16 * 112 + 256 + 12500 - 1;
    if (m.validate() != `KD_CE_LOOKAHEAD) tb_error("model: LOOKAHEAD bound off by one");
    m.gp_shadow[`KD_GP_LOOKAHEAD] += 1;
    if (m.validate() != `KD_CE_NONE) tb_error("model: LOOKAHEAD bound too strict");
    m.apply_commit(0);
    for (int i = 0; i < 16; i++) begin
      m.state[i] = `KD_ST_ACTIVE;
      m.rtt[i] = 1000;
    end

    // limited allocation: min(R, Gmax), one cycle per pass
    void'(m.accept(0, `KD_KIND_REPORT, 0, 1));
    if (m.inflight[0].grant != 0) tb_error("model: zero demand granted");
    m.demand[1] = 9000;
    void'(m.accept(1, `KD_KIND_REPORT, 0, 1));
    if (m.inflight[1].grant != 7812) tb_error("model: grant not capped at GMAX");
    m.demand[0] = 100;
    void'(m.accept(0, `KD_KIND_REPORT, 0, 1));
    if (m.cycle != 1 || !m.inflight[0].new_cycle || m.inflight[0].grant != 100)
      tb_error("model: second request of link 0 does not open cycle 1");

    // weighted level: three links, X = 90, demands 10, 100, 100, weights 1, 1, 2
    m.gp_active[`KD_GP_MODE] = `KD_MODE_WEIGHTED;
    m.gp_active[`KD_GP_BUDGET] = 90;
    for (int i = 3; i < 16; i++) m.state[i] = `KD_ST_FREE;
    m.demand[0] = 10;
    m.demand[1] = 100;
    m.demand[2] = 100;
    m.link_active[2].weight = 2;
    if (m.water_level(90) != (32'd80 << 16) / 3)
      tb_error($sformatf("model: level %0d, expected %0d", m.water_level(90), (32'd80 << 16) / 3));

    // timeline: a start set by SEI is exact, one set by t + RTT is bounded
    m.sei = 5000;
    w = new();
    w.kind = `KD_GT_GATE;
    w.onu = 4;
    w.rtt = 1000;
    w.grant = 10;
    w.now_low = 100;
    w.now_high = 200;
    w.s = 5000;
    w.length = 16 + 16 + 10 + 32;
    w.e = w.s + w.length;
    error = m.place(w);
    if (error != "") tb_error({"model: SEI start rejected: ", error});
    w.s = m.sei + 1;
    w.e = w.s + w.length;
    error = m.place(w);
    if (error == "") tb_error("model: start one past SEI accepted");
    m.sei = 0;
    w.onu = 5;
    w.s = 150 + 256 + 1000;
    w.e = w.s + w.length;
    error = m.place(w);
    if (error != "") tb_error({"model: start by now + RTT rejected: ", error});
    m.sei = 0;
    w.onu = 6;
    w.s = 300 + 256 + 1000;
    w.e = w.s + w.length;
    error = m.place(w);
    if (error == "") tb_error("model: start outside the placement interval accepted");
  endtask
endclass

// SEI BEHIND NOW + RTT
// Links 0 and 1 sit at a long RTT with empty queues, so t + RTT sets their
// starts. Links 2 and 3 send bursts now and then, which put SEI ahead again.
class kd_test_sei_behind extends kd_test_base;
  function new(kd_env env);
    super.new(env);
  endfunction

  task automatic body();
    kd_scoreboard sb = env.scoreboard;
    int unsigned sei_before;
    set_timing(100, 5500, 64, 32);
    setup_links(4, 1, 5000, 5400, KD_SRC_SILENT);
    env.onus[2].rtt = 200;
    env.onus[2].rtt_nominal = 200;
    env.onus[3].rtt = 300;
    env.onus[3].rtt_nominal = 300;
    env.onus[2].sources[2].mode = KD_SRC_ON_OFF;
    env.onus[3].sources[3].mode = KD_SRC_ON_OFF;
    model.place_slack = 0;
    enable();
    commit_ok();
    wait_active(4, 1_500_000);
    sei_before = sb.sei_starts;
    env.clocks(120_000);
    tb_info($sformatf("%0d windows, %0d set by SEI", sb.windows_checked, sb.sei_starts));
    if (sb.gates_per_link[0] < 3 || sb.gates_per_link[1] < 3) tb_error("long-RTT links granted too rarely");
    if (sb.windows_checked - sb.sei_starts < 6) tb_error("too few starts set by now + RTT");
    if (sb.sei_starts == sei_before) tb_error("no start set by SEI");
  endtask
endclass

// LOCAL TIME WRAP
class kd_test_wrap_in_grant extends kd_test_base;
  function new(kd_env env);
    super.new(env);
  endfunction

  task automatic body();
    kd_scoreboard sb = env.scoreboard;
    int unsigned from[4];
    time_load(32'hffff_ffff - 12_000);
    set_timing(100, 1000, 128, 64);
    sw.set_param(`KD_GP_GMAX, 3000);
    setup_links(4, 1, 200, 900, KD_SRC_BACKLOG);
    enable();
    commit_ok();
    wait_active(4, 500_000);
    while (tdiff(env.tb.now, 32'd0) < 0 && !test_done) env.clocks(1000);
    for (int i = 0; i < 4; i++) from[i] = sb.gates_per_link[i];

    // Links ranged late see only one or two cycles before the wrap, so the
    // grants are counted after it. One cycle is about 4 x 3112 TQ.
    while (tdiff(env.tb.now, 32'd40_000) < 0 && !test_done) env.clocks(1000);
    tb_info($sformatf("now %0d, %0d windows, %0d span the wrap", env.tb.now, sb.windows_checked, sb.wrapped_windows));
    if (sb.wrapped_windows == 0) tb_error("no window spans the wrap of now");
    for (int i = 0; i < 4; i++)
      if (sb.gates_per_link[i] - from[i] < 2)
        tb_error($sformatf("link %0d granted %0d times after the wrap", i, sb.gates_per_link[i] - from[i]));
  endtask
endclass

// EVERY LINK REPORTS ZERO
class kd_test_all_zero extends kd_test_base;
  function new(kd_env env);
    super.new(env);
  endfunction

  task automatic body();
    kd_scoreboard sb = env.scoreboard;
    int unsigned window = onu_params.laser_on + onu_params.sync + onu_params.report;
    int unsigned cycle_tq = 8 * (window + onu_params.laser_off + onu_params.guard);
    int unsigned from;
    bit [31:0] last_start;
    int unsigned period_checked = 0;
    set_timing(100, 400, 128, 64);
    setup_links(8, 1, 150, 350, KD_SRC_SILENT);
    enable();
    commit_ok();
    wait_active(8, 2_000_000);
    env.clocks(10_000);
    from = sb.gates_per_link[0];
    last_start = model.window_s[0];
    while (sb.gates_per_link[0] - from < 10 && !test_done) begin
      int unsigned seen = sb.gates_per_link[0];
      env.clocks(10);
      if (sb.gates_per_link[0] != seen) begin
        if (model.window_s[0] - last_start != cycle_tq)
          tb_error($sformatf("link 0 windows %0d TQ apart, expected N(r + g) = %0d", model.window_s[0] - last_start, cycle_tq));
        last_start = model.window_s[0];
        period_checked++;
        if (model.window_e[0] - model.window_s[0] != window)
          tb_error($sformatf("zero grant window of %0d TQ", model.window_e[0] - model.window_s[0]));
      end
    end
    if (period_checked < 10) tb_error("too few cycles measured");
    for (int i = 0; i < 8; i++) if (sb.gates_per_link[i] < 10) tb_error($sformatf("link %0d skipped", i));
  endtask
endclass

// RTT DRIFT AFTER A GRANT
class kd_test_drift_after_grant extends kd_test_base;
  function new(kd_env env);
    super.new(env);
  endfunction

  task automatic body();
    bit [31:0] value;
    longint unsigned waited;
    set_timing(200, 700, 128, 64);
    sw.set_param(`KD_GP_GMAX, 1000);
    setup_links(6, 1, 300, 600, KD_SRC_ON_OFF);
    enable();
    commit_ok();
    wait_active(6, 3_000_000);
    env.clocks(5_000);

    // within the limit: the window out keeps its place, the next uses the new RTT
    wait_gates(2, 1, 200_000);
    env.onus[2].rtt += 12;
    env.onus[2].rtt_nominal = env.onus[2].rtt;
    wait_gates(2, 3, 400_000);
    if (model.rtt[2] != env.onus[2].rtt) tb_error($sformatf("model RTT %0d, ONU RTT %0d", model.rtt[2], env.onus[2].rtt));
    if (model.state[2] != `KD_ST_ACTIVE) tb_error("link 2 left ACTIVE on a drift within the limit");

    // past the limit: quarantine
    // The window already out was answered at the old RTT, so the drift shows
    // in the REPORT of the next one.
    wait_gates(5, 1, 400_000);
    env.onus[5].rtt += 20;
    env.onus[5].rtt_nominal = env.onus[5].rtt;
    wait_gates(5, 1, 400_000);
    waited = 0;
    while (model.awaiting[5] && waited < 400_000) begin
      env.clocks(50);
      waited += 50;
    end
    env.clocks(200);
    read_counter(`KD_C_DROP_DRIFT, value);
    if (value != 1) tb_error($sformatf("DROP_DRIFT reads %0d", value));

    // the quarantined link is reranged and comes back with the new RTT
    waited = 0;
    while (model.state[5] != `KD_ST_ACTIVE && waited < 400_000) begin
      env.clocks(50);
      waited += 50;
    end
    if (model.state[5] != `KD_ST_ACTIVE) tb_error("link 5 not reranged after its quarantine");
    if (model.rtt[5] != env.onus[5].rtt) tb_error($sformatf("link 5 reranged to RTT %0d, ONU RTT %0d", model.rtt[5], env.onus[5].rtt));
    read_counter(`KD_C_RANGE_OK, value);
    if (value != 7) tb_error($sformatf("RANGE_OK reads %0d after the reranging, expected 7", value));
    begin
      bit [31:0] words[4];
      bit [31:0] status;
      bit [31:0] dynamic;
      sw.read_link(5, 1, words, status, dynamic);
      if (status[2:0] != `KD_ST_ACTIVE) tb_error($sformatf("LINK_STATUS of link 5 shows state %0d", status[2:0]));
      if (status[31:16] != env.onus[5].rtt) tb_error($sformatf("LINK_STATUS of link 5 shows RTT %0d", status[31:16]));
    end
    wait_gates(5, 2, 400_000);
    env.clocks(10_000);
  endtask
endclass

// LINK REMOVED WHILE ITS GATE WAITS IN THE QUEUE
// REPORTs are held at the MAC while the commit becomes pending. Link 7 then
// reports without opening a cycle, m_gate stalls, and link 0 opens the cycle
// that lands the commit with link 7's GATE still in the queue.
class kd_test_remove_in_gq extends kd_test_base;
  function new(kd_env env);
    super.new(env);
    onu_params = '{guard: 2, report: 4, laser_on: 4, laser_off: 2, sync: 4};
  endfunction

  task automatic body();
    int links[$];
    int opener;
    kd_link_entry_t entry = link_entry(7, 7, 0);
    bit [31:0] value;
    sw.set_param(`KD_GP_GMAX, 60);
    set_timing(40, 200, 64, 32);
    setup_links(8, 1, 60, 60, KD_SRC_BACKLOG);
    enable();
    commit_ok();
    wait_active(8, 1_000_000);
    env.clocks(5_000);

    // hold with link 7 unserved and another link served
    for (int tries = 0; ; tries++) begin
      if (tries > 4000) begin
        tb_error("hold point never reached");
        return;
      end
      env.clocks(1);
      env.mac.hold = 1;
      opener = -1;
      for (int i = 0; i < 7; i++) if (model.served[i]) opener = i;
      if (opener >= 0 && !model.served[7] && model.inflight[7] == null) break;
      env.mac.hold = 0;
      env.clocks(37);
    end
    links = '{opener, 7};
    sw.write_link(7, entry);
    pend_commit();
    wait_queued(links);
    release_report(7);
    wait_busy(7, 200);
    stall_gate(`KD_GATE_STALL_MAX);
    env.clocks(40);
    release_report(opener);
    wait (commit_done);
    env.mac.hold = 0;
    wait_gates(7, 1, 2000);
    env.clocks(5_000);
    if (model.state[7] != `KD_ST_FREE) tb_error($sformatf("link 7 in state %0d after its REPORT", model.state[7]));
    if (env.scoreboard.deregisters != 1) tb_error($sformatf("%0d DEREGISTER records", env.scoreboard.deregisters));
    read_counter(`KD_C_DRAIN_DONE, value);
    if (value != 1) tb_error($sformatf("DRAIN_DONE reads %0d", value));

    // add it again through ranging
    sw.write_link(7, link_entry(7, 7));
    commit_ok();
    wait_active(8, 1_000_000);
    wait_gates(7, 3, 200_000);
  endtask
endclass

// LINK REMOVED WITH ITS RE-POLL OR REPORT AT THE COMMIT POINT
class kd_test_remove_pending extends kd_test_base;
  function new(kd_env env);
    super.new(env);
    onu_params = '{guard: 1, report: 2, laser_on: 0, laser_off: 0, sync: 0};
    irq_allowed[`KD_IRQ_DEADLINE] = 1;
  endfunction

  task automatic remove(int link);
    sw.write_link(link, link_entry(link, link, 0));
    pend_commit();
  endtask

  task automatic body();
    int three[$] = '{3};
    int pair[$] = '{6, 7};
    bit [31:0] value;
    set_timing(40, 400, 16, 4);
    setup_links(8, 1, 200, 200, KD_SRC_SILENT);
    foreach (env.onus[i]) if (env.onus[i] != null) env.onus[i].late_ok = 1;
    enable();
    commit_ok();
    wait_active(8, 1_000_000);
    env.clocks(5_000);

    // link 3's REPORT is the held request that lands the commit
    for (int tries = 0; ; tries++) begin
      if (tries > 4000) begin
        tb_error("hold point never reached");
        return;
      end
      wait_busy(3);
      env.mac.hold = 1;
      if (model.served[3]) break;
      env.mac.hold = 0;
      env.clocks(17);
    end
    remove(3);
    wait_queued(three);
    release_report(3);
    wait (commit_done);
    env.mac.hold = 0;
    env.clocks(10_000);
    if (model.state[3] != `KD_ST_FREE) tb_error($sformatf("link 3 in state %0d after the commit", model.state[3]));

    // link 7's GATE is cancelled behind link 6's stalled GATE, and its CANCEL
    // re-poll opens the cycle that lands the commit
    for (int tries = 0; ; tries++) begin
      if (tries > 4000) begin
        tb_error("hold point never reached");
        return;
      end
      env.clocks(1);
      env.mac.hold = 1;
      if (!model.served[6] && !model.served[7] && model.inflight[6] == null && model.inflight[7] == null &&
          model.awaiting[6] && model.awaiting[7])
        break;
      env.mac.hold = 0;
      env.clocks(17);
    end
    remove(7);
    wait_queued(pair);
    wait_arrived(pair);
    release_report(6);
    wait_busy(6, 200);
    stall_when_presented(6);
    env.clocks(20);
    if (commit_done) tb_error("commit landed at the REPORT of link 6, which opens no cycle");
    release_report(7);
    wait (commit_done);
    check_stall_done();
    wait (env.sink.stall_left == 0);
    env.mac.hold = 0;
    env.clocks(10_000);
    if (model.state[7] != `KD_ST_FREE) tb_error($sformatf("link 7 in state %0d after the commit", model.state[7]));
    read_counter(`KD_C_GATE_CANCEL, value);
    if (value != 1) tb_error($sformatf("GATE_CANCEL reads %0d, expected the one of link 7", value));
    if (env.scoreboard.deregisters != 2) tb_error($sformatf("%0d DEREGISTER records", env.scoreboard.deregisters));
  endtask
endclass

// BUNDLED LINKS IN STEADY TRAFFIC
class kd_test_bundle extends kd_test_base;
  function new(kd_env env);
    super.new(env);
  endfunction

  task automatic body();
    set_timing(100, 600, 128, 64);
    sw.set_param(`KD_GP_GMAX, 200);
    setup_links(8, 2, 200, 500, KD_SRC_BACKLOG);
    env.onus[1].sources[2].mode = KD_SRC_ON_OFF;
    env.onus[1].sources[3].mode = KD_SRC_ON_OFF;
    enable();
    commit_ok();
    wait_active(8, 2_000_000);
    env.clocks(80_000);
    tb_info($sformatf("%0d windows, %0d followers", env.scoreboard.windows_checked, env.scoreboard.followers));
    if (env.scoreboard.followers < 15) tb_error("too few bundle followers");
  endtask
endclass

// A STALL CANCELS A BUNDLE
// Link 4's GATE is presented and stalled, and the bundle of links 0 and 1
// behind it passes its deadline. Both leave together or not at all. ONU 2
// sits at a shorter RTT so that link 4's window ends before the bundle can
// start, which keeps the leader's deadline at t - MAC_MARGIN and inside the
// stall.
class kd_test_bundle_cancel extends kd_test_base;
  function new(kd_env env);
    super.new(env);
    onu_params = '{guard: 4, report: 4, laser_on: 8, laser_off: 4, sync: 8};
    irq_allowed[`KD_IRQ_DEADLINE] = 1;
  endfunction

  task automatic body();
    int three[$] = '{4, 0, 1};
    int unsigned serial0;
    int unsigned serial1;
    bit [31:0] value;
    set_timing(40, 400, 20, 4);
    setup_links(6, 2, 200, 200, KD_SRC_SILENT);
    env.onus[2].rtt = 100;
    env.onus[2].rtt_nominal = 100;
    foreach (env.onus[i]) if (env.onus[i] != null) env.onus[i].late_ok = 1;
    enable();
    commit_ok();
    wait_active(6, 1_000_000);
    env.clocks(20_000);

    for (int tries = 0; ; tries++) begin
      if (tries > 4000) begin
        tb_error("hold point never reached");
        return;
      end
      env.clocks(1);
      env.mac.hold = 1;
      if (model.awaiting[0] && model.awaiting[1] && model.awaiting[4]) break;
      env.mac.hold = 0;
      env.clocks(13);
    end
    wait_queued(three);
    wait_arrived(three);
    serial0 = model.serial[0];
    serial1 = model.serial[1];
    release_report(4);
    wait_busy(4, 200);
    stall_when_presented(4);
    env.clocks(8);
    release_report(0);
    release_report(1);
    env.clocks(400);
    check_stall_done();
    env.mac.hold = 0;
    wait_gates(0, 2, 100_000);
    wait_gates(1, 2, 100_000);
    read_counter(`KD_C_GATE_CANCEL, value);
    if (value != 2) tb_error($sformatf("GATE_CANCEL reads %0d, expected leader and follower", value));
    if (model.serial[0] < serial0 + 3 || model.serial[1] < serial1 + 3)
      tb_error("cancelled links were not granted again");
    env.clocks(5_000);
  endtask
endclass

// FOLLOWER BEHIND A PRESENTED LEADER
// The leader's GATE is presented and stalled past its deadline before the
// follower is placed. The follower takes its own deadline and is sent once.
class kd_test_follower_deadline extends kd_test_base;
  function new(kd_env env);
    super.new(env);
    onu_params = '{guard: 4, report: 4, laser_on: 8, laser_off: 4, sync: 8};
  endfunction

  task automatic body();
    int pair[$] = '{0, 1};
    bit [31:0] value;
    int unsigned followers;
    int unsigned serial1;
    set_timing(40, 400, 12, 4);
    setup_links(4, 2, 200, 200, KD_SRC_SILENT);
    foreach (env.onus[i]) if (env.onus[i] != null) env.onus[i].late_ok = 1;
    enable();
    commit_ok();
    wait_active(4, 1_000_000);
    env.clocks(20_000);

    for (int tries = 0; ; tries++) begin
      if (tries > 4000) begin
        tb_error("hold point never reached");
        return;
      end
      env.clocks(1);
      env.mac.hold = 1;
      if (model.awaiting[0] && model.awaiting[1]) break;
      env.mac.hold = 0;
      env.clocks(13);
    end
    wait_queued(pair);
    serial1 = model.serial[1];
    release_report(0);
    wait_busy(0, 200);
    stall_gate(`KD_GATE_STALL_MAX);
    env.clocks(80);
    followers = env.scoreboard.followers;
    release_report(1);
    wait_gates(1, 1, 2000);
    if (model.serial[1] != serial1 + 1) tb_error($sformatf("follower sent with serial %0d, expected %0d", model.serial[1], serial1 + 1));
    env.mac.hold = 0;
    env.clocks(3000);
    if (env.scoreboard.followers == followers) tb_error("link 1 not placed as a follower");
    read_counter(`KD_C_GATE_CANCEL, value);
    if (value != 0) tb_error($sformatf("GATE_CANCEL reads %0d", value));
    env.clocks(5_000);
  endtask
endclass

// m_gate STALL ACROSS THE HEAD'S DEADLINE
class kd_test_gate_stall extends kd_test_base;
  function new(kd_env env);
    super.new(env);
    onu_params = '{guard: 1, report: 2, laser_on: 0, laser_off: 0, sync: 0};
    irq_allowed[`KD_IRQ_DEADLINE] = 1;
  endfunction

  task automatic body();
    int three[$] = '{1, 2, 3};
    int unsigned serial[4];
    bit [31:0] value;
    set_timing(40, 400, 12, 4);
    setup_links(4, 1, 200, 200, KD_SRC_SILENT);
    foreach (env.onus[i]) if (env.onus[i] != null) env.onus[i].late_ok = 1;
    enable();
    commit_ok();
    wait_active(4, 1_000_000);
    env.clocks(10_000);
    read_counter(`KD_C_GATE_CANCEL, value);
    if (value != 0) tb_error($sformatf("%0d GATEs cancelled with m_gate ready and GATE_LEAD = MAC_MARGIN + 8", value));

    for (int tries = 0; ; tries++) begin
      if (tries > 4000) begin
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
    for (int i = 1; i < 4; i++) serial[i] = model.serial[i];
    release_report(1);
    wait_busy(1, 200);
    stall_when_presented(1);
    env.clocks(20);
    release_report(2);
    env.clocks(20);
    release_report(3);
    env.clocks(400);
    check_stall_done();
    env.mac.hold = 0;
    wait_gates(2, 1, 100_000);
    wait_gates(3, 1, 100_000);
    env.clocks(2000);
    if (model.serial[1] == serial[1]) tb_error("presented GATE of link 1 did not leave");
    if (env.scoreboard.bad_gates != 0) tb_error("a GATE left without its request");
    for (int i = 2; i < 4; i++)
      if (model.serial[i] < serial[i] + 2) tb_error($sformatf("link %0d not re-polled after its cancel", i));
    read_counter(`KD_C_GATE_CANCEL, value);
    if (value != 2) tb_error($sformatf("GATE_CANCEL reads %0d, expected the 2 of the stall", value));
    if (sw.irq_seen[`KD_IRQ_DEADLINE] == 0) tb_error("DEADLINE interrupt not raised");
    env.clocks(5_000);
  endtask
endclass

// SMALLEST LOOKAHEAD AT AN RTT OF 200 us
class kd_test_lookahead_min extends kd_test_base;
  function new(kd_env env);
    super.new(env);
  endfunction

  task automatic body();
    int unsigned budget = 2 * 2000;
    int unsigned overhead = onu_params.laser_on + onu_params.sync + onu_params.report +
                            onu_params.laser_off + onu_params.guard;
    int unsigned smallest = 256 + 12500 + budget + 2 * overhead;
    int cause;
    set_timing(12000, 12500, 256, 64);
    sw.set_param(`KD_GP_GMAX, 2000);
    sw.set_param(`KD_GP_BUDGET, budget);
    sw.set_param(`KD_GP_LOOKAHEAD, smallest);
    setup_links(2, 1, 12500, 12500, KD_SRC_BACKLOG);
    env.onus[1].rtt = 12100;
    env.onus[1].rtt_nominal = 12100;
    enable();
    commit_ok();
    wait_active(2, 3_000_000);
    for (int i = 0; i < 2; i++) wait_gates(i, 2, 1_000_000);

    sw.set_param(`KD_GP_LOOKAHEAD, smallest - 1);
    sw.commit(cause);
    if (cause != `KD_CE_LOOKAHEAD) tb_error($sformatf("LOOKAHEAD one TQ short: cause %0d", cause));
    for (int i = 0; i < 2; i++) wait_gates(i, 1, 1_000_000);
  endtask
endclass

// TIME LOAD PAST 2^31 WITH LINKS ACTIVE
class kd_test_time_load extends kd_test_base;
  function new(kd_env env);
    super.new(env);
  endfunction

  task automatic body();
    kd_scoreboard sb = env.scoreboard;
    bit [31:0] target;
    bit [31:0] lookahead;
    longint unsigned load_at;
    set_timing(100, 1000, 128, 64);
    sw.set_param(`KD_GP_GMAX, 200);
    setup_links(8, 1, 200, 900, KD_SRC_BACKLOG);
    enable();
    commit_ok();
    wait_active(8, 2_000_000);
    env.clocks(10_000);

    // load with a GATE presented and others queued
    wait_busy(3);
    env.clocks(20);
    stall_gate(40);
    env.clocks(20);
    target = env.tb.now + 32'h8000_0000 + 12345;
    lookahead = model.gp(`KD_GP_LOOKAHEAD);
    time_load(target);
    load_at = env.tb.cycle;
    env.clocks(30_000);
    for (int i = 0; i < 8; i++)
      if (sb.last_gate_clock[i] < load_at) tb_error($sformatf("link %0d not granted after the load", i));
    if (model.stale.size() != 0) tb_error("presented GATE did not leave after the load");
    if (sw.irq_seen[`KD_IRQ_TIME_LOAD] == 0) tb_error("TIME_LOAD interrupt not raised");
    if (tdiff(model.sei, target) < 0 || tdiff(model.sei, target + lookahead) > 0)
      tb_error("timeline not on the loaded time");
  endtask
endclass

// MINIMUM GRANT FOR IDLE LINKS
class kd_test_min_grant extends kd_test_base;
  function new(kd_env env);
    super.new(env);
  endfunction

  task automatic body();
    int cycle_from;
    int cause;
    set_timing(100, 600, 128, 64);
    sw.set_param(`KD_GP_GMAX, 150);
    sw.set_param(`KD_GP_MIN_GRANT, 200);
    sw.set_param(`KD_GP_BUDGET, 8 * 200 - 1);
    setup_links(8, 1, 200, 500, KD_SRC_SILENT);
    sw.commit(cause);
    if (cause != `KD_CE_BASE_SUM) tb_error($sformatf("B one under 8 x MIN_GRANT: cause %0d", cause));
    sw.set_param(`KD_GP_BUDGET, 8 * 200);
    enable();
    commit_ok();
    wait_active(8, 3_000_000);
    for (int i = 0; i < 3; i++) env.onus[i].sources[i].mode = KD_SRC_BACKLOG;
    cycle_from = model.cycle + 2;
    while (model.cycle < cycle_from + 4 && !test_done) env.clocks(5000);
    tb_info($sformatf("ledger bound %0d times, last in cycle %0d, cycles %0d to %0d", model.ledger_binds,
                      model.ledger_bind_cycle, cycle_from, model.cycle));
    if (model.ledger_bind_cycle >= cycle_from) tb_error("the ledger binds in steady state");
    for (int i = 0; i < 8; i++)
      if (model.inflight[i] != null && model.inflight[i].grant != 200)
        tb_error($sformatf("link %0d granted %0d, not MIN_GRANT", i, model.inflight[i].grant));
  endtask
endclass

// COMMITS DURING TRAFFIC
class kd_test_commit_traffic extends kd_test_base;
  function new(kd_env env);
    super.new(env);
  endfunction

  task automatic body();
    kd_onu_entry_t changed = onu_params;
    kd_source source = new(rand_stream(test_seed, 1008), KD_SRC_ON_OFF);
    set_timing(100, 900, 128, 64);
    sw.set_param(`KD_GP_GMAX, 500);
    setup_links(8, 2, 200, 800, KD_SRC_ON_OFF);
    for (int i = 0; i < 8; i += 3) env.onus[i / 2].sources[i].mode = KD_SRC_BACKLOG;
    enable();
    commit_ok();
    wait_active(8, 3_000_000);
    env.clocks(10_000);

    sw.set_param(`KD_GP_GMAX, 300);
    commit_ok();
    env.clocks(10_000);

    changed.guard = 40;
    changed.laser_off = 24;
    for (int o = 0; o < 4; o += 2) begin
      sw.write_onu(o, changed);
      env.onus[o].params = changed;
    end
    sw.set_param(`KD_GP_GMAX, 400);
    commit_ok();
    env.clocks(10_000);

    void'(env.onu(4, 600, onu_params));
    env.onus[4].add_link(8, 15'h108, source);
    sw.write_onu(4, onu_params);
    sw.write_link(8, link_entry(8, 4));
    sw.write_link(5, link_entry(5, 2, 0));
    sw.set_param(`KD_GP_GMAX, 250);
    commit_ok();
    wait_active(8, 2_000_000);
    env.clocks(30_000);

    tb_info($sformatf("commits landed within %0d polling cycles", model.commit_cycles_max));
    if (model.commit_cycles_max > 2) tb_error($sformatf("a commit took %0d polling cycles", model.commit_cycles_max));
    if (model.state[5] != `KD_ST_FREE) tb_error("link 5 did not drain");
    if (env.scoreboard.gates_per_link[8] < 1) tb_error("added link 8 not granted");
  endtask
endclass

// LIMITED MODE, 16 BACKLOGGED LINKS
// GMAX and the budget are those of the port divided by 8, and B is exactly
// 16 x GMAX.
class kd_test_limited_starve extends kd_test_base;
  int unsigned gmax = 7812 / 8;

  function new(kd_env env);
    super.new(env);
    watchdog_cycles = 4_000_000;
  endfunction

  task automatic body();
    int cause;
    int unsigned from[16];
    int cycle_from;
    set_timing(100, 500, 128, 64);
    sw.set_param(`KD_GP_GMAX, gmax);
    sw.set_param(`KD_GP_BUDGET, 4 * gmax);
    setup_links(16, 1, 200, 400, KD_SRC_SILENT);
    sw.commit(cause);
    if (cause != `KD_CE_LIMITED_SUM) tb_error($sformatf("B %0d: cause %0d, expected LIMITED_SUM", 4 * gmax, cause));
    sw.set_param(`KD_GP_BUDGET, 16 * gmax);
    enable();
    commit_ok();
    wait_active(16, 3_000_000);
    for (int i = 0; i < 16; i++) env.onus[i].sources[i].mode = KD_SRC_BACKLOG;
    cycle_from = model.cycle + 1;
    while (model.cycle < cycle_from && !test_done) env.clocks(5000);
    for (int i = 0; i < 16; i++) from[i] = env.scoreboard.gates_per_link[i];
    while (model.cycle < cycle_from + 1 && !test_done) env.clocks(5000);
    for (int i = 0; i < 16; i++) begin
      if (env.scoreboard.gates_per_link[i] - from[i] < 1) tb_error($sformatf("link %0d starved", i));
      if (model.demand[i] >= gmax && model.inflight[i] != null && model.inflight[i].grant != gmax)
        tb_error($sformatf("link %0d granted %0d", i, model.inflight[i].grant));
    end
    if (model.ledger_bind_cycle >= cycle_from) tb_error($sformatf("the ledger binds with B %0d", 16 * gmax));
  endtask
endclass

// LOOKAHEAD CHECK SPANS A WHOLE CYCLE
class kd_test_lookahead_cycle extends kd_test_base;
  function new(kd_env env);
    super.new(env);
    use_isr = 0;
  endfunction

  task automatic expect_cause(int expected, string label);
    int cause;
    sw.commit(cause);
    if (cause != expected) tb_error($sformatf("%s: cause %0d, expected %0d", label, cause, expected));
  endtask

  task automatic body();
    int unsigned overhead = onu_params.laser_on + onu_params.sync + onu_params.report +
                            onu_params.laser_off + onu_params.guard;
    int unsigned one_window = 256 + 12500 + 7812 + overhead;
    int unsigned whole = 256 + 12500 + 125000 + 16 * overhead;
    int unsigned discovery = 12500 + 64 + 100;
    for (int o = 0; o < 16; o++) sw.write_onu(o, onu_params);
    for (int i = 0; i < 16; i++) sw.write_link(i, link_entry(i, i));
    sw.set_param(`KD_GP_LOOKAHEAD, one_window);
    expect_cause(`KD_CE_LOOKAHEAD, "one window");
    sw.set_param(`KD_GP_LOOKAHEAD, whole - 1);
    expect_cause(`KD_CE_LOOKAHEAD, "one TQ short of a cycle");
    sw.set_param(`KD_GP_DISC_SPREAD, 100);
    sw.set_param(`KD_GP_DISC_PERIOD, 1_000_000);
    sw.set_param(`KD_GP_LOOKAHEAD, whole);
    expect_cause(`KD_CE_LOOKAHEAD, "cycle without the discovery window");
    sw.set_param(`KD_GP_LOOKAHEAD, whole + discovery - 1);
    expect_cause(`KD_CE_LOOKAHEAD, "one TQ short with the discovery window");

    // with no link enabled the span is the budget alone
    sw.set_param(`KD_GP_DISC_PERIOD, 0);
    for (int i = 0; i < 16; i++) sw.write_link(i, link_entry(i, i, 0));
    sw.set_param(`KD_GP_LOOKAHEAD, 256 + 12500 + 125000 - 1);
    expect_cause(`KD_CE_LOOKAHEAD, "budget alone, one TQ short");
    sw.set_param(`KD_GP_LOOKAHEAD, 256 + 12500 + 125000);
    expect_cause(`KD_CE_NONE, "budget alone");
  endtask
endclass

// START OVER A PENDING CANCEL
// Link 2's GATE is cancelled behind link 1's stalled GATE, and its CANCEL
// re-poll is still pending when every link gets a START. The START must not
// replace the CANCEL, or the awaiting link drops the START and is never
// polled again. Pending re-polls wait while CTRL.ENABLE is 0, which holds the
// CANCEL for as long as the test needs.
class kd_test_start_over_cancel extends kd_test_base;
  typedef enum int {
    ENABLE_SET,
    UNBLOCK_DISABLED,
    UNBLOCK_ENABLED
  } trigger_e;

  function new(kd_env env);
    super.new(env);
    onu_params = '{guard: 1, report: 2, laser_on: 0, laser_off: 0, sync: 0};
    irq_allowed[`KD_IRQ_DEADLINE] = 1;
  endfunction

  // With UNBLOCK_ENABLED the ONU_UNBLOCK write starts offset clocks before
  // the stall ends, which is when the CANCEL is raised.
  task automatic cancel_then_start(trigger_e trigger, int offset = 0);
    int pair[$] = '{1, 2};
    int unsigned serial2;
    int cycle_from;
    bit [31:0] cancels;
    bit [31:0] value;
    longint unsigned waited;

    for (int tries = 0; ; tries++) begin
      if (tries > 4000) begin
        tb_error("hold point never reached");
        return;
      end
      env.clocks(1);
      env.mac.hold = 1;
      if (model.awaiting[1] && model.awaiting[2]) break;
      env.mac.hold = 0;
      env.clocks(13);
    end
    wait_queued(pair);
    wait_arrived(pair);
    serial2 = model.serial[2];
    read_counter(`KD_C_GATE_CANCEL, cancels);

    // cancel link 2 behind the stall
    release_report(1);
    wait_busy(1, 200);
    stall_when_presented(1);
    env.clocks(20);
    release_report(2);
    wait_busy(2, 200);
    if (trigger != UNBLOCK_ENABLED) sw.write(`KD_A_CTRL, 0);
    if (trigger == UNBLOCK_ENABLED) begin
      wait (env.sink.stall_left != 0);
      wait (env.sink.stall_left == offset);
      sw.write(`KD_A_ONU_UNBLOCK, 3);
    end
    env.clocks(400);
    check_stall_done();
    read_counter(`KD_C_GATE_CANCEL, value);
    if (value != cancels + 1) begin
      tb_error($sformatf("GATE_CANCEL moved from %0d to %0d, expected link 2's cancel", cancels, value));
      return;
    end

    if (trigger != UNBLOCK_ENABLED) begin
      env.clocks(2000);
      if (model.serial[2] != serial2) tb_error("link 2 granted while CTRL.ENABLE is 0");
      if (trigger == UNBLOCK_DISABLED) begin
        sw.write(`KD_A_ONU_UNBLOCK, 3);
        env.clocks(200);
      end
      cycle_from = model.cycle;
      enable();
    end else begin
      cycle_from = model.cycle;
    end

    waited = 0;
    while (model.serial[2] == serial2 && waited < 20_000) begin
      env.clocks(10);
      waited += 10;
    end
    if (model.serial[2] != (serial2 + 2) % 256)
      tb_error($sformatf("trigger %s: link 2 serial %0d after its CANCEL, expected %0d", trigger.name(),
                         model.serial[2], (serial2 + 2) % 256));
    else if (model.last_request_cycle[2] - cycle_from > 2)
      tb_error($sformatf("trigger %s: link 2 granted again in cycle %0d, %0d cycles late", trigger.name(),
                         model.last_request_cycle[2], model.last_request_cycle[2] - cycle_from));
    env.mac.hold = 0;
    wait_gates(1, 1, 100_000);
    wait_gates(2, 1, 100_000);
    env.clocks(2000);
  endtask

  task automatic body();
    set_timing(40, 400, 12, 4);
    setup_links(4, 1, 200, 200, KD_SRC_SILENT);
    foreach (env.onus[i]) if (env.onus[i] != null) env.onus[i].late_ok = 1;
    enable();
    commit_ok();
    wait_active(4, 1_000_000);
    env.clocks(10_000);

    cancel_then_start(ENABLE_SET);
    cancel_then_start(UNBLOCK_DISABLED);
    for (int offset = 6; offset >= 0; offset -= 2) cancel_then_start(UNBLOCK_ENABLED, offset);
    if (env.scoreboard.bad_gates != 0) tb_error("a GATE left without its request");
    env.clocks(5_000);
  endtask
endclass

// COMMIT WHILE DISABLED
// With CTRL.ENABLE at 0 the intake counts as a cycle boundary, so the commit
// lands without traffic. REPORTs are held at the MAC meanwhile, because one
// dropped while disabled leaves its link awaiting for good.
class kd_test_commit_disabled extends kd_test_base;
  function new(kd_env env);
    super.new(env);
  endfunction

  // Fails the test at once if the access hangs, because a hung write keeps
  // the bus and every later access would wait behind it.
  task automatic bounded_write(bit [11:0] addr, bit [31:0] data, string what);
    bit done = 0;
    int unsigned waited = 0;
    fork
      begin
        sw.write(addr, data);
        done = 1;
      end
    join_none
    while (!done && waited < 20_000) begin
      env.clocks(10);
      waited += 10;
    end
    if (!done) tb_finish($sformatf("%s never completes", what));
  endtask

  task automatic body();
    bit [31:0] value;
    bit [31:0] commits;
    int unsigned from[4];
    set_timing(100, 900, 128, 64);
    sw.set_param(`KD_GP_GMAX, 500);
    setup_links(4, 1, 200, 800, KD_SRC_ON_OFF);
    env.onus[0].sources[0].mode = KD_SRC_BACKLOG;
    enable();
    commit_ok();
    wait_active(4, 2_000_000);
    env.clocks(20_000);

    env.mac.hold = 1;
    env.clocks(2000);
    sw.write(`KD_A_CTRL, 0);
    read_counter(`KD_C_COMMIT, commits);
    sw.set_param(`KD_GP_GMAX, 300);
    commit_ok();
    read_counter(`KD_C_COMMIT, value);
    if (value != commits + 1) tb_error($sformatf("COMMITS reads %0d, expected %0d", value, commits + 1));
    sw.read(`KD_A_ACTIVE + 4 * `KD_GP_GMAX, value);
    if (value != 300) tb_error($sformatf("active GMAX reads %0d after the commit, expected 300", value));

    // the register file must be free again
    bounded_write(`KD_A_SHADOW + 4 * `KD_GP_GMAX, 350, "shadow GMAX write after the commit");
    sw.read(`KD_A_SHADOW + 4 * `KD_GP_GMAX, value);
    if (value != 350) tb_error($sformatf("shadow GMAX reads %0d, expected 350", value));
    bounded_write(`KD_A_CTRL, 1, "CTRL write after the commit");
    sw.read(`KD_A_CTRL, value);
    if (value[`KD_CTRL_ENABLE] != 1) tb_error("CTRL.ENABLE reads 0 after it was set");

    // traffic resumes on the new GMAX, and the next commit lands under traffic
    env.mac.hold = 0;
    for (int i = 0; i < 4; i++) from[i] = env.scoreboard.gates_per_link[i];
    env.clocks(30_000);
    for (int i = 0; i < 4; i++)
      if (env.scoreboard.gates_per_link[i] - from[i] < 2)
        tb_error($sformatf("link %0d got %0d GATEs after re-enable", i, env.scoreboard.gates_per_link[i] - from[i]));
    commit_ok();
    sw.read(`KD_A_ACTIVE + 4 * `KD_GP_GMAX, value);
    if (value != 350) tb_error($sformatf("active GMAX reads %0d after the second commit, expected 350", value));
    env.clocks(20_000);
  endtask
endclass

// DISCOVERY WINDOWS
// Discovery windows open every DISC_PERIOD under traffic, and REGISTER_REQs
// are taken only inside the last one. The model judges every window on the
// timeline and every REGISTER_REQ, and the counters are compared at the end.
// The register-map test lends its registration FIFO helpers.
class kd_test_disc_window extends kd_test_regmap;
  localparam int unsigned PERIOD = 6000;

  function new(kd_env env);
    super.new(env);
    use_isr = 1;
    check_counters_at_end = 1;
  endfunction

  task automatic body();
    bit [31:0] value;
    bit [31:0] t0;
    int unsigned from;
    int unsigned seen;
    int unsigned tolerance;
    bit [31:0] s;
    bit [31:0] e;
    kd_upstream batch[$];
    kd_upstream expected[$];

    set_timing(200, 700, 256, 64);
    sw.set_param(`KD_GP_GMAX, 1000);
    sw.set_param(`KD_GP_DISC_SPREAD, 100);
    setup_links(4, 1, 300, 600, KD_SRC_ON_OFF);
    enable();
    commit_ok();
    wait_active(4, 3_000_000);

    // The first window follows the commit, and each next one leaves a period
    // after the one before, give or take the few TQ from request to m_gate.
    from = env.scoreboard.disc_windows;
    sw.set_param(`KD_GP_DISC_PERIOD, PERIOD);
    commit_ok();
    t0 = env.tb.now;
    while (tdiff(env.tb.now, t0) < 10 * PERIOD) env.clocks(100);
    seen = env.scoreboard.disc_windows - from;
    if (seen < 10 || seen > 11) tb_error($sformatf("%0d discovery windows in 10 periods", seen));
    else if (tdiff(env.scoreboard.disc_times[from], t0) > 200)
      tb_error("first discovery window late after the commit");
    for (int i = from + 1; i < env.scoreboard.disc_windows; i++) begin
      int gap = tdiff(env.scoreboard.disc_times[i], env.scoreboard.disc_times[i-1]);
      if (gap < PERIOD - 64 || gap > PERIOD + 64) tb_error($sformatf("discovery windows %0d TQ apart", gap));
    end
    for (int i = 0; i < 4; i++) wait_gates(i, 2, 400_000);

    // REGISTER_REQs against the window just sent
    from = env.scoreboard.disc_windows;
    while (env.scoreboard.disc_windows == from) env.clocks(10);
    s = model.disc_s;
    e = model.disc_e;
    tolerance = model.gp(`KD_GP_RX_TOL);
    batch = '{register_request(48'h0200_0000_0001, s - 300, s),
              register_request(48'h0200_0000_0002, s - 301, s - 1),
              register_request(48'h0200_0000_0003, e + tolerance - 400, e + tolerance),
              register_request(48'h0200_0000_0004, e + tolerance - 401, e + tolerance + 1)};
    expected = '{batch[0], batch[2]};
    send_raw(batch);
    if (env.scoreboard.disc_windows != from + 1) tb_error("a discovery window opened during the REGISTER_REQs");
    drain_regfifo(expected, "inside the discovery window");

    // off again: no more windows, and every REGISTER_REQ is taken
    sw.set_param(`KD_GP_DISC_PERIOD, 0);
    commit_ok();
    env.clocks(200);
    from = env.scoreboard.disc_windows;
    t0 = env.tb.now;
    while (tdiff(env.tb.now, t0) < 3 * PERIOD) env.clocks(100);
    if (env.scoreboard.disc_windows != from) tb_error("discovery window with DISC_PERIOD zero");
    send_raw('{batch[1]});
    drain_regfifo('{batch[1]}, "with discovery off");
    read_counter(`KD_C_DISC_OPEN, value);
    if (value != env.scoreboard.disc_windows) tb_error($sformatf("DISC_OPEN reads %0d, %0d windows sent", value, env.scoreboard.disc_windows));
  endtask
endclass

// COMMIT RE-DERIVATION
// Weight changes on 1 and on 16 live links, then a MIN_GRANT change over all
// 256, must each send one table request per changed link between the swap
// and the release of the held request, within the hold that the
// specification gives under Latency and throughput.
class kd_test_commit_rederive extends kd_test_base;
  int unsigned hold_fixed = 8;
  int unsigned hold_per_link = 4;

  function new(kd_env env);
    super.new(env);
    onu_params = '{guard: 3, report: 3, laser_on: 0, laser_off: 0, sync: 0};
    watchdog_cycles = 4_000_000;
    ranging_lead = 40;
  endfunction

  task automatic measure(int changed, string label);
    int unsigned releases = probe_releases;
    commit_ok();
    if (probe_releases != releases + 1) begin
      tb_error($sformatf("%s: %0d releases during the commit", label, probe_releases - releases));
      return;
    end
    tb_info($sformatf("%s: hold %0d clocks for %0d table requests", label, probe_hold_clocks,
                      probe_hold_tables));
    if (probe_hold_tables != changed)
      tb_error($sformatf("%s: %0d table requests at the commit point, %0d links changed", label,
                         probe_hold_tables, changed));
    if (probe_hold_clocks > hold_fixed + hold_per_link * changed)
      tb_error($sformatf("%s: hold %0d clocks, above %0d", label, probe_hold_clocks,
                         hold_fixed + hold_per_link * changed));
  endtask

  task automatic body();
    kd_link_entry_t entry;
    sw.set_param(`KD_GP_RTT_MIN, 30);
    sw.set_param(`KD_GP_RTT_MAX, 110);
    sw.set_param(`KD_GP_GATE_LEAD, 100);
    sw.set_param(`KD_GP_GMAX, 125000 / 256);
    setup_links(256, 2, 40, 100, KD_SRC_SILENT);
    // Silent sources keep every window at 3 TQ, so a polling cycle, which a
    // commit waits for, stays short. The short RTTs keep each ranging
    // attempt near 1,000 clocks.
    bring_up_quiet(256, 4_000_000);
    env.clocks(20_000);
    if (model.active_links() != 256) tb_error($sformatf("%0d links active", model.active_links()));

    entry = link_entry(5, 2);
    entry.weight = 2;
    sw.write_link(5, entry);
    measure(1, "one link");
    env.clocks(5_000);

    for (int i = 16; i < 32; i++) begin
      entry = link_entry(i, i / 2);
      entry.weight = 3;
      sw.write_link(i, entry);
    end
    measure(16, "16 links");
    env.clocks(5_000);

    sw.set_param(`KD_GP_MIN_GRANT, 4);
    measure(256, "MIN_GRANT");
    env.clocks(5_000);

    // a commit that changes no entry input sends none
    sw.set_param(`KD_GP_GMAX, 125000 / 256 - 8);
    measure(0, "no entry change");
    env.clocks(5_000);

    // entries written again with their active values keep their keys
    for (int i = 16; i < 32; i++) begin
      entry = link_entry(i, i / 2);
      entry.weight = 3;
      sw.write_link(i, entry);
    end
    measure(0, "16 links written unchanged");
    env.clocks(5_000);

    // F and A count only in tiered mode, and limited and weighted modes share every key
    for (int i = 40; i < 44; i++) begin
      entry = link_entry(i, i / 2);
      entry.f = 24'(8 + i - 40);
      entry.a = 24'd2;
      sw.write_link(i, entry);
    end
    sw.set_param(`KD_GP_MODE, `KD_MODE_WEIGHTED);
    measure(0, "F and A outside tiered mode, MODE to weighted");
    env.clocks(5_000);

    // MIN_GRANT 4 stays below every F of 8 to 11, so only those four keys change
    sw.set_param(`KD_GP_MODE, `KD_MODE_TIERED);
    measure(4, "MODE to tiered");
    env.clocks(5_000);
  endtask
endclass

// LEVEL-TABLE ZEROING
// A link quarantined by drift must get exactly one zeroing table request and
// raise IRQ_STATUS.QUARANTINE, a link removed by a commit exactly one table
// request at the commit point, and no other link any, because nothing else
// changes their entries.
class kd_test_table_zero extends kd_test_base;
  function new(kd_env env);
    super.new(env);
  endfunction

  function void expect_tables(int zeroed[$], string label);
    for (int l = 0; l < `KD_NLINK; l++) begin
      int unsigned zero_due = 0;
      foreach (zeroed[k]) if (zeroed[k] == l) zero_due = 1;
      if (probe_table_zero[l] != zero_due || probe_table_live[l] != 0)
        tb_error($sformatf("%s: link %0d got %0d zeroing and %0d live table requests, expected %0d and 0",
                           label, l, probe_table_zero[l], probe_table_live[l], zero_due));
    end
  endfunction

  task automatic body();
    longint unsigned waited;
    set_timing(200, 700, 128, 64);
    sw.set_param(`KD_GP_GMAX, 1000);
    setup_links(6, 1, 300, 600, KD_SRC_ON_OFF);
    enable();
    commit_ok();
    wait_active(6, 3_000_000);
    env.clocks(5_000);
    expect_tables('{}, "steady traffic");
    if (sw.irq_seen[`KD_IRQ_QUARANTINE] != 0) tb_error("IRQ_STATUS.QUARANTINE set before any quarantine");

    // quarantine link 5 by a drift past the limit
    wait_gates(5, 1, 400_000);
    env.onus[5].rtt += 20;
    env.onus[5].rtt_nominal = env.onus[5].rtt;
    wait_gates(5, 1, 400_000);
    waited = 0;
    while (model.awaiting[5] && waited < 400_000) begin
      env.clocks(50);
      waited += 50;
    end
    env.clocks(2_000);
    // The ranging unit may already have taken the quarantined link back to ranging.
    if (model.count[`KD_C_DROP_DRIFT] != 1) tb_error("link 5 not quarantined after a drift past the limit");
    expect_tables('{5}, "after the quarantine");
    if (sw.irq_seen[`KD_IRQ_QUARANTINE] != 1)
      tb_error($sformatf("IRQ_STATUS.QUARANTINE seen %0d times after one quarantine",
                         sw.irq_seen[`KD_IRQ_QUARANTINE]));

    // remove link 2
    sw.write_link(2, link_entry(2, 2, 0));
    commit_ok();
    waited = 0;
    while (model.state[2] != `KD_ST_FREE && waited < 400_000) begin
      env.clocks(50);
      waited += 50;
    end
    env.clocks(2_000);
    if (model.state[2] != `KD_ST_FREE) tb_error($sformatf("link 2 in state %0d after the removal", model.state[2]));
    expect_tables('{5, 2}, "after the removal");
  endtask
endclass

// TEST SELECTION
function automatic kd_test_base create_test(string name, kd_env env);
  case (name)
    "link_add":      begin kd_test_link_add t = new(env); return t; end
    "steady_16":     begin kd_test_steady t = new(env); return t; end
    "steady_256":    begin kd_test_steady_256 t = new(env); return t; end
    "latency":       begin kd_test_latency t = new(env); return t; end
    "util_limited":  begin kd_test_util_limited t = new(env); return t; end
    "reset_traffic": begin kd_test_reset_traffic t = new(env); return t; end
    "regmap":        begin kd_test_regmap t = new(env); return t; end
    "model_check":   begin kd_test_model_check t = new(env); return t; end
    "sei_behind":        begin kd_test_sei_behind t = new(env); return t; end
    "wrap_in_grant":     begin kd_test_wrap_in_grant t = new(env); return t; end
    "all_zero":          begin kd_test_all_zero t = new(env); return t; end
    "drift_after_grant": begin kd_test_drift_after_grant t = new(env); return t; end
    "remove_in_gq":      begin kd_test_remove_in_gq t = new(env); return t; end
    "remove_pending":    begin kd_test_remove_pending t = new(env); return t; end
    "bundle":            begin kd_test_bundle t = new(env); return t; end
    "bundle_cancel":     begin kd_test_bundle_cancel t = new(env); return t; end
    "follower_deadline": begin kd_test_follower_deadline t = new(env); return t; end
    "gate_stall":        begin kd_test_gate_stall t = new(env); return t; end
    "lookahead_min":     begin kd_test_lookahead_min t = new(env); return t; end
    "time_load":         begin kd_test_time_load t = new(env); return t; end
    "min_grant":         begin kd_test_min_grant t = new(env); return t; end
    "commit_traffic":    begin kd_test_commit_traffic t = new(env); return t; end
    "limited_starve":    begin kd_test_limited_starve t = new(env); return t; end
    "lookahead_cycle":   begin kd_test_lookahead_cycle t = new(env); return t; end
    "start_over_cancel": begin kd_test_start_over_cancel t = new(env); return t; end
    "commit_disabled":   begin kd_test_commit_disabled t = new(env); return t; end
    "commit_rederive":   begin kd_test_commit_rederive t = new(env); return t; end
    "table_zero":        begin kd_test_table_zero t = new(env); return t; end
    "disc_window":       begin kd_test_disc_window t = new(env); return t; end
    default:             return create_test_timeline(name, env);
  endcase
endfunction

