// FRAMED TEST BASE
class kd_test_frame extends kd_test_base;
  int              links = 16;
  int              per_onu = 1;
  int unsigned     rtt_low = 200;
  int unsigned     rtt_high = 600;
  int unsigned     rtt_margin = 100;
  int unsigned     gmax = 7812;
  int unsigned     frame_len = 2048;
  int unsigned     map_lead_extra = 200;   // TQ above RTT_MAX + MAC_MARGIN
  int              mode = `KD_MODE_LIMITED;
  int unsigned     stall_permille = 4;
  longint unsigned duration = 150_000;
  kd_source_mode_e traffic = KD_SRC_ON_OFF;
  kd_frame_model   frames;

  function new(kd_env env);
    super.new(env);
    watchdog_cycles = 4_000_000;
    sw.commit_polls = 100_000;
  endfunction

  function int unsigned map_lead();
    return rtt_high + rtt_margin + 64 + map_lead_extra;
  endfunction

  function kd_link_entry_t frame_entry(int link, int onu);
    kd_link_entry_t entry = link_entry(link, onu);
    if (mode != `KD_MODE_LIMITED) entry.weight = 8'(1 + (link * 37) % 8);
    return entry;
  endfunction

  // Programs the links, commits while disabled and then enables, so that
  // the frame timer starts with the frame length of the test.
  task automatic bring_up();
    sw.set_param(`KD_GP_MODE, mode);
    sw.set_param(`KD_GP_RTT_MIN, rtt_low - rtt_margin);
    sw.set_param(`KD_GP_RTT_MAX, rtt_high + rtt_margin);
    sw.set_param(`KD_GP_GATE_LEAD, 128);
    sw.set_param(`KD_GP_MAC_MARGIN, 64);
    sw.set_param(`KD_GP_GMAX, gmax);
    sw.set_param(`KD_GP_FRAME_LEN, frame_len);
    sw.set_param(`KD_GP_MAP_LEAD, map_lead());
    setup_links(links, per_onu, rtt_low, rtt_high, KD_SRC_SILENT);
    for (int i = 0; i < links; i++) sw.write_link(i, frame_entry(i, i / per_onu));
    foreach (env.onus[i]) if (env.onus[i] != null) env.onus[i].drift_permille = 100;
    env.map_sink.stall_permille = stall_permille;
    commit_ok();
    enable();
    wait_active(links, 3_000_000);
    foreach (env.onus[o])
      if (env.onus[o] != null) foreach (env.onus[o].sources[l]) env.onus[o].sources[l].mode = traffic;
  endtask

  function bit framed_or_fail();
    frames = env.scoreboard.frames;
    if (framed_build && frames != null) return 1;
    tb_error("framed test run on a bench without kd_top_frame");
    return 0;
  endfunction

  function void frame_summary(string label);
    kd_scoreboard sb = env.scoreboard;
    tb_info($sformatf("%s: %0d maps, %0d windows checked, %0d followers, %0d splits (%0d cut where their data ends), %0d frame moves, %0d moves past a full map (%0d more after its close), %0d late maps, close latency max %0d clocks over %0d headers, longest stall %0d clocks",
                      label, frames.maps_seen, sb.windows_checked, sb.followers, frames.splits, frames.short_parts,
                      frames.frame_moves, frames.full_moves, frames.full_closed, frames.late_maps,
                      frames.close_latency_max, frames.close_checked, env.map_sink.longest_stall));
  endfunction

  function void report_map_latency(string label);
    kd_scoreboard sb = env.scoreboard;
    int unsigned count = umax(1, sb.map_latency_count);
    tb_info($sformatf("%s: %0d windows, REPORT to map header max %0d mean %0d clocks, to entry max %0d mean %0d clocks",
                      label, sb.map_latency_count, sb.map_latency_max, sb.map_latency_sum / count,
                      sb.entry_latency_max, sb.entry_latency_sum / count));
  endfunction

  // Latency of the windows from here on only, so that bring-up polls are left out.
  function void restart_map_latency();
    kd_scoreboard sb = env.scoreboard;
    sb.map_latency_max = 0;
    sb.map_latency_sum = 0;
    sb.entry_latency_max = 0;
    sb.entry_latency_sum = 0;
    sb.map_latency_count = 0;
  endfunction

  // Checks common to every framed test once its traffic has run.
  function void expect_traffic(int unsigned min_windows);
    kd_scoreboard sb = env.scoreboard;
    if (sb.windows_checked < min_windows)
      tb_error($sformatf("only %0d windows checked, expected at least %0d", sb.windows_checked, min_windows));
    if (frames.close_checked == 0) tb_error("no map header was timed against its close");
    for (int i = 0; i < links; i++)
      if (model.link_is_active(i) && sb.gates_per_link[i] == 0) tb_error($sformatf("link %0d never granted", i));
  endfunction

  // Commits a shadow set in which one framed parameter fails validation and
  // GMAX is halved. The commit must end with the cause, COMMIT_ERR and
  // IRQ_STATUS.COMMIT_ERR, and leave the epoch as it was (checked by the
  // driver). The grants and the frame grid that follow are checked against
  // the active values, which the model keeps. The shadow is put back.
  task automatic reject_commit(int index, bit [31:0] value, int cause);
    bit [31:0] kept = model.gp_shadow[index];
    bit [31:0] gmax = model.gp_shadow[`KD_GP_GMAX];
    int unsigned irq_from = sw.irq_seen[`KD_IRQ_COMMIT_ERR];
    bit [31:0] errors;
    bit [31:0] status;
    int seen;

    sw.set_param(index, value);
    sw.set_param(`KD_GP_GMAX, gmax / 2);
    sw.commit(seen);
    if (seen != cause) tb_error($sformatf("commit of parameter %0d = %0d ends with cause %0d, expected %0d", index,
                                          value, seen, cause));
    read_counter(`KD_C_COMMIT_ERR, errors);
    if (errors != model.count[`KD_C_COMMIT_ERR])
      tb_error($sformatf("COMMIT_ERR reads %0d, expected %0d", errors, model.count[`KD_C_COMMIT_ERR]));
    sw.read(`KD_A_IRQ_STATUS, status);
    if (!status[`KD_IRQ_COMMIT_ERR] && sw.irq_seen[`KD_IRQ_COMMIT_ERR] == irq_from)
      tb_error($sformatf("IRQ_STATUS.COMMIT_ERR not set after cause %0d", cause));
    sw.write(`KD_A_IRQ_STATUS, 32'd1 << `KD_IRQ_COMMIT_ERR);
    tb_info($sformatf("commit with parameter %0d = %0d failed with cause %0d, COMMIT_ERR %0d", index, value, seen,
                      errors));

    sw.set_param(index, kept);
    sw.set_param(`KD_GP_GMAX, gmax);
  endtask
endclass

// 256 LINKS IN SHORT FRAMES
// Frames of KD_FRAME_LEN_MIN with MAP_LEAD at its minimum, so the ranging
// unit brings up one link a frame. An idle link's window is 3 TQ, or 2 TQ as
// a follower, and a bundle of two takes 6 TQ with its guard.
class kd_test_frame_wide extends kd_test_frame;
  function new(kd_env env);
    super.new(env);
    links = 256;
    per_onu = 2;
    frame_len = `KD_FRAME_LEN_MIN;
    onu_params = '{guard: 1, report: 2, laser_on: 1, laser_off: 0, sync: 0};
    watchdog_cycles = 4_000_000;
  endfunction

  task automatic bring_up_wide();
    sw.set_param(`KD_GP_RTT_MIN, 30);
    sw.set_param(`KD_GP_RTT_MAX, 110);
    sw.set_param(`KD_GP_GATE_LEAD, 100);
    sw.set_param(`KD_GP_MAC_MARGIN, 64);
    sw.set_param(`KD_GP_BUDGET, 256 * 6);
    sw.set_param(`KD_GP_GMAX, 6);
    sw.set_param(`KD_GP_QSCALE, 40);
    sw.set_param(`KD_GP_FRAME_LEN, frame_len);
    sw.set_param(`KD_GP_MAP_LEAD, 110 + 64 + 16);
    sw.set_param(`KD_GP_LOOKAHEAD, 600_000);
    setup_links(links, per_onu, 40, 100, KD_SRC_SILENT);
    commit_ok();
    enable();
    wait_active(links, 3_000_000);
  endtask

  // FULL MAP
  // Once the 256 links are up, each idle link is polled about once a frame
  // and their windows take 768 TQ of the 834 TQ of a frame that remain before
  // its close. Discovery windows of 1 TQ, with RTT_MIN equal to RTT_MAX, add
  // up to eight windows a frame, so frames fill to KD_MAP_DEPTH and the
  // windows that follow move to the next frame start. Discovery then stops
  // and the ranging values of the bring-up come back.
  task automatic fill_maps(longint unsigned duration);
    bit [31:0] full;
    bit [31:0] opened;
    sw.set_param(`KD_GP_RTT_MIN, 70);
    sw.set_param(`KD_GP_RTT_MAX, 70);
    sw.set_param(`KD_GP_DISC_OH, 1);
    sw.set_param(`KD_GP_DISC_SPREAD, 0);
    sw.set_param(`KD_GP_DISC_PERIOD, 100);
    commit_ok();
    env.clocks(duration);

    read_counter(`KD_C_MAP_FULL, full);
    frame_summary("full maps");
    tb_info($sformatf("full maps: MAP_FULL %0d, %0d moves past a full map that may have been open", full,
                      frames.full_moves));
    if (frames.max_windows < `KD_MAP_DEPTH) tb_error($sformatf("fullest map held %0d windows", frames.max_windows));
    if (frames.full_moves == 0) tb_error("no window moved past a full map");
    if (full == 0) tb_error("MAP_FULL still 0 after the full maps");
    expect_traffic(2000);

    // discovery off and the RTT range of the bring-up back
    sw.set_param(`KD_GP_DISC_PERIOD, 0);
    sw.set_param(`KD_GP_RTT_MIN, 30);
    sw.set_param(`KD_GP_RTT_MAX, 110);
    commit_ok();
    for (int i = 0; i < 100; i++) begin
      env.clocks(500);
      read_counter(`KD_C_DISC_OPEN, opened);
      if (opened == env.scoreboard.disc_windows) break;
    end
    if (opened != env.scoreboard.disc_windows)
      tb_error($sformatf("DISC_OPEN %0d, %0d discovery windows presented", opened, env.scoreboard.disc_windows));
  endtask
endclass

// STEADY TRAFFIC
// Grants up to GMAX 7812 in frames of 2048 TQ, so most large windows split.
// The ranging unit takes one link a frame, which sets the bring-up time.
// Every time is divided by a scale of 2, which brings the frame down to
// KD_FRAME_LEN_MIN while GMAX stays above it.
class kd_test_frame_steady extends kd_test_frame;
  int unsigned scale = 2;

  function new(kd_env env);
    super.new(env);
    rtt_low = 200 / scale;
    rtt_high = 600 / scale;
    rtt_margin = 100 / scale;
    gmax = 7812 / scale;
    frame_len = 2048 / scale;
    map_lead_extra = 200 / scale;
    duration = 150_000 / scale;
    onu_params = '{guard: 16'(32 / scale), report: 16'(32 / scale), laser_on: 16'(16 / scale),
                   laser_off: 16'(16 / scale), sync: 16'(16 / scale)};
  endfunction

  task automatic body();
    if (!framed_or_fail()) return;
    bring_up();
    env.clocks(duration);
    frame_summary(test_name);
    report_map_latency(test_name);
    expect_traffic(120);
    if (frames.splits == 0) tb_error("no window was split");
    if (frames.late_maps != 0) tb_error("a map was late without a stall past its deadline");
  endtask
endclass

// 256 links on 128 ONUs with two links each, so bundles form in every frame.
// Ranging brings up one link a frame, so frames are as short as a commit
// allows and MAP_LEAD is at its minimum. The guard is kept at 2 TQ because a
// longer one makes a polling cycle of 256 idle links outlast the frame, and
// every ranging window then waits a cycle behind SEI.
class kd_test_frame_steady_256 extends kd_test_frame_steady;
  function new(kd_env env);
    super.new(env);
    scale = 32;
    links = 256;
    per_onu = 2;
    rtt_low = 100;
    rtt_high = 140;
    rtt_margin = 20;
    gmax = (125000 / 256 + scale / 2) / scale;
    frame_len = `KD_FRAME_LEN_MIN;
    map_lead_extra = 16;
    duration = 110_000;
    onu_params = '{guard: 2, report: 2, laser_on: 1, laser_off: 1, sync: 1};
  endfunction

  task automatic body();
    kd_scoreboard sb = env.scoreboard;
    int unsigned windows_from;
    longint unsigned active_clock;
    if (!framed_or_fail()) return;
    bring_up();
    active_clock = env.tb.cycle;
    restart_map_latency();
    windows_from = sb.windows_checked;
    env.clocks(duration);
    frame_summary(test_name);
    report_map_latency(test_name);
    tb_info($sformatf("%s: bring-up took %0d clocks, GMAX %0d TQ at scale %0d", test_name, active_clock, gmax,
                      scale));
    expect_traffic(windows_from + 1000);
    if (sb.followers == 0) tb_error("no bundle follower formed");
    if (sb.map_latency_count < 1000)
      tb_error($sformatf("only %0d windows measured for the latency", sb.map_latency_count));
    if (frames.late_maps != 0) tb_error("a map was late without a stall past its deadline");
  endtask
endclass

class kd_test_frame_steady_weighted extends kd_test_frame_steady;
  function new(kd_env env);
    super.new(env);
    mode = `KD_MODE_WEIGHTED;
    traffic = KD_SRC_ON_OFF;
  endfunction
endclass

// SPLIT BEFORE THE REPORT
// A report time of 400 TQ leaves many windows whose data fits before the frame
// end while their report does not, and such a part must end with its data.
class kd_test_frame_split_report extends kd_test_frame;
  function new(kd_env env);
    super.new(env);
    links = 4;
    gmax = 600;
    traffic = KD_SRC_BACKLOG;
    duration = 200_000;
    onu_params.report = 400;
  endfunction

  task automatic body();
    if (!framed_or_fail()) return;
    bring_up();
    env.clocks(duration);
    frame_summary(test_name);
    expect_traffic(20);
    if (frames.short_parts == 0) tb_error("no split part ended where its data ran out");
  endtask
endclass

// COMMITS DURING TRAFFIC
// GMAX changes, ONU overheads change, a link is removed and one added, and
// FRAME_LEN and MAP_LEAD change while maps are sent. A MAP_LEAD one TQ short
// of its check (cause 11) and a FRAME_LEN one TQ below KD_FRAME_LEN_MIN
// (cause 12) are each committed once and must fail.
class kd_test_frame_commit_traffic extends kd_test_frame;
  function new(kd_env env);
    super.new(env);
    links = 8;
    per_onu = 2;
    gmax = 3000;
    frame_len = 3000;
    stall_permille = 2;
  endfunction

  task automatic body();
    kd_onu_entry_t changed = onu_params;
    kd_source source = new(rand_stream(test_seed, 1008), KD_SRC_ON_OFF);
    int unsigned maps_from;
    bit new_length_seen = 0;

    if (!framed_or_fail()) return;
    bring_up();
    for (int i = 0; i < links; i += 3) env.onus[i / 2].sources[i].mode = KD_SRC_BACKLOG;
    env.clocks(50_000);

    sw.set_param(`KD_GP_GMAX, 2000);
    commit_ok();
    reject_commit(`KD_GP_MAP_LEAD, model.gp(`KD_GP_RTT_MAX) + model.gp(`KD_GP_MAC_MARGIN) + 15, `KD_CE_MAP_LEAD);
    reject_commit(`KD_GP_FRAME_LEN, `KD_FRAME_LEN_MIN - 1, `KD_CE_FRAME_LEN);
    env.clocks(40_000);

    changed.guard = 40;
    changed.laser_off = 24;
    for (int o = 0; o < 4; o += 2) begin
      sw.write_onu(o, changed);
      env.onus[o].params = changed;
    end
    sw.set_param(`KD_GP_FRAME_LEN, 2048);
    commit_ok();
    maps_from = frames.maps_seen;
    env.clocks(80_000);
    foreach (frames.frames[i]) if (frames.frames[i].length == 2048) new_length_seen = 1;
    if (!new_length_seen) tb_error("no frame took the new FRAME_LEN");
    if (frames.maps_seen - maps_from < 4) tb_error("too few maps after the FRAME_LEN commit");

    void'(env.onu(4, 400, onu_params));
    env.onus[4].add_link(8, 15'h108, source);
    sw.write_onu(4, onu_params);
    sw.write_link(8, link_entry(8, 4));
    sw.write_link(5, link_entry(5, 2, 0));
    sw.set_param(`KD_GP_MAP_LEAD, map_lead() + 500);
    sw.set_param(`KD_GP_GMAX, 2500);
    commit_ok();
    wait_active(8, 2_000_000);
    // its first window can lie a whole cycle of backlogged grants ahead
    wait_gates(8, 1, 600_000);
    env.clocks(40_000);

    frame_summary(test_name);
    if (model.state[5] != `KD_ST_FREE) tb_error("link 5 did not drain");
    links = 5;
    expect_traffic(50);
  endtask
endclass

// RESET UNDER TRAFFIC
// Reset while a map is presented and stalled. The frame timer starts again
// from frame 0 with the next enable.
class kd_test_frame_reset_traffic extends kd_test_frame;
  function new(kd_env env);
    super.new(env);
    links = 4;
    frame_len = 2048;
  endfunction

  task automatic body();
    int unsigned tries = 0;
    if (!framed_or_fail()) return;
    bring_up();
    env.clocks(60_000);

    sw.stop_isr();
    env.map_sink.long_stall = 100;
    while (!(env.map_bus.tvalid && env.map_sink.stall_left > 8) && tries < 200_000) begin
      @(negedge env.tb.clk);
      tries++;
    end
    if (!env.map_bus.tvalid) tb_error("no map presented when reset is asserted");
    env.reset_assert();
    repeat (5) begin
      #1.4;
      if (env.map_bus.tvalid !== 1'b0) tb_error("m_map_tvalid is high while rst_n is low");
      @(negedge env.tb.clk);
    end
    env.reset_release();
    env.clocks(4);
    if (env.map_bus.tvalid) tb_error("m_map_tvalid high before the block is enabled again");

    sw.write(`KD_A_IRQ_ENABLE, 32'hff & ~32'h3);
    fork
      sw.run_isr();
    join_none
    env.map_sink.stall_left = 0;
    bring_up();
    env.clocks(60_000);
    frame_summary(test_name);
    if (frames.any_header == 0) tb_error("no map after the reset");
    expect_traffic(20);
  endtask
endclass

// WRAP OF LOCAL TIME INSIDE A FRAME
// A time load puts the wrap 100 TQ before the end of the second frame after
// it. Backlogged grants of 0.6 frame make the window over the wrap split at
// that frame end.
class kd_test_frame_wrap extends kd_test_frame;
  function new(kd_env env);
    super.new(env);
    links = 4;
    frame_len = 2048;
    gmax = 1200;
    traffic = KD_SRC_BACKLOG;
  endfunction

  task automatic body();
    bit [31:0] target;
    int unsigned wrapped_from;
    if (!framed_or_fail()) return;
    bring_up();
    env.clocks(30_000);
    // SEI keeps its lead across the load, so the load lands seven frames
    // before the wrap to leave room for the windows it pushes out.
    target = 32'h0 - map_lead() - 7 * frame_len + 100;
    time_load(target);
    wrapped_from = env.scoreboard.wrapped_windows;
    env.clocks(120_000);
    frame_summary(test_name);
    if (tdiff(env.tb.now, 32'd1000) < 0) tb_error("local time did not wrap");
    if (frames.wrap_frames == 0) tb_error("no frame held the wrap of local time");
    if (frames.wrap_splits == 0) tb_error("no split window spans the wrap");
    expect_traffic(20);
  endtask
endclass

// LATE MAP
// The sink holds a header for about 1.3 frames, so the next map is presented after
// its deadline. Windows the ONUs can no longer reach stay idle and retire as
// misses, and every link is granted again afterwards.
class kd_test_frame_map_late extends kd_test_frame;
  function new(kd_env env);
    super.new(env);
    links = 4;
    frame_len = 2048;
    gmax = 1000;
    traffic = KD_SRC_BACKLOG;
    irq_allowed[`KD_IRQ_DEADLINE] = 1;
  endfunction

  task automatic body();
    bit [31:0] value;
    int unsigned gates_from[4];
    if (!framed_or_fail()) return;
    bring_up();
    sw.set_param(`KD_GP_MISS_LIMIT, 40);
    commit_ok();
    // a link whose window stayed idle waits for its retirement
    model.retire_wait = 1;
    env.clocks(40_000);

    env.map_sink.stall_permille = 0;
    env.map_sink.long_stall = frame_len * 6 + frame_len;
    while (env.map_sink.long_stalls == 0) env.clocks(100);
    while (env.map_sink.stall_left > 0) env.clocks(100);
    env.clocks(2000);
    foreach (gates_from[i]) gates_from[i] = env.scoreboard.gates_per_link[i];
    env.clocks(100_000);

    frame_summary(test_name);
    if (frames.late_maps == 0) tb_error("no map was late");
    if (env.scoreboard.bmon.missed == 0) tb_error("no window retired as a miss");
    if (sw.irq_seen[`KD_IRQ_DEADLINE] == 0) tb_error("DEADLINE interrupt not raised");
    foreach (gates_from[i])
      if (env.scoreboard.gates_per_link[i] - gates_from[i] < 3)
        tb_error($sformatf("link %0d got %0d windows after the late map", i,
                           env.scoreboard.gates_per_link[i] - gates_from[i]));
    read_counter(`KD_C_MAP_LATE, value);
    tb_info($sformatf("MAP_LATE %0d, model %0d to %0d, BURST_MISS model %0d", value, frames.late_maps,
                      frames.late_maps + frames.late_maybe, model.count[`KD_C_BURST_MISS]));
  endtask
endclass

// TIME LOAD WITH MAPS PENDING
// Link 3 loses its REPORT and is removed by a commit, and a MISS_TIMEOUT of
// 30000 TQ keeps its window open until the load, which ends its drain. The
// sink holds a map for about 2.3 frames, so the next maps close and wait
// when time is loaded. The held map is sent whole on the old timeline, the
// waiting ones are discarded, and the DEREGISTER of link 3 goes with a map
// after the load.
class kd_test_frame_time_load extends kd_test_frame;
  function new(kd_env env);
    super.new(env);
    links = 4;
    frame_len = 2048;
    gmax = 1000;
    irq_allowed[`KD_IRQ_DEADLINE] = 1;
  endfunction

  task automatic body();
    int unsigned last_before;
    int unsigned deregisters_from;
    longint unsigned waited = 0;
    if (!framed_or_fail()) return;
    sw.set_param(`KD_GP_MISS_TMO, 30000);
    bring_up();
    model.retire_wait = 1;
    env.clocks(40_000);

    env.mac.drop_link = 3;
    while (env.mac.drop_link >= 0 && waited < 200_000) begin
      env.clocks(100);
      waited += 100;
    end
    sw.write_link(3, link_entry(3, 3, 0));
    commit_ok();
    env.map_sink.stall_permille = 0;
    env.map_sink.long_stall = frame_len * 12;
    while (env.map_sink.long_stalls == 0) env.clocks(50);
    env.clocks(frame_len * 5);
    if (env.map_sink.stall_left == 0) tb_error("the map stall ended before the load");
    if (model.state[3] != `KD_ST_DRAINING || !model.awaiting[3])
      tb_error($sformatf("link 3 in state %0d, awaiting %0d, at the load", model.state[3], model.awaiting[3]));
    last_before = frames.last_number;
    deregisters_from = env.scoreboard.deregisters;
    time_load(env.tb.now + 32'h1000_0000);
    env.map_sink.stall_left = 0;
    env.clocks(60_000);

    frame_summary(test_name);
    if (env.scoreboard.stale_entries == 0) tb_error("the held map sent no entry after the load");
    if (frames.last_number <= last_before) tb_error("no map after the load");
    if (env.scoreboard.deregisters == deregisters_from) tb_error("the DEREGISTER of link 3 was not sent after the load");
    if (model.state[3] != `KD_ST_FREE) tb_error("link 3 did not drain");
    links = 3;
    expect_traffic(20);
  endtask
endclass

// TEST SELECTION
// Names are taken with or without the frame: prefix of dv/tests.list.
function automatic kd_test_base create_test_frame(string name, kd_env env);
  if (name.len() > 6 && name.substr(0, 5) == "frame:") name = name.substr(6, name.len() - 1);
  case (name)
    "steady_16":             begin kd_test_frame_steady t = new(env); return t; end
    "steady_256":            begin kd_test_frame_steady_256 t = new(env); return t; end
    "steady_weighted":       begin kd_test_frame_steady_weighted t = new(env); return t; end
    "commit_traffic":        begin kd_test_frame_commit_traffic t = new(env); return t; end
    "reset_traffic":         begin kd_test_frame_reset_traffic t = new(env); return t; end
    "wrap_in_frame":         begin kd_test_frame_wrap t = new(env); return t; end
    "map_late":              begin kd_test_frame_map_late t = new(env); return t; end
    "frame_time_load":       begin kd_test_frame_time_load t = new(env); return t; end
    "split_report":          begin kd_test_frame_split_report t = new(env); return t; end
    default:                 return null;
  endcase
endfunction
