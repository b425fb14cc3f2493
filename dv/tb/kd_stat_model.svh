// One window-use update, for the interval sums
typedef struct {
  bit [31:0]   now;
  int unsigned link;
  int unsigned quanta;  // used plus wasted
  int unsigned used;
} kd_stat_use_t;

// STATISTICS MODEL
// Per-link granted, used and wasted quanta, polling cycle openings and the
// window-use updates behind the utilization interval. Amounts are taken when
// the scoreboard sees the presentation, match or retirement that causes them.
class kd_stat_model;
  localparam longint unsigned CNT_MAX = (64'd1 << `KD_STAT_CNT_W) - 1;

  // PER-LINK COUNTERS
  longint unsigned granted[`KD_NLINK];
  longint unsigned used[`KD_NLINK];
  longint unsigned wasted[`KD_NLINK];
  int unsigned     matched_windows;
  int unsigned     capped_windows;      // segments that reported more than the grant
  int unsigned     wasted_windows;      // retired without a segment

  // POLLING CYCLE
  // Each opening is known as a range of now. A REPORT opens within 3 TQ of
  // its s_rpt transfer (16 clocks at three ticks per 16 clocks). A re-poll
  // opens at a clock that the ports do not show, so its range is wider.
  int unsigned     report_slack = 3;
  int unsigned     repoll_early = 2;
  int unsigned     repoll_late = 8;
  bit              have_opening;        // an opening since the last restart
  bit [31:0]       open_low;
  bit [31:0]       open_high;
  bit              have_time;
  longint          last_low;
  longint          last_high;
  longint          min_low;
  longint          min_high;
  longint          max_low;
  longint          max_high;
  int unsigned     openings;
  int unsigned     repoll_openings;
  int unsigned     ambiguous;           // openings whose order against another request is not visible
  int unsigned     late_requests;       // re-polls learned only after the fact, at a time not known
  bit [31:0]       last_report_now;
  bit [31:0]       last_repoll_now;
  bit              report_seen;
  bit              repoll_seen;
  int unsigned     order_window = 12;   // TQ within which the intake order is not visible

  // UTILIZATION
  bit              log_enable;
  kd_stat_use_t    use_log[$];

  function new();
    reset();
  endfunction

  function void reset();
    clear();
    report_seen = 0;
    repoll_seen = 0;
    use_log.delete();
  endfunction

  // CNT_CLEAR
  function void clear();
    foreach (granted[i]) begin
      granted[i] = 0;
      used[i] = 0;
      wasted[i] = 0;
    end
    matched_windows = 0;
    capped_windows = 0;
    wasted_windows = 0;
    clear_cycles();
  endfunction

  function void clear_cycles();
    restart();
    have_time = 0;
    openings = 0;
    repoll_openings = 0;
    ambiguous = 0;
    late_requests = 0;
  endfunction

  // Reset, CNT_CLEAR, a time load and a rise of CTRL.ENABLE
  function void restart();
    have_opening = 0;
  endfunction

  function longint unsigned add48(longint unsigned a, longint unsigned b);
    return (a + b > CNT_MAX) ? CNT_MAX : a + b;
  endfunction

  // AMOUNTS
  function void present(int link, int unsigned quanta, bit [31:0] now);
    granted[link] = add48(granted[link], quanta);
  endfunction

  function void match(int link, int unsigned reported, int unsigned quanta, bit [31:0] now);
    int unsigned taken = (reported < quanta) ? reported : quanta;
    matched_windows++;
    if (reported > quanta) capped_windows++;
    used[link] = add48(used[link], taken);
    wasted[link] = add48(wasted[link], quanta - taken);
    if (log_enable) use_log.push_back('{now: now, link: link, quanta: quanta, used: taken});
  endfunction

  function void retire_unmatched(int link, int unsigned quanta, bit [31:0] now);
    wasted_windows++;
    wasted[link] = add48(wasted[link], quanta);
    if (log_enable) use_log.push_back('{now: now, link: link, quanta: quanta, used: 0});
  endfunction

  // CYCLE OPENINGS
  function void request(bit [31:0] now, bit from_report, bit opens);
    bit close = 0;
    if (from_report && repoll_seen && tdiff(now, last_repoll_now) <= int'(order_window)) close = 1;
    if (!from_report && report_seen && tdiff(now, last_report_now) <= int'(order_window)) close = 1;
    if (from_report) begin
      report_seen = 1;
      last_report_now = now;
    end else begin
      repoll_seen = 1;
      last_repoll_now = now;
    end
    if (close) ambiguous++;
    if (opens) opening(now, from_report);
  endfunction

  function void opening(bit [31:0] now, bit from_report);
    bit [31:0] low = from_report ? now : now - repoll_early;
    bit [31:0] high = from_report ? now + report_slack : now + repoll_late;
    openings++;
    if (!from_report) repoll_openings++;
    if (have_opening) begin
      longint span_low = tdiff(low, open_high);
      longint span_high = tdiff(high, open_low);
      if (span_low < 0) span_low = 0;
      last_low = span_low;
      last_high = span_high;
      if (!have_time) begin
        min_low = span_low;
        min_high = span_high;
        max_low = span_low;
        max_high = span_high;
      end else begin
        if (span_low < min_low) min_low = span_low;
        if (span_high < min_high) min_high = span_high;
        if (span_low > max_low) max_low = span_low;
        if (span_high > max_high) max_high = span_high;
      end
      have_time = 1;
    end
    have_opening = 1;
    open_low = low;
    open_high = high;
  endfunction

  // Returns "" when the block's cycle figures fit the model.
  function string check_cycles(bit [31:0] last, bit [31:0] shortest, bit [31:0] longest, bit [31:0] count,
                               bit count_exact);
    string error = "";
    if (!have_time) begin
      if (last != 0 || shortest != 32'hffff_ffff || longest != 0)
        error = $sformatf("cycle figures %0d, 0x%08x, %0d before any cycle time", last, shortest, longest);
    end else if (last < last_low || last > last_high) begin
      error = $sformatf("CYCLE_LAST %0d outside [%0d, %0d]", last, last_low, last_high);
    end else if (shortest < min_low || shortest > min_high) begin
      error = $sformatf("CYCLE_MIN %0d outside [%0d, %0d]", shortest, min_low, min_high);
    end else if (longest < max_low || longest > max_high) begin
      error = $sformatf("CYCLE_MAX %0d outside [%0d, %0d]", longest, max_low, max_high);
    end
    if (error == "" && count_exact && count != 32'(openings))
      error = $sformatf("CYCLE_COUNT %0d, model %0d", count, openings);
    if (error == "" && !count_exact &&
        (longint'(count) < longint'(openings) - ambiguous || longint'(count) > longint'(openings) + ambiguous))
      error = $sformatf("CYCLE_COUNT %0d, model %0d +- %0d", count, openings, ambiguous);
    return error;
  endfunction

  // INTERVAL SUMS
  // Sums of the window-use updates logged in [from, to), and the part of
  // them within band TQ of either end, where the block may count an update
  // on the other side.
  function void interval_sum(bit [31:0] from, bit [31:0] to, int unsigned band, output longint unsigned total,
                             output longint unsigned total_used, output longint unsigned edge_total,
                             output longint unsigned edge_used);
    total = 0;
    total_used = 0;
    edge_total = 0;
    edge_used = 0;
    foreach (use_log[i]) begin
      bit counted = tdiff(use_log[i].now, from) >= 0 && tdiff(use_log[i].now, to) < 0;
      bit close = (tdiff(use_log[i].now, from) >= -int'(band) && tdiff(use_log[i].now, from) <= int'(band)) ||
                  (tdiff(use_log[i].now, to) >= -int'(band) && tdiff(use_log[i].now, to) <= int'(band));
      if (counted) begin
        total += use_log[i].quanta;
        total_used += use_log[i].used;
      end
      if (close) begin
        edge_total += use_log[i].quanta;
        edge_used += use_log[i].used;
      end
    end
  endfunction
endclass
