// S_RPT AND OUTPUT WATCH
// Samples the ports just after the bench drivers, so a transfer seen here
// is the one the models were given in the same clock.
class kd_port_watch;
  kd_env           env;
  bit              framed;
  int unsigned     stall_run;
  int unsigned     stall_max;            // longest wait of a record on s_rpt, clocks
  bit [127:0]      marked;               // record whose s_rpt transfer is timed
  longint unsigned marked_clock;
  bit              marked_seen;
  int              link = -1;            // link whose REPORTs and windows are timed
  int unsigned     link_reports;         // its REPORTs taken, other than the marked one
  longint unsigned link_report_clock;
  bit [127:0]      link_report;
  int unsigned     link_windows;         // its windows first presented
  longint unsigned link_window_clock;
  int              last_serial = -1;

  function new(kd_env env);
    this.env = env;
    framed = env.map_sink != null;
  endfunction

  task automatic run();
    forever begin
      @(negedge env.tb.clk);
      #0.3;
      if (!env.tb.rst_n) continue;
      watch_rpt();
      watch_output();
    end
  endtask

  function void watch_rpt();
    bit [127:0] data = env.rpt_bus.tdata;
    if (env.rpt_bus.tvalid && !env.rpt_bus.tready) begin
      stall_run++;
      if (stall_run > stall_max) stall_max = stall_run;
    end else begin
      stall_run = 0;
    end
    if (!(env.rpt_bus.tvalid && env.rpt_bus.tready)) return;
    if (marked != 0 && data == marked) begin
      marked_seen = 1;
      marked_clock = env.tb.cycle;
    end else if (data[`KD_R_TYPE] == `KD_RT_REPORT && int'(data[`KD_R_LINK]) == link) begin
      link_reports++;
      link_report_clock = env.tb.cycle;
      link_report = data;
    end
  endfunction

  // A window is presented with its GATE record, or in the framed build with
  // the first map entry that carries it.
  function void watch_output();
    bit [127:0] data;
    if (framed) begin
      data = env.map_bus.tdata;
      if (!env.map_bus.tvalid || data[`KD_M_TYPE] != `KD_GT_GATE || data[`KD_M_CONT]) return;
    end else begin
      data = env.gate_bus.tdata;
      if (!env.gate_bus.tvalid || data[`KD_G_TYPE] != `KD_GT_GATE) return;
    end
    if (int'(data[`KD_G_LINK]) != link || int'(data[`KD_G_SERIAL]) == last_serial) return;
    last_serial = data[`KD_G_SERIAL];
    link_windows++;
    link_window_clock = env.tb.cycle;
  endfunction

  function void restart_stall();
    stall_run = 0;
    stall_max = 0;
  endfunction
endclass

// TIME LOAD WITH WINDOWS PRESENTED
// Time is loaded backward, forward and to its own value, each time while a
// ranging window, a discovery window and GATE windows that were presented
// still lie ahead. Each load catches a newly added link in ranging. Every
// window sent before a load is mapped through the load to the new time base,
// and no window sent after it may start before the mapped end plus the laser-off
// and guard of its ONU. In the framed build FRAME_LEN goes from 2048 to 1024
// TQ before the second load, which comes while the last map sent still holds
// a frame of 2048 TQ, so the restarted frame C begins inside that frame. At
// the third load a discovery window in flight runs past the end of its frame.
class kd_test_time_load_presented extends kd_test_alloc;
  int              links = 8;
  int              next_link;
  bit [31:0]       steps[3];
  longint unsigned load_clock[$];
  bit [31:0]       load_before[$];
  bit [31:0]       load_value[$];
  bit              frame_long_seen;
  bit              frame_shortened;

  function new(kd_env env);
    super.new(env);
    watchdog_cycles = 3_000_000;
  endfunction

  task automatic body();
    kd_scoreboard sb = env.scoreboard;
    next_link = links;
    set_timing(100, 700, 128, 64);
    sw.set_param(`KD_GP_GMAX, framed_build ? 300 : 200);
    sw.set_param(`KD_GP_DISC_PERIOD, 2500);
    if (framed_build) begin
      sw.set_param(`KD_GP_DISC_SPREAD, 500);
      sw.set_param(`KD_GP_FRAME_LEN, 2048);
      sw.set_param(`KD_GP_MAP_LEAD, 700 + 64 + 200);
    end
    setup_links(links, 1, 200, 600, KD_SRC_BACKLOG);
    for (int k = links; k < links + 9; k++) begin
      kd_source source = new(rand_stream(test_seed, 1000 + k), KD_SRC_BACKLOG);
      kd_onu onu = env.onu(k, env.rng.range(200, 600), onu_params);
      onu.add_link(k, 15'h100 + 15'(k), source);
      sw.write_onu(k, onu_params);
    end
    if (framed_build) begin
      commit_ok();
      enable();
    end else begin
      enable();
      commit_ok();
    end
    wait_active(links, 3_000_000);
    sb.keep_sent = 1;
    env.clocks(20_000);

    steps = '{32'hffff_0000 - 32'd30_000, 32'd70_000, 32'd0};
    foreach (steps[k]) begin
      load_in_flight(k);
      env.clocks(5_000);
    end
    check_across_loads();
    for (int k = links; k < next_link; k++)
      if (model.state[k] != `KD_ST_ACTIVE) tb_error($sformatf("link %0d, ranging at a load, is in state %0d", k, model.state[k]));
    if (framed_build && !frame_long_seen) tb_error("no discovery window longer than its frame was in flight at a load");
    if (framed_build && !frame_shortened) tb_error("the second load did not start a frame inside the last frame sent");
    settle_discovery();
  endtask

  // Adds a link and loads time while its ranging window, a discovery window
  // and a GATE window lie ahead of now, all three already sent.
  task automatic load_in_flight(int index);
    kd_scoreboard sb = env.scoreboard;
    int unsigned gates_from[int];
    bit loaded = 0;
    bit shorten = framed_build && index == 1;
    bit [31:0] old_end;
    for (int attempt = 0; attempt < 3 && !loaded && !test_done; attempt++) begin
      int link = next_link++;
      longint unsigned waited = 0;
      if (shorten) restore_frame_len();
      sw.write_link(link, link_entry(link, link));
      commit_ok();
      // The new length applies after the furthest frame that holds a window
      // when it lands. A second commit one polling cycle after the first
      // keeps the ranging window, placed between the two, in a frame of
      // 2048 TQ.
      if (shorten) begin
        sw.set_param(`KD_GP_FRAME_LEN, 1024);
        commit_ok();
      end
      while (!(model.range_link == link && model.range_window_valid) && model.state[link] == `KD_ST_RANGING &&
             waited < 600_000) begin
        env.clocks(4);
        waited += 4;
      end
      while (model.range_link == link && model.range_window_valid && !loaded) begin
        if (in_flight(`KD_GT_RANGE) && in_flight(`KD_GT_DISC) && in_flight(`KD_GT_GATE) &&
            (!framed_build || index != 2 || long_disc_in_flight()) && (!shorten || shortened_grid())) begin
          kd_frame last = shorten ? sb.frames.frames[$] : null;
          if (framed_build && index == 2) frame_long_seen = 1;
          foreach (model.state[i]) if (model.link_is_active(i)) gates_from[i] = sb.gates_per_link[i];
          if (index == 2) time_load(0, 1);
          else time_load(env.tb.now + steps[index]);
          load_clock.push_back(sb.load_clock);
          load_before.push_back(sb.load_before);
          load_value.push_back(sb.load_value);
          tb_info($sformatf("load %0d from %0d to %0d with link %0d in ranging", index, sb.load_before,
                            sb.load_value, link));
          if (shorten) begin
            old_end = last.start + last.length + (sb.load_value - sb.load_before);
            tb_info($sformatf("load %0d: last map sent is frame %0d of %0d TQ, ending at %0d on the new time base, FRAME_LEN %0d",
                              index, last.number, last.length, old_end, model.gp(`KD_GP_FRAME_LEN)));
          end
          loaded = 1;
        end
        @(negedge env.tb.clk);
      end
      // a link whose ranging ended first stays active, and the next one is tried
    end
    if (!loaded) begin
      tb_error($sformatf("load %0d: no moment with ranging, discovery and GATE windows in flight%s", index,
                         shorten ? " and the last map sent of 2048 TQ" : ""));
      return;
    end
    if (shorten) first_frame_before(old_end);

    // every link active at the load is granted again, and its REPORT taken
    for (int waited = 0; waited < 200_000; waited += 5000) begin
      int short = 0;
      foreach (gates_from[i]) if (model.link_is_active(i) && sb.gates_per_link[i] - gates_from[i] < 2) short++;
      if (short == 0) break;
      env.clocks(5000);
    end
    foreach (gates_from[i])
      if (model.link_is_active(i) && sb.gates_per_link[i] - gates_from[i] < 2)
        tb_error($sformatf("link %0d got %0d windows after load %0d", i, sb.gates_per_link[i] - gates_from[i], index));
  endtask

  // The last map sent holds a frame of the old length that ends after the
  // start the timer gives frame C when it restarts now with the new length.
  function bit shortened_grid();
    kd_frame_model frames = env.scoreboard.frames;
    kd_frame last;
    if (frames.frames.size() == 0 || model.gp(`KD_GP_FRAME_LEN) != 1024) return 0;
    if (env.map_sink.pending && !env.scoreboard.map_open) return 0;
    last = frames.frames[$];
    return last.length == 2048 &&
           tdiff(last.start + last.length, env.tb.now + model.gp(`KD_GP_MAP_LEAD) + model.gp(`KD_GP_FRAME_LEN) + 8) > 0;
  endfunction

  // A second attempt first brings the grid back to 2048 TQ.
  task automatic restore_frame_len();
    longint unsigned waited = 0;
    if (model.gp(`KD_GP_FRAME_LEN) == 2048) return;
    sw.set_param(`KD_GP_FRAME_LEN, 2048);
    commit_ok();
    while (!(env.scoreboard.frames.frames.size() > 0 && env.scoreboard.frames.frames[$].length == 2048) &&
           waited < 300_000) begin
      env.clocks(100);
      waited += 100;
    end
    if (waited >= 300_000) tb_error("no frame of 2048 TQ after FRAME_LEN was set back");
  endtask

  // The first frame after the load starts before the end of the last frame
  // sent before it, and check_across_loads shows that no window after the
  // load starts before a window sent before it.
  task automatic first_frame_before(bit [31:0] old_end);
    kd_frame_model frames = env.scoreboard.frames;
    longint unsigned waited = 0;
    env.clocks(4);
    while ((frames.restarted || frames.restart_due || frames.frames.size() == 0) && waited < 100_000) begin
      env.clocks(10);
      waited += 10;
    end
    if (frames.restarted || frames.restart_due || frames.frames.size() == 0) begin
      tb_error("no map after the load with the shortened FRAME_LEN");
      return;
    end
    tb_info($sformatf("first frame after the load: %0d at %0d, %0d TQ, %0d TQ before the end of the last frame sent before it",
                      frames.frames[0].number, frames.frames[0].start, frames.frames[0].length,
                      tdiff(old_end, frames.frames[0].start)));
    if (frames.frames[0].length != 1024 || tdiff(frames.frames[0].start, old_end) >= 0)
      tb_error($sformatf("first frame after the load at %0d, %0d TQ, does not begin before %0d",
                         frames.frames[0].start, frames.frames[0].length, old_end));
    else frame_shortened = 1;
  endtask

  function bit in_flight(int kind);
    kd_scoreboard sb = env.scoreboard;
    for (int i = sb.sent.size() - 1; i >= 0 && i >= sb.sent.size() - 400; i--)
      if (sb.sent[i].kind == kind && tdiff(sb.sent[i].e, env.tb.now) > 0 &&
          (load_clock.size() == 0 || sb.sent[i].clock > load_clock[$]))
        return 1;
    return 0;
  endfunction

  // A discovery window in flight that runs past the end of its frame.
  function bit long_disc_in_flight();
    kd_scoreboard sb = env.scoreboard;
    for (int i = sb.sent.size() - 1; i >= 0 && i >= sb.sent.size() - 400; i--)
      if (sb.sent[i].kind == `KD_GT_DISC && tdiff(sb.sent[i].e, env.tb.now) > 0) begin
        kd_frame f = sb.frames.frame_of(sb.sent[i].s);
        if (f != null && tdiff(sb.sent[i].e, f.start + f.length) > 0) return 1;
      end
    return 0;
  endfunction

  // Number of loads before a window sent in this clock.
  function int epoch_of(longint unsigned clock);
    int n = 0;
    foreach (load_clock[j]) if (load_clock[j] < clock) n++;
    return n;
  endfunction

  // Moves a time of epoch j to the time base after load k.
  function bit [31:0] shift(int j, int k);
    bit [31:0] offset = 0;
    for (int i = j; i <= k; i++) offset += load_value[i] - load_before[i];
    return offset;
  endfunction

  function void check_across_loads();
    kd_scoreboard sb = env.scoreboard;
    foreach (load_clock[k]) begin
      bit [31:0] limit;
      bit have = 0;
      int olds = 0;
      int news = 0;
      int bad = 0;
      bit [31:0] first_start;
      foreach (sb.sent[i]) begin
        int epoch = epoch_of(sb.sent[i].clock);
        bit [31:0] mapped;
        if (epoch > k) continue;
        mapped = sb.sent[i].e + sb.sent[i].spacing + shift(epoch, k);
        limit = have ? tmax(limit, mapped) : mapped;
        have = 1;
        olds++;
      end
      foreach (sb.sent[i]) begin
        if (epoch_of(sb.sent[i].clock) != k + 1) continue;
        if (news == 0 || tdiff(sb.sent[i].s, first_start) < 0) first_start = sb.sent[i].s;
        news++;
        if (have && tdiff(sb.sent[i].s, limit) < 0) begin
          bad++;
          if (bad <= 3)
            tb_error($sformatf("load %0d: type %0d window of link %0d at [%0d, %0d) starts before %0d, where a window sent before the load ends, with its laser-off and guard",
                               k, sb.sent[i].kind, sb.sent[i].link, sb.sent[i].s, sb.sent[i].e, limit));
        end
      end
      tb_info($sformatf("load %0d: %0d windows sent before it end by %0d on the new time base, %0d sent after it start from %0d, %0d too early",
                        k, olds, limit, news, first_start, bad));
      if (olds == 0 || news == 0) tb_error($sformatf("load %0d: nothing to compare", k));
    end
  endfunction

  // Discovery windows that a load discarded were counted when they were
  // placed and never seen. The next window is put off by 2^31 - 1 TQ, which
  // leaves windows already placed to be sent, and once they have been sent
  // the counter may exceed the model by the windows that can wait unsent at
  // a load: one in the GATE queue, or those between the last map presented
  // and SEI, a cycle ahead.
  task automatic settle_discovery();
    bit [31:0] opened;
    longint unsigned limit = model.count[`KD_C_DISC_OPEN];
    longint unsigned slack = load_clock.size() * (framed_build ? 4 : 1);
    sw.set_param(`KD_GP_DISC_PERIOD, 32'h7fff_ffff);
    commit_ok();
    env.clocks(framed_build ? 60_000 : 4_000);
    read_counter(`KD_C_DISC_OPEN, opened);
    tb_info($sformatf("DISC_OPEN %0d, model %0d, up to %0d discarded by the loads", opened,
                      model.count[`KD_C_DISC_OPEN], slack));
    if (opened < model.count[`KD_C_DISC_OPEN] || opened > model.count[`KD_C_DISC_OPEN] + slack)
      tb_error($sformatf("DISC_OPEN %0d outside [%0d, %0d]", opened, model.count[`KD_C_DISC_OPEN],
                         model.count[`KD_C_DISC_OPEN] + slack));
    else model.count[`KD_C_DISC_OPEN] = opened;
  endtask
endclass

// LONG DISCOVERY WINDOW IN SHORT FRAMES (framed build)
// 256 links in frames of KD_FRAME_LEN_MIN with traffic at one REPORT every
// 32 clocks. One discovery window with DISC_OH and DISC_SPREAD at their
// largest then covers 128 frames while the REPORTs of the windows placed
// before it keep arriving, and each of their grants goes behind it. The
// intake must keep taking records within 16 clocks, and within the frame
// search bound plus 16 clocks once the window is placed, no REPORT may be
// dropped and every map is checked. Traffic resumes once the window has
// passed. The 16-bit fields limit one window to 65535 + 65535 TQ plus the
// RTT range, which MAP_LEAD must cover, so 200 frames are out of reach at
// this REPORT rate. The full maps of fill_maps() run first on the same
// bring-up, while the links are still idle.
class kd_test_long_window extends kd_test_frame_wide;
  kd_port_watch watch;
`ifdef KD_TL_SEARCH_MAX
  int unsigned  search_max = `KD_TL_SEARCH_MAX;
`else
  int unsigned  search_max = 100;  // frame search bound of the specification
`endif

  function new(kd_env env);
    super.new(env);
  endfunction

  task automatic body();
    kd_scoreboard sb = env.scoreboard;
    bit [31:0] disc_start;
    bit [31:0] disc_end;
    bit [31:0] opened;
    bit [31:0] opened_from;
    int unsigned disc_from;
    int unsigned stall_before;
    int unsigned stall_during;
    int unsigned reports_from;
    real spacing;
    if (!framed_or_fail()) return;
    watch = new(env);
    fork
      watch.run();
    join_none

    bring_up_wide();
    env.clocks(5_000);
    fill_maps(40_000);

    // a frame every 130 TQ while on offers about 3 TQ a link per cycle
    foreach (env.onus[o])
      if (env.onus[o] != null)
        foreach (env.onus[o].sources[l]) begin
          env.onus[o].sources[l].frame_gap = 130;
          env.onus[o].sources[l].on_mean = 1500;
          env.onus[o].sources[l].off_mean = 1500;
          env.onus[o].sources[l].mode = KD_SRC_ON_OFF;
        end
    env.clocks(20_000);
    restart_map_latency();
    watch.restart_stall();
    sb.rx_times.delete();
    sb.keep_rx = 1;
    env.clocks(30_000);
    spacing = report_spacing();
    stall_before = watch.stall_max;
    tb_info($sformatf("before the window: REPORT every %0.1f clocks, longest s_rpt wait %0d clocks", spacing,
                      stall_before));
    if (spacing < 28.0 || spacing > 40.0) tb_error($sformatf("REPORTs every %0.1f clocks, not about 32", spacing));

    // one discovery window of 128 frames, the next one 2^31 - 1 TQ later
    watch.restart_stall();
    read_counter(`KD_C_DISC_OPEN, opened_from);
    disc_from = sb.disc_windows;
    sw.set_param(`KD_GP_DISC_OH, 16'hffff);
    sw.set_param(`KD_GP_DISC_SPREAD, 16'hffff);
    sw.set_param(`KD_GP_DISC_PERIOD, 32'h7fff_ffff);
    commit_ok();
    do begin
      env.clocks(200);
      read_counter(`KD_C_DISC_OPEN, opened);
    end while (opened == opened_from && !test_done);
    reports_from = sb.reports_seen;
    env.clocks(20_000);
    stall_during = watch.stall_max;
    tb_info($sformatf("discovery window placed, %0d REPORTs taken behind it, longest s_rpt wait %0d clocks",
                      sb.reports_seen - reports_from, stall_during));
    if (sb.reports_seen - reports_from < 100) tb_error("too few REPORTs arrived after the window was placed");

    // wait for the window to pass, then measure traffic again
    while (sb.disc_windows == disc_from && !test_done) env.clocks(1000);
    disc_start = model.disc_s;
    disc_end = model.disc_e;
    tb_info($sformatf("discovery window [%0d, %0d), %0d frames", disc_start, disc_end,
                      (disc_end - disc_start) / frame_len));
    if ((disc_end - disc_start) / frame_len < 128) tb_error("discovery window shorter than 128 frames");
    // Queues built up while the window ran would hold every grant at GMAX
    // for many cycles, so they are emptied before the maps of the first
    // windows behind it are sent.
    while (tdiff(env.tb.now, disc_end - 2000) < 0 && !test_done) env.clocks(2000);
    foreach (env.onus[o])
      if (env.onus[o] != null) foreach (env.onus[o].sources[l]) env.onus[o].sources[l].flush();
    env.clocks(30_000);
    watch.restart_stall();
    sb.rx_times.delete();
    env.clocks(20_000);
    spacing = report_spacing();
    tb_info($sformatf("after the window: REPORT every %0.1f clocks, longest s_rpt wait %0d clocks", spacing,
                      watch.stall_max));
    frame_summary(test_name);
    report_map_latency(test_name);
    if (spacing < 28.0 || spacing > 40.0) tb_error($sformatf("REPORTs every %0.1f clocks after the window", spacing));
    if (stall_before > 16 || watch.stall_max > 16)
      tb_error($sformatf("s_rpt held a record %0d and %0d clocks before and after the window, above 16", stall_before,
                         watch.stall_max));
    if (stall_during > search_max + 16)
      tb_error($sformatf("s_rpt held a record %0d clocks once the window was placed, above the frame search bound %0d and 16",
                         stall_during, search_max));
    foreach (model.count[i])
      if ((i == `KD_C_DROP_TOKEN || i == `KD_C_DROP_WINDOW || i == `KD_C_DROP_STATE || i == `KD_C_DROP_LLID ||
           i == `KD_C_DROP_DRIFT || i == `KD_C_DROP_MALF) && model.count[i] != 0)
        tb_error($sformatf("counter %0d is %0d, a REPORT was dropped", i, model.count[i]));
    if (frames.late_maps != 0) tb_error("a map was late");
    expect_traffic(2000);
  endtask

  function real report_spacing();
    kd_scoreboard sb = env.scoreboard;
    if (sb.rx_times.size() < 2) return 0;
    return 16.0 / 3.0 * tdiff(sb.rx_times[$], sb.rx_times[0]) / (sb.rx_times.size() - 1);
  endfunction
endclass

// DROP_TOKEN AGAINST DROP_WINDOW
// One backlogged link. In each round a copy of its real REPORT, one byte
// longer, is sent a chosen number of clocks after it, so the sweep runs from
// before the placement of the next window to after its GATE is presented.
// The copy's receive time lies in the window just closed and outside the
// next one, so a token read with the old window would grant it. It must count once, as
// DROP_TOKEN or DROP_WINDOW, none is granted, the outcome may change only
// once over the sweep, and one taken after the GATE was presented must count
// DROP_WINDOW. In the framed build the map entry leaves frames after the
// placement, so every other round is sent 0 to 23 clocks after the entry.
class kd_test_drop_token_window extends kd_test_alloc;
  kd_port_watch watch;
  int           rounds;

  function new(kd_env env);
    super.new(env);
    rounds = framed_build ? 48 : 72;
    watchdog_cycles = framed_build ? 3_000_000 : 2_000_000;
  endfunction

  function int offset_of(int round);
    if (framed_build) return (round % 2 == 1) ? round / 2 : 2 * (round / 2);
    return (round < 64) ? round : 64 + 8 * (round - 63);
  endfunction

  task automatic body();
    int offsets[$];
    int distance[$];
    bit windowed[$];
    bit [31:0] token_seen;
    bit [31:0] window_seen;
    int latest_token = -100_000;
    int earliest_window = 100_000;
    int tokens = 0;
    int windows = 0;
    watch = new(env);
    watch.link = 0;
    fork
      watch.run();
    join_none

    set_timing(50, 200, 100, 64);
    sw.set_param(`KD_GP_GMAX, 60);
    setup_links(1, 1, 100, 100, KD_SRC_BACKLOG);
    if (framed_build) begin
      sw.set_param(`KD_GP_FRAME_LEN, `KD_FRAME_LEN_MIN);
      sw.set_param(`KD_GP_MAP_LEAD, 200 + 64 + 16);
      commit_ok();
      enable();
    end else begin
      enable();
      commit_ok();
    end
    wait_active(1, 400_000);
    env.clocks(5_000);
    read_counter(`KD_C_DROP_TOKEN, token_seen);
    read_counter(`KD_C_DROP_WINDOW, window_seen);

    for (int round = 0; round < rounds && !test_done; round++) begin
      int offset = offset_of(round);
      bit after_entry = framed_build && round % 2 == 1;
      int unsigned reports_from = watch.link_reports;
      int unsigned windows_from;
      int unsigned gates_from = env.scoreboard.gates_per_link[0];
      int unsigned model_token = model.count[`KD_C_DROP_TOKEN];
      int unsigned model_window = model.count[`KD_C_DROP_WINDOW];
      bit [31:0] token_now;
      bit [31:0] window_now;
      bit [127:0] record = 0;
      bit gate_left;
      longint unsigned waited = 0;

      while (watch.link_reports == reports_from && waited < 100_000) begin
        @(negedge env.tb.clk);
        waited++;
      end
      windows_from = watch.link_windows;
      if (after_entry)
        while (watch.link_windows == windows_from && waited < 200_000) begin
          @(negedge env.tb.clk);
          waited++;
        end
      env.clocks(offset);
      record = watch.link_report;
      record[`KD_R_QBYTES] = record[`KD_R_QBYTES] + 1;
      watch.marked = record;
      watch.marked_seen = 0;
      begin
        kd_upstream item = new();
        item.record = record;
        item.arrival = env.tb.now;
        env.mac.raw.push_back(item);
      end
      waited = 0;
      while ((!watch.marked_seen || watch.link_windows == windows_from) && waited < 200_000) begin
        @(negedge env.tb.clk);
        waited++;
      end
      gate_left = model.count[`KD_C_DROP_WINDOW] != model_window;
      env.clocks(40);
      read_counter(`KD_C_DROP_TOKEN, token_now);
      read_counter(`KD_C_DROP_WINDOW, window_now);
      if (!watch.marked_seen || watch.link_windows == windows_from) begin
        tb_error($sformatf("round %0d: the REPORT or the next GATE never appeared", round));
        break;
      end

      // counted once, as one of the two
      if ((token_now - token_seen) + (window_now - window_seen) != 1) begin
        tb_error($sformatf("round %0d: DROP_TOKEN rose by %0d and DROP_WINDOW by %0d", round, token_now - token_seen,
                           window_now - window_seen));
      end else begin
        bit window_count = window_now != window_seen;
        int d = int'(watch.marked_clock) - int'(watch.link_window_clock);
        offsets.push_back(offset);
        distance.push_back(d);
        windowed.push_back(window_count);
        // The model awaits the window only once its GATE has left, so it
        // counts DROP_TOKEN before that. The block may already judge the
        // REPORT against the placed window.
        if (window_count && !gate_left) begin
          model.count[`KD_C_DROP_TOKEN]--;
          model.bump(`KD_C_DROP_WINDOW);
        end else if (!window_count && gate_left) begin
          tb_error($sformatf("round %0d: DROP_TOKEN after the GATE left", round));
          model.count[`KD_C_DROP_WINDOW]--;
          model.bump(`KD_C_DROP_TOKEN);
        end
        if (d > 0 && !window_count)
          tb_error($sformatf("round %0d: REPORT taken %0d clocks after the GATE was presented counts DROP_TOKEN",
                             round, d));
        if (window_count) begin
          windows++;
          if (d < earliest_window) earliest_window = d;
        end else begin
          tokens++;
          if (d > latest_token) latest_token = d;
        end
      end
      if (env.scoreboard.gates_per_link[0] - gates_from > 1)
        tb_error($sformatf("round %0d: %0d GATEs for one REPORT", round, env.scoreboard.gates_per_link[0] - gates_from));
      token_seen = token_now;
      window_seen = window_now;
      watch.marked = 0;
    end

    // one change over the sweep, from DROP_TOKEN to DROP_WINDOW
    foreach (distance[i])
      foreach (distance[j])
        if (distance[i] < distance[j] && windowed[i] && !windowed[j]) begin
          tb_error($sformatf("DROP_WINDOW at %0d clocks from the GATE, DROP_TOKEN later at %0d", distance[i],
                             distance[j]));
          break;
        end
    tb_info($sformatf("%0d REPORTs: %0d DROP_TOKEN up to %0d clocks from the GATE, %0d DROP_WINDOW from %0d clocks",
                      distance.size(), tokens, latest_token, windows, earliest_window));
    if (tokens == 0 || windows == 0) tb_error("the sweep did not cross the placement");
    if (distance.size() == 0 || distance[$] <= 0) tb_error("no REPORT was sent after the GATE was presented");
  endtask
endclass

// REPORT TO GATE LATENCY ACROSS COMMITS
// 256 active links at one REPORT every 32 clocks, as in latency_modes. In
// limited, weighted and tiered mode in turn, commits change 1, 16 and 256
// link entries and one changes only a parameter that no level-table entry
// depends on. The change into the next mode is measured too. For every
// commit the longest s_rpt to m_gate latency of the REPORTs around it is
// printed. A commit into limited mode is checked against 96 clocks, and one
// into weighted or tiered mode against 96 clocks plus the hold the
// specification states for it.
class kd_test_commit_latency extends kd_test_alloc;
  string labels[$];
  int    figures[$];

  function new(kd_env env);
    super.new(env);
    onu_params = '{guard: 1, report: 2, laser_on: 1, laser_off: 0, sync: 0};
    watchdog_cycles = 5_000_000;
  endfunction

  task automatic body();
    int modes[3] = '{`KD_MODE_LIMITED, `KD_MODE_WEIGHTED, `KD_MODE_TIERED};
    kd_scoreboard sb = env.scoreboard;
    set_timing(30, 110, 100, 64);
    sw.set_param(`KD_GP_MODE, `KD_MODE_LIMITED);
    sw.set_param(`KD_GP_BUDGET, 256 * 6);
    sw.set_param(`KD_GP_GMAX, 6);
    sw.set_param(`KD_GP_QSCALE, 40);
    setup_links(256, 2, 40, 100, KD_SRC_SILENT);
    for (int l = 0; l < 256; l++) sw.write_link(l, random_sla(l, l / 2, 1, 2, 4));
    bring_up_quiet(256, 4_000_000);
    traffic(`KD_MODE_LIMITED);
    env.clocks(20_000);

    foreach (modes[m]) begin
      int sizes[3] = '{1, 16, 256};
      mode = modes[m];
      if (m > 0) begin
        sw.set_param(`KD_GP_MODE, mode);
        if (m == 1) sw.set_param(`KD_GP_BUDGET, 768);
        traffic(mode);
        measure($sformatf("mode %0d, change into it", mode));
      end
      sb.rx_times.delete();
      sb.keep_rx = 1;
      foreach (sizes[k]) begin
        int first = pick.range(0, 256 - sizes[k]);
        for (int l = first; l < first + sizes[k]; l++) sw.write_link(l, random_sla(l, l / 2, 1, 2, 4));
        measure($sformatf("mode %0d, %0d links written", mode, sizes[k]));
      end
      if (mode == `KD_MODE_LIMITED) begin
        sw.set_param(`KD_GP_LOOKAHEAD, model.gp(`KD_GP_LOOKAHEAD) - 1);
        measure($sformatf("mode %0d, LOOKAHEAD only", mode));
      end else begin
        sw.set_param(`KD_GP_GMAX, (model.gp(`KD_GP_GMAX) == 6) ? 5 : 6);
        measure($sformatf("mode %0d, GMAX only", mode));
      end
      check_rate(mode);
      sb.keep_rx = 0;
    end

    foreach (labels[i])
      if (figures[i] > 96)
        tb_info($sformatf("missed target: %s, REPORT to GATE %0d clocks, %0d over 96", labels[i], figures[i],
                          figures[i] - 96));
    grant_summary("commit_latency");
  endtask

  // Limited mode offers about 3 TQ a link per 1536-TQ cycle. The other modes
  // offer more than B, and the level holds the grants to 3 TQ on average.
  function void traffic(int traffic_mode);
    for (int l = 0; l < 256; l++) begin
      kd_source source = source_of(l);
      source.frame_gap = (traffic_mode == `KD_MODE_LIMITED) ? 130 : 24;
      source.on_mean = 1500;
      source.off_mean = 1500;
      source.mode = KD_SRC_ON_OFF;
    end
  endfunction

  // Hold of the request held at a commit point for n links whose key the
  // commit changes, from Latency and throughput in the interface specification.
  function int unsigned stated_hold(int n);
    return (n == 0) ? 3 : 8 + 4 * n;
  endfunction

  // Links whose level-table key differs between the active and the shadow
  // values: weight, enable, F, A and P where tiered mode makes them count, and
  // MIN_GRANT where it lies above the link's F. A FREE link counts as changed.
  function int changed_keys();
    bit [31:0] old_grant = model.gp_active[`KD_GP_MIN_GRANT];
    bit [31:0] new_grant = model.gp_shadow[`KD_GP_MIN_GRANT];
    bit old_tiered = model.gp_active[`KD_GP_MODE] == `KD_MODE_TIERED;
    bit new_tiered = model.gp_shadow[`KD_GP_MODE] == `KD_MODE_TIERED;
    int n = 0;
    foreach (model.link_active[l]) begin
      kd_link_entry_t a = model.link_active[l];
      kd_link_entry_t b = model.link_shadow[l];
      bit [71:0] old_sla = old_tiered ? {a.f, a.a, a.p} : 72'd0;
      bit [71:0] new_sla = new_tiered ? {b.f, b.a, b.p} : 72'd0;
      bit [23:0] old_f = old_sla[71:48];
      bit [23:0] new_f = new_sla[71:48];
      if (model.state[l] == `KD_ST_FREE || a.weight != b.weight || a.enable != b.enable || old_sla != new_sla ||
          (old_grant != new_grant && (old_grant > old_f || new_grant > new_f)))
        n++;
    end
    return n;
  endfunction

  task automatic measure(string label);
    kd_scoreboard sb = env.scoreboard;
    int changed = changed_keys();
    bit limited = model.gp_shadow[`KD_GP_MODE] == `KD_MODE_LIMITED;
    int unsigned bound = limited ? 96 : 96 + stated_hold(changed);
    sb.latency_max = 0;
    sb.latency_sum = 0;
    sb.latency_count = 0;
    commit_ok();
    env.clocks(4_000);
    tb_info($sformatf("commit latency, %s: %0d keys changed, %0d GATEs, latency max %0d clocks, mean %0d, bound %0d",
                      label, changed, sb.latency_count, sb.latency_max,
                      sb.latency_count ? sb.latency_sum / sb.latency_count : 0, bound));
    labels.push_back(label);
    figures.push_back(sb.latency_max);
    if (sb.latency_count < 50) tb_error($sformatf("%s: too few GATEs measured", label));
    if (sb.latency_max > bound && limited)
      tb_error($sformatf("%s: s_rpt to m_gate latency %0d clocks, above 96", label, sb.latency_max));
    else if (sb.latency_max > bound)
      tb_error($sformatf("%s: s_rpt to m_gate latency %0d clocks, above 96 plus the stated hold of %0d", label,
                         sb.latency_max, stated_hold(changed)));
    env.clocks(4_000);
  endtask

  function void check_rate(int rate_mode);
    kd_scoreboard sb = env.scoreboard;
    real spacing = (sb.rx_times.size() > 1) ?
                   16.0 / 3.0 * tdiff(sb.rx_times[$], sb.rx_times[0]) / (sb.rx_times.size() - 1) : 0;
    tb_info($sformatf("mode %0d: REPORT every %0.1f clocks", rate_mode, spacing));
    if (spacing < 28.0 || spacing > 40.0) tb_error($sformatf("REPORTs every %0.1f clocks, not about 32", spacing));
  endfunction
endclass

// TEST SELECTION
function automatic kd_test_base create_test_timeline(string name, kd_env env);
  case (name)
    "time_load_presented": begin kd_test_time_load_presented t = new(env); return t; end
    "long_window":         begin kd_test_long_window t = new(env); return t; end
    "drop_token_window":   begin kd_test_drop_token_window t = new(env); return t; end
    "commit_latency":      begin kd_test_commit_latency t = new(env); return t; end
    default:               return create_test_alloc(name, env);
  endcase
endfunction
