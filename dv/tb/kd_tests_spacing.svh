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
  task automatic shift_segments();
    kd_rand rng = rand_stream(test_seed, 77);
    forever begin
      kd_upstream moved[$];
      @(negedge env.tb.clk);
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
      end
      foreach (moved[k]) begin
        int shift = (shift_edge > 0) ? shift_edge - int'(rng.range(0, 2)) : 0;
        if (shift_edge > 0 && shift == shift_edge) edge_shifts++;
        if (rng.chance(500)) shift = -shift;
        moved[k].arrival += shift;
        moved[k].burst_end += shift;
        moved[k].record[`KD_B_START] = moved[k].arrival;
        moved[k].record[`KD_B_END] = moved[k].burst_end;
        moved[k].injected = 1;
        shifted++;
        env.mac.push_burst(moved[k]);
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

// RX_TOLERANCE RAISED UNDER TRAFFIC
// Windows placed before the commit keep the spacing of the old value, so
// segments stay exactly on time until those windows have retired. Every
// segment then moves to the edges of the new value.
class kd_test_bmon_spacing_raise extends kd_test_bmon_spacing;
  int unsigned raised = 12;

  function new(kd_env env);
    super.new(env);
  endfunction

  task automatic body();
    bit [31:0] retired_by;
    bring_up_links();
    fork
      shift_segments();
    join_none
    env.clocks(5_000);
    run_rounds($sformatf("RX_TOLERANCE %0d", model.gp(`KD_GP_RX_TOL)));

    shift_edge = 0;
    shifting = 1;
    sw.set_param(`KD_GP_RX_TOL, raised);
    commit_ok();
    retired_by = env.scoreboard.bmon.latest_end() + model.gp(`KD_GP_MISS_TMO) + 200;
    while (tdiff(env.tb.now, retired_by) < 0) env.clocks(50);
    shift_edge = raised;
    run_rounds($sformatf("RX_TOLERANCE raised to %0d", raised));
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
