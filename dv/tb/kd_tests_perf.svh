// SCALED TIMES
// A time of the reference paper in microseconds, divided by the scale and
// rounded half up to whole 16 ns quanta.
function automatic int unsigned scaled_tq(real us, int unsigned scale);
  return $rtoi(us * 1000.0 / 16.0 / scale + 0.5);
endfunction

// LEAST-SQUARES LINES
function automatic void fit_line(real x[$], real y[$], int first, int last, output real slope,
                                 output real offset, output real sse);
  real count = last - first + 1;
  real sx = 0;
  real sy = 0;
  real sxx = 0;
  real sxy = 0;
  for (int i = first; i <= last; i++) begin
    sx += x[i];
    sy += y[i];
    sxx += x[i] * x[i];
    sxy += x[i] * y[i];
  end
  slope = (count * sxx == sx * sx) ? 0 : (count * sxy - sx * sy) / (count * sxx - sx * sx);
  offset = (sy - slope * sx) / count;
  sse = 0;
  for (int i = first; i <= last; i++) begin
    real residual = y[i] - slope * x[i] - offset;
    sse += residual * residual;
  end
endfunction

// Two lines, one through the points below a split and one through the points
// from it on. The split with the smaller total squared residual wins, and
// the knee is where its two lines cross.
function automatic real knee_of(real x[$], real y[$], int min_side, output real low_slope,
                                output real high_slope);
  real best = -1;
  real knee = 0;
  low_slope = 0;
  high_slope = 0;
  for (int split = min_side; split <= x.size() - min_side; split++) begin
    real a1, b1, e1, a2, b2, e2;
    fit_line(x, y, 0, split - 1, a1, b1, e1);
    fit_line(x, y, split, x.size() - 1, a2, b2, e2);
    if ((best < 0 || e1 + e2 < best) && a1 != a2) begin
      best = e1 + e2;
      knee = (b2 - b1) / (a1 - a2);
      low_slope = a1;
      high_slope = a2;
    end
  end
  return knee;
endfunction

// PERFORMANCE BASE
// Link i sits alone on ONU i. Link 0 is the paper's ONU1 and is backlogged,
// and links 1 to 15 share the load rho at a constant byte rate.
class kd_test_perf extends kd_test_base;
  int unsigned links = 16;
  int unsigned scale = 1;
  int unsigned gmax;
  int unsigned guard;
  int unsigned report;
  int unsigned rtt;                  // link 0
  int unsigned rtt_low;              // links 1 and up
  int unsigned rtt_high;
  int unsigned budget;
  int unsigned warmup = 2;
  int unsigned first_warmup = 5;     // from idle links to the highest load
  int unsigned cycles = 4;
  real         granted;
  real         used;
  real         cycle_tq;
  real         carried;              // granted to links 1 and up, fraction of the time
  real         sweep_rho[$];
  real         sweep_carried[$];
  real         sweep_util[$];
  real         sweep_cycle[$];

  function new(kd_env env);
    super.new(env);
  endfunction

  // Paper times in microseconds, scaled and rounded.
  function void paper_times(real gmax_us, real guard_us, real rtt_us);
    gmax = scaled_tq(gmax_us, scale);
    guard = scaled_tq(guard_us, scale);
    report = scaled_tq(0.512, scale);
    rtt = scaled_tq(rtt_us, scale);
    onu_params = '{guard: 16'(guard), report: 16'(report), laser_on: 0, laser_off: 0, sync: 0};
  endfunction

  task automatic setup(int mode);
    bit [7:0] weight = 8'(env.rng.range(1, 255));
    sw.set_param(`KD_GP_MODE, mode);
    sw.set_param(`KD_GP_GMAX, gmax);
    sw.set_param(`KD_GP_BUDGET, budget);
    sw.set_param(`KD_GP_RTT_MIN, rtt_low - 16);
    sw.set_param(`KD_GP_RTT_MAX, umax(rtt, rtt_high) + 16);
    for (int i = 0; i < links; i++) begin
      kd_source source = new(rand_stream(test_seed, 1000 + i), KD_SRC_SILENT);
      kd_link_entry_t entry = link_entry(i, i);
      void'(env.onu(i, (i == 0) ? rtt : env.rng.range(rtt_low, rtt_high), onu_params));
      sw.write_onu(i, onu_params);
      env.onus[i].add_link(i, entry.llid, source);
      entry.weight = weight;
      sw.write_link(i, entry);
    end
    enable();
    commit_ok();

    // Traffic starts once every link is ranged, so ranging does not wait
    // behind full cycles.
    wait_active(links, 1_500_000);
    env.onus[0].sources[0].limit_bytes = 64'(budget) * 40 + 100_000;
    env.onus[0].sources[0].mode = KD_SRC_BACKLOG;
    for (int i = 1; i < links; i++) env.onus[i].sources[i].mode = KD_SRC_RATE;
  endtask

  // Load offered by links 1 to 15 together, as a fraction of the link rate
  // with preamble and gap counted.
  function void set_load(real rho);
    real bytes_per_tq = 65536.0 / model.gp(`KD_GP_QSCALE);
    for (int i = 1; i < links; i++) env.onus[i].sources[i].rate = rho / (links - 1) * bytes_per_tq;
  endfunction

  // Granted and used data time over elapsed time on the receive timeline,
  // over whole cycles of link 0 after the warm-up.
  task automatic measure(longint unsigned limit);
    kd_scoreboard sb = env.scoreboard;
    longint unsigned waited = 0;
    sb.util_link = 0;
    sb.util_started = 0;
    sb.util_cycles = 0;
    sb.util_enable = 1;
    while (sb.util_cycles < warmup && waited < limit) begin
      env.clocks(200);
      waited += 200;
    end
    sb.util_grant = 0;
    sb.util_used = 0;
    sb.util_own = 0;
    sb.util_time = 0;
    sb.util_cycles = 0;
    sb.util_rtt_starts = 0;
    while (sb.util_cycles < cycles && waited < limit) begin
      env.clocks(200);
      waited += 200;
    end
    sb.util_enable = 0;
    if (sb.util_cycles < cycles) begin
      tb_error($sformatf("only %0d of %0d cycles measured within %0d clocks", sb.util_cycles, cycles, limit));
      granted = 0;
      used = 0;
      cycle_tq = 0;
      carried = 0;
      return;
    end
    granted = 100.0 * sb.util_grant / sb.util_time;
    used = 100.0 * (real'(sb.util_used) * model.gp(`KD_GP_QSCALE) / 65536.0) / sb.util_time;
    cycle_tq = real'(sb.util_time) / sb.util_cycles;
    carried = real'(sb.util_grant - sb.util_own) / sb.util_time;
  endtask

  // Points run from the highest load down. A source then enters each
  // point in the middle of a frame interval, as in steady state, which a
  // source started afresh at a low rate would not be for several cycles.
  task automatic sweep(real points[$], longint unsigned limit);
    int unsigned normal_warmup = warmup;
    points.rsort();
    foreach (points[k]) begin
      set_load(points[k]);
      warmup = (k == 0) ? first_warmup : normal_warmup;
      measure(limit);
      sweep_rho.push_front(points[k]);
      sweep_carried.push_front(carried);
      sweep_util.push_front(granted);
      sweep_cycle.push_front(cycle_tq);
      tb_info($sformatf("rho %0.3f: carried %0.3f, granted %0.2f%%, used %0.2f%%, cycle %0.0f TQ", points[k],
                        carried, granted, used, cycle_tq));
    end
  endtask
endclass

// UTILIZATION, P2
// One backlogged link and 15 idle ones in weighted mode, so the backlogged
// link gets the whole budget N x Gmax. At scale 16 every RTT plus GATE_LEAD
// and the pipeline (290 TQ at most) stays below the 15 idle windows and one
// guard that follow the backlogged link's REPORT (350 TQ), so SEI sets every
// start and the fixed delays cannot reach the figure.
class kd_test_util_p2 extends kd_test_perf;
  function new(kd_env env);
    super.new(env);
    scale = 16;
    paper_times(125.0, 5.0, 20.0);
    budget = links * gmax;
    rtt_low = 50;
    rtt_high = 200;
    rtt = env.rng.range(rtt_low, rtt_high);
    cycles = 3;
    watchdog_cycles = 3_000_000;
  endfunction

  task automatic body();
    real target = 100.0 * budget / (budget + links * (report + guard));
    kd_util_probe probe = new(env);
    sw.set_param(`KD_GP_GATE_LEAD, 72);
    sw.set_param(`KD_GP_MAC_MARGIN, 64);
    env.sink.stall_permille = 4;
    setup(`KD_MODE_WEIGHTED);
    set_load(0.0);
    fork
      probe.run(0, budget + links * (report + guard), 3);
    join_none
    measure(1_500_000);
    probe.wait_done();
    tb_info($sformatf("P2 utilization over %0d cycles (s = %0d, B = %0d, r = %0d, g = %0d): granted %0.2f%%, used %0.2f%%, target %0.2f%%",
                      env.scoreboard.util_cycles, scale, budget, report, guard, granted, used, target));
    if (granted < target - 0.5 || granted > target + 0.5)
      tb_error($sformatf("utilization %0.2f%% outside %0.2f%% +- 0.5", granted, target));
    if (env.scoreboard.util_rtt_starts != 0)
      tb_error($sformatf("%0d measured windows of link 0 started at now + GATE_LEAD + RTT, not at SEI",
                         env.scoreboard.util_rtt_starts));
    probe.judge(granted);
  endtask
endclass

// UTILIZATION KNEE, LIMITED
// RTT 100 us, g 1 us, scale 8. The knee target is the paper's threshold
// recomputed from the rounded quanta. The fixed delay e (pipeline, GATE_LEAD,
// less the REPORT's own length, because the REPORT is received from its
// first quantum) is read from the cycle length below the knee, and the knee
// shift it causes must stay below a fifth of the 0.02 tolerance. Each point
// is measured over two cycles after its warm-up. The carried load is read
// over the same cycles as the utilization, so how the frames fall moves a
// point along the curve and not off it.
class kd_test_knee_limited extends kd_test_perf;
  function new(kd_env env);
    super.new(env);
    scale = 8;
    paper_times(125.0, 1.0, 100.0);
    budget = links * gmax;
    rtt_low = rtt / 2;
    rtt_high = rtt;
    cycles = 2;
    watchdog_cycles = 4_000_000;
  endfunction

  function real threshold(real delay);
    real value = (delay - real'(links - 1) * report - real'(links) * guard) / (gmax + report + delay);
    return (value > 0) ? value : 0;
  endfunction

  function real paper_util(real rho, real delay);
    if (rho <= threshold(delay)) return 100.0 * (real'(gmax) / (gmax + report + delay) + rho);
    return 100.0 * (gmax + rho * links * (report + guard)) / (gmax + links * (report + guard));
  endfunction

  task automatic body();
    real points[$] = '{0.06, 0.14, 0.22, 0.30, 0.42, 0.51, 0.60};
    real target = threshold(rtt);
    real high_expected = real'(links) * (report + guard) / (gmax + links * (report + guard));
    real knee;
    real low_slope;
    real high_slope;
    real extra = 0;
    int extra_count = 0;
    real shift;

    sw.set_param(`KD_GP_GATE_LEAD, 10);
    sw.set_param(`KD_GP_MAC_MARGIN, 2);
    env.sink.stall_permille = 4;
    env.sink.stall_max = 4;
    setup(`KD_MODE_LIMITED);
    sweep(points, 400_000);

    knee = knee_of(sweep_carried, sweep_util, 3, low_slope, high_slope);
    foreach (sweep_carried[k])
      if (sweep_carried[k] < knee - 0.03) begin
        extra += sweep_cycle[k] - (gmax + report + rtt);
        extra_count++;
      end
    if (extra_count > 0) extra /= extra_count;
    shift = threshold(rtt + extra) - target;

    tb_info($sformatf("knee_limited: s = %0d, Gmax %0d, r %0d, g %0d, RTT %0d TQ", scale, gmax, report, guard, rtt));
    tb_info("  offered  carried  measured  paper (19)");
    foreach (sweep_rho[k])
      tb_info($sformatf("    %0.3f    %0.3f   %6.2f%%    %6.2f%%", sweep_rho[k], sweep_carried[k], sweep_util[k],
                        paper_util(sweep_carried[k], rtt)));
    tb_info($sformatf("knee %0.4f, paper (18) %0.4f; branch slopes %0.3f and %0.3f, expected 1 and %0.3f",
                      knee, target, low_slope / 100.0, high_slope / 100.0, high_expected));
    tb_info($sformatf("fixed delay %0.1f TQ below the knee, which moves the threshold by %0.4f", extra, shift));

    if (extra_count < 2) tb_error("fewer than two points below the knee");
    if (knee < target - 0.02 || knee > target + 0.02)
      tb_error($sformatf("knee at %0.4f, paper threshold %0.4f +- 0.02", knee, target));
    if (shift > 0.004)
      tb_error($sformatf("fixed delay of %0.1f TQ moves the threshold by %0.4f, more than 0.004", extra, shift));
    if (low_slope / 100.0 < 0.85 || low_slope / 100.0 > 1.15)
      tb_error($sformatf("slope below the knee %0.3f, expected 1", low_slope / 100.0));
    if (high_slope / 100.0 < high_expected - 0.1 || high_slope / 100.0 > high_expected + 0.1)
      tb_error($sformatf("slope above the knee %0.3f, expected %0.3f", high_slope / 100.0, high_expected));
  endtask
endclass

// UTILIZATION KNEE, P2
// The limited sweep in weighted mode with B = N x Gmax, scale 32. Above the
// knee SEI sets every start, so the curve must stay within 0.5 points of the
// paper's flat branch whatever the fixed delays. Each point is measured over
// two cycles after its warm-up, because the budget fixes the cycle and the
// figure does not move with more.
class kd_test_knee_p2 extends kd_test_perf;
  function new(kd_env env);
    super.new(env);
    scale = 32;
    paper_times(125.0, 1.0, 100.0);
    budget = links * gmax;
    rtt_low = rtt / 2;
    rtt_high = rtt;
    cycles = 2;
    watchdog_cycles = 4_000_000;
  endfunction

  function real threshold();
    real value = (real'(rtt) - real'(links - 1) * report - real'(links) * guard) /
                 (budget + real'(links) * (report + guard));
    return (value > 0) ? value : 0;
  endfunction

  function real paper_util(real rho);
    if (rho <= threshold()) return 100.0 * budget * (1.0 + rho) / (budget + report + rtt);
    return 100.0 * budget / (budget + links * (report + guard));
  endfunction

  task automatic body();
    real points[$] = '{0.0, 0.015, 0.03, 0.06, 0.12, 0.24, 0.48};
    real knee;
    real low_slope;
    real high_slope;
    int checked = 0;

    sw.set_param(`KD_GP_GATE_LEAD, 10);
    sw.set_param(`KD_GP_MAC_MARGIN, 2);
    env.sink.stall_permille = 4;
    env.sink.stall_max = 4;
    setup(`KD_MODE_WEIGHTED);
    sweep(points, 300_000);

    knee = knee_of(sweep_carried, sweep_util, 2, low_slope, high_slope);
    tb_info($sformatf("knee_p2: s = %0d, B %0d, r %0d, g %0d, RTT %0d TQ", scale, budget, report, guard, rtt));
    tb_info("  offered  carried  measured  paper (23)");
    foreach (sweep_rho[k])
      tb_info($sformatf("    %0.3f    %0.3f   %6.2f%%    %6.2f%%", sweep_rho[k], sweep_carried[k], sweep_util[k],
                        paper_util(sweep_carried[k])));
    tb_info($sformatf("knee %0.4f, paper (22) %0.4f", knee, threshold()));

    foreach (sweep_rho[k])
      if (sweep_carried[k] > threshold() + 0.02) begin
        real expected = paper_util(sweep_carried[k]);
        checked++;
        if (sweep_util[k] < expected - 0.5 || sweep_util[k] > expected + 0.5)
          tb_error($sformatf("rho %0.3f: utilization %0.2f%% outside %0.2f%% +- 0.5", sweep_rho[k],
                             sweep_util[k], expected));
      end
    if (checked < 3) tb_error("fewer than three points above the knee");
  endtask
endclass

// TEST SELECTION
function automatic kd_test_base create_test_perf(string name, kd_env env);
  case (name)
    "util_p2":      begin kd_test_util_p2 t = new(env); return t; end
    "knee_limited": begin kd_test_knee_limited t = new(env); return t; end
    "knee_p2":      begin kd_test_knee_p2 t = new(env); return t; end
    default:        return create_test_recovery(name, env);
  endcase
endfunction
