// Unit testbench of kd_fair against the level table reference.
`include "kd_defs.vh"

// The model and stimulus classes live in the bench file, and lint does not follow
// class members through handles or the record fields a bench leaves unread.
/* verilator lint_off DECLFILENAME */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
// Record fields widen into the model's 64-bit arithmetic on purpose.
/* verilator lint_off WIDTHEXPAND */

`include "kd_level_model.svh"

typedef bit [`KD_FO_W-1:0] fo_t;
typedef bit [`KD_FL_W-1:0] fl_t;

localparam longint unsigned Q_MAX = (64'd1 << `KD_Q_W) - 1;
localparam longint unsigned W_MAX = (64'd1 << `KD_WEIGHT_W) - 1;

typedef enum int {
  PROFILE_RANDOM,
  PROFILE_TIE,
  PROFILE_EXTREME,
  PROFILE_ZERO_DEMAND
} profile_t;

typedef struct {
  fl_t data;
  fo_t op;
  longint accept_clock;
  bit timed;  // taken with every link live and m_lv_ready high
  int live;
  longint unsigned bases;
  longint unsigned demands;
} expect_t;

function automatic fo_t make_op(int link, longint unsigned demand, longint unsigned weight,
                                longint unsigned base, longint unsigned budget, bit search,
                                bit serve, bit new_cycle);
  fo_t op = '0;
  op[`KD_FO_LINK]   = `KD_LINK_W'(link);
  op[`KD_FO_DEMAND] = `KD_Q_W'(demand);
  op[`KD_FO_WEIGHT] = `KD_WEIGHT_W'(weight);
  op[`KD_FO_BASE]   = `KD_Q_W'(base);
  op[`KD_FO_BUDGET] = `KD_Q_W'(budget);
  op[`KD_FO_SEARCH] = search;
  op[`KD_FO_SERVE]  = serve;
  op[`KD_FO_NEWCYC] = new_cycle;
  return op;
endfunction

function automatic string op_text(fo_t op);
  string text = $sformatf(
      "link %0d D %0d w %0d base %0d budget %0d",
      op[`KD_FO_LINK],
      op[`KD_FO_DEMAND],
      op[`KD_FO_WEIGHT],
      op[`KD_FO_BASE],
      op[`KD_FO_BUDGET]
  );
  if (op[`KD_FO_SEARCH]) text = {text, " SEARCH"};
  if (op[`KD_FO_SERVE]) text = {text, " SERVE"};
  if (op[`KD_FO_NEWCYC]) text = {text, " NEWCYC"};
  return text;
endfunction

// STIMULUS
class kd_fair_stim;
  profile_t profile = PROFILE_RANDOM;
  int pool[$];
  int search_pct = 50;
  int zero_pct = 5;
  int serve_pct = 40;
  int newcyc_pct = 3;
  int fit_pct = 15;  // budgets at or above every demand
  int starve_pct = 10;  // budgets at or below the bases
  int near_pct = 25;  // budgets next to the level at which one link saturates
  longint unsigned base_max = 2000;
  longint unsigned tie_step = 3;  // demand per unit of weight shared by tied links

  function void choose_pool(int count);
    int order[$];
    for (int i = 0; i < `KD_NLINK; i++) order.push_back(i);
    order.shuffle();
    pool.delete();
    for (int i = 0; i < count; i++) pool.push_back(order[i]);
  endfunction

  // Demand with a uniform number of bits, so small and large values are equally common
  static function longint unsigned spread();
    int bits = $urandom_range(`KD_Q_W, 0);
    longint unsigned value = {$urandom, $urandom};
    return value & ((64'd1 << bits) - 1);
  endfunction

  static function longint unsigned umin(longint unsigned a, longint unsigned b);
    return (a < b) ? a : b;
  endfunction

  static function longint unsigned below(longint unsigned top);
    return {$urandom, $urandom} % (top + 1);
  endfunction

  function void entry(output longint unsigned demand, output longint unsigned weight,
                      output longint unsigned base);
    int pick = $urandom_range(99, 0);
    weight = $urandom_range(int'(W_MAX), 1);
    demand = spread();
    base   = below(base_max);
    case (profile)
      PROFILE_TIE: begin
        if (pick < 60) demand = umin(weight * tie_step, Q_MAX);
        else if (pick < 80) begin
          weight = 7;
          demand = umin(7 * tie_step, Q_MAX);
        end
      end
      PROFILE_EXTREME: begin
        weight = (pick < 40) ? W_MAX : (pick < 80) ? 1 : weight;
        pick   = $urandom_range(99, 0);
        demand = (pick < 50) ? Q_MAX : (pick < 60) ? 0 : (pick < 70) ? 1 : demand;
        pick   = $urandom_range(99, 0);
        base   = (pick < 40) ? 0 : (pick < 45) ? Q_MAX : base;
      end
      PROFILE_ZERO_DEMAND: demand = 0;
      default: ;
    endcase
  endfunction

  // Lowest level code at which a live link takes its whole demand
  static function longint unsigned breakpoint(kd_level_model model, int link);
    return ((model.demand[link] << `KD_FRAC_W) + model.weight[link] - 1) / model.weight[link];
  endfunction

  // Budgets are steered from the table as it will be after this write, so that
  // most levels fall between zero and every demand, and many land next to the
  // level at which one link saturates.
  function longint unsigned budget_for(kd_level_model model, int link, longint unsigned demand,
                                       longint unsigned weight, longint unsigned base);
    longint unsigned old_demand = model.demand[link];
    longint unsigned old_weight = model.weight[link];
    longint unsigned old_base = model.base[link];
    longint unsigned bases;
    longint unsigned demands;
    longint unsigned target = 0;
    bit target_found = 0;
    int pick = $urandom_range(99, 0);

    model.write(link, demand, weight, base);
    bases   = model.base_sum();
    demands = model.demand_sum();
    for (int attempt = 0; attempt < 8 && !target_found; attempt++) begin
      int other = pool[$urandom_range(pool.size()-1, 0)];
      if (model.live(other) && model.demand[other] != 0) begin
        longint unsigned level = breakpoint(model, other) + $urandom_range(2, 0) - 1;
        target = (model.used(level) + (64'd1 << `KD_FRAC_W) - 1) >> `KD_FRAC_W;
        target = bases + target + $urandom_range(2, 0) - 1;
        target_found = 1;
      end
    end
    model.write(link, old_demand, old_weight, old_base);

    if (pick < 5) return below(Q_MAX);
    pick -= 5;
    if (pick < starve_pct) return below(umin(bases, Q_MAX));
    pick -= starve_pct;
    if (pick < fit_pct) begin
      pick = $urandom_range(2, 0);
      case (pick)
        0: return umin(bases + demands, Q_MAX);
        1: return umin(bases + demands + below(1000), Q_MAX);
        default: return (bases + demands > 0) ? umin(bases + demands - 1, Q_MAX) : 0;
      endcase
    end
    pick -= fit_pct;
    if (pick < near_pct && target_found) return umin(target, Q_MAX);
    if (bases >= Q_MAX) return Q_MAX;
    return bases + below(umin(demands, Q_MAX - bases));
  endfunction

  function fo_t next(kd_level_model model);
    int link = pool[$urandom_range(pool.size()-1, 0)];
    bit search = $urandom_range(99, 0) < search_pct;
    bit serve = $urandom_range(99, 0) < serve_pct;
    bit new_cycle = $urandom_range(99, 0) < newcyc_pct;
    longint unsigned demand = 0;
    longint unsigned weight = 0;
    longint unsigned base = 0;
    if ($urandom_range(99, 0) >= zero_pct) entry(demand, weight, base);
    return make_op(
        link,
        demand,
        weight,
        base,
        budget_for(
            model, link, demand, weight, base
        ),
        search,
        serve,
        new_cycle
    );
  endfunction

  // Live write of one pool link without a search, used to fill a table
  function fo_t fill(int link);
    longint unsigned demand;
    longint unsigned weight;
    longint unsigned base;
    entry(demand, weight, base);
    return make_op(link, demand, weight, base, 0, 0, 0, 0);
  endfunction
endclass

module kd_fair_tb;

  localparam int NLINK = `KD_NLINK;
  localparam int LATENCY_MAX = 40;
  localparam int SEARCH_GAP_MAX = 24;
  localparam int PLAIN_GAP_MAX = 8;
  localparam int STALL_LIMIT = 2000;  // clocks without a transfer while work is pending
  localparam int QUIET = 60;  // idle clocks after each phase in which no result may appear

  logic clk;
  logic rst_n = 0;
  logic s_op_valid = 0;
  wire s_op_ready;
  logic [`KD_FO_W-1:0] s_op_data = '0;
  wire m_lv_valid;
  logic m_lv_ready = 0;
  wire [`KD_FL_W-1:0] m_lv_data;

  kd_fair #(
      .NLINK(NLINK)
  ) dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .s_op_valid(s_op_valid),
      .s_op_ready(s_op_ready),
      .s_op_data (s_op_data),
      .m_lv_valid(m_lv_valid),
      .m_lv_ready(m_lv_ready),
      .m_lv_data (m_lv_data)
  );

  initial clk = 0;
  always #5 clk = ~clk;

  kd_level_model model = new(NLINK);
  kd_fair_stim stim = new;
  expect_t expected[$];
  fo_t script[$];  // operations sent ahead of the random ones
  int seed = 1;
  longint cycle = 0;

  `include "kd_unit_util.svh"

  bit abort = 0;

  // driver knobs
  int ops_left = 0;
  int offer_pct = 70;
  int ready_pct = 80;
  int reset_pct = 0;  // per 10,000 clocks, while work is pending
  int stall_pct = 0;  // per 1,000 clocks, m_lv_ready low for up to 300 clocks
  int stall_left = 0;
  bit measure = 0;

  // monitor state shared with the driver
  bit op_taken = 0;
  bit first_after_reset = 0;
  bit reset_op_due = 0;
  bit reset_op_set = 0;
  longint reset_rise = 0;
  longint progress = 0;
  bit lv_held = 0;
  fl_t lv_held_data;
  bit head_seen = 0;
  bit offered_prev = 0;
  longint offer_clock = 0;
  longint last_accept = 0;
  bit last_timed = 0;
  bit last_search = 0;

  // measured figures
  int latency_max = 0;
  int search_gap_max = 0;
  int search_gap_min = 1 << 30;
  int plain_gap_max = 0;
  int n_latency = 0;
  int n_search_gap = 0;
  int n_plain_gap = 0;
  int reset_accept_max = 0;

  // coverage counts
  int n_ops = 0;
  int n_results = 0;
  int n_inf = 0;
  int n_starved = 0;
  int n_interior = 0;
  int n_exact_fit = 0;
  int n_edge = 0;  // levels that one more TQ of budget takes past a link's saturation point
  int n_tie = 0;
  int n_extreme = 0;
  int n_zero_demand = 0;
  int n_single = 0;
  int n_empty = 0;
  int n_stall = 0;
  int n_full = 0;
  int n_reserve = 0;
  int n_zeroed = 0;
  int n_newcyc = 0;
  int n_held = 0;
  int n_reset_busy = 0;
  int n_reset_op = 0;
  profile_t profile_now = PROFILE_RANDOM;

  // MODEL UPDATE
  function automatic void apply(fo_t op);
    int link = int'(op[`KD_FO_LINK]);
    bit was_live = model.live(link);
    n_ops++;
    model.write(link, op[`KD_FO_DEMAND], op[`KD_FO_WEIGHT], op[`KD_FO_BASE]);
    if (op[`KD_FO_NEWCYC]) begin
      model.new_cycle();
      n_newcyc++;
    end
    if (op[`KD_FO_SERVE]) model.serve(link);
    if (was_live && op[`KD_FO_WEIGHT] == 0) n_zeroed++;
    if (op[`KD_FO_SEARCH]) begin
      expect_t e;
      longint unsigned budget = op[`KD_FO_BUDGET];
      longint unsigned level = model.level(budget);
      longint unsigned next_level;
      e.data = '0;
      e.data[`KD_FL_LEVEL] = `KD_LEVEL_W'(level);
      e.data[`KD_FL_RESERVE] = `KD_SUM_W'(model.reserve(link));
      e.op = op;
      e.accept_clock = cycle;
      e.live = model.live_count();
      e.bases = model.base_sum();
      e.demands = model.demand_sum();
      e.timed = measure && e.live == NLINK;
      expected.push_back(e);

      if (level == `KD_LEVEL_INF) n_inf++;
      else if (model.excess(budget) == 0) n_starved++;
      else begin
        n_interior++;
        next_level = model.level(budget + 1);
        for (int i = 0; i < NLINK; i++) begin
          if (model.live(i) && model.demand[i] != 0) begin
            longint unsigned point = kd_fair_stim::breakpoint(model, i);
            if (level < point && point <= next_level) begin
              n_edge++;
              break;
            end
          end
        end
        if (profile_now == PROFILE_TIE) n_tie++;
        if (profile_now == PROFILE_EXTREME) n_extreme++;
      end
      if (e.demands == model.excess(budget) && e.demands != 0) n_exact_fit++;
      if (e.live > 0 && e.demands == 0) n_zero_demand++;
      if (e.live == 1) n_single++;
      if (e.live == 0) n_empty++;
      if (e.live == NLINK) n_full++;
      if (e.data[`KD_FL_RESERVE] != 0) n_reserve++;
    end
  endfunction

  function automatic void compare(expect_t e, logic [`KD_FL_W-1:0] seen);
    n_results++;
    if (seen[`KD_FL_LEVEL] !== e.data[`KD_FL_LEVEL] ||
        seen[`KD_FL_RESERVE] !== e.data[`KD_FL_RESERVE])
      fail($sformatf(
           "result of %s with %0d live, bases %0d, demands %0d: level %h reserve %0d, expected level %h reserve %0d",
           op_text(
               e.op
           ),
           e.live,
           e.bases,
           e.demands,
           seen[`KD_FL_LEVEL],
           seen[`KD_FL_RESERVE],
           e.data[`KD_FL_LEVEL],
           e.data[`KD_FL_RESERVE]
           ));
  endfunction

  // MONITOR
  task automatic monitor_step();
    bit take_op;
    cycle++;
    op_taken = 0;

    if (!rst_n) begin
      if (s_op_ready !== 1'b0) fail("s_op_ready high while rst_n is low");
      if (m_lv_valid !== 1'b0) fail("m_lv_valid high while rst_n is low");
      if (!first_after_reset && (expected.size() > 0 || s_op_valid)) n_reset_busy++;
      model.reset();
      expected.delete();
      lv_held = 0;
      head_seen = 0;
      offered_prev = 0;
      last_timed = 0;
      first_after_reset = 1;
      progress = cycle;
      return;
    end

    if (first_after_reset) begin
      if (s_op_ready !== 1'b0) fail("s_op_ready high in the first clock after reset");
      if (m_lv_valid !== 1'b0) fail("m_lv_valid high in the first clock after reset");
      first_after_reset = 0;
      reset_rise = cycle;
      offered_prev = 0;
      return;
    end

    if (s_op_ready !== 1'b0 && s_op_ready !== 1'b1) fail("s_op_ready unknown");
    if (m_lv_valid !== 1'b0 && m_lv_valid !== 1'b1) fail("m_lv_valid unknown");

    // RESULT BUS
    if (lv_held) begin
      if (m_lv_valid !== 1'b1) fail("m_lv_valid fell without a transfer");
      else if (m_lv_data !== lv_held_data) fail("m_lv_data changed while m_lv_ready was low");
    end
    if (m_lv_valid === 1'b1) begin
      if (expected.size() == 0) begin
        if (!lv_held) fail($sformatf("result %h without a SEARCH operation", m_lv_data));
      end else if (!head_seen) begin
        head_seen = 1;
        if (expected[0].timed) begin
          int latency = int'(cycle - expected[0].accept_clock);
          n_latency++;
          if (latency > latency_max) latency_max = latency;
        end
      end
      if (m_lv_ready) begin
        progress  = cycle;
        head_seen = 0;
        if (expected.size() > 0) compare(expected.pop_front(), m_lv_data);
      end else if (!lv_held) begin
        n_held++;
      end
    end
    lv_held = m_lv_valid === 1'b1 && !m_lv_ready;
    lv_held_data = m_lv_data;

    // OPERATION BUS
    if (s_op_valid && !offered_prev) offer_clock = cycle;
    take_op = s_op_valid && s_op_ready === 1'b1;
    if (take_op) begin
      bit timed = measure && model.live_count() == NLINK;
      if (reset_op_due) begin
        reset_op_due = 0;
        n_reset_op++;
        if (int'(cycle - reset_rise) > reset_accept_max)
          reset_accept_max = int'(cycle - reset_rise);
      end
      if (last_timed && timed && offer_clock == last_accept + 1) begin
        int gap = int'(cycle - last_accept);
        if (last_search) begin
          n_search_gap++;
          if (gap > search_gap_max) search_gap_max = gap;
          if (gap < search_gap_min) search_gap_min = gap;
        end else begin
          n_plain_gap++;
          if (gap > plain_gap_max) plain_gap_max = gap;
        end
      end
      apply(s_op_data);
      last_accept = cycle;
      last_timed = timed && model.live_count() == NLINK;
      last_search = s_op_data[`KD_FO_SEARCH];
      op_taken = 1;
      progress = cycle;
    end
    offered_prev = s_op_valid && !take_op;
  endtask

  initial begin
    void'($value$plusargs("SEED=%d", seed));
    process::self().srandom(seed);
    forever begin
      @(posedge clk);
      monitor_step();
    end
  end

  // DRIVER
  // Every reset leaves a search operation waiting, so that it is taken in the
  // first clock the port accepts.
  task automatic drive_step();
    if (stall_left > 0) stall_left--;
    else if ($urandom_range(999, 0) < stall_pct) begin
      stall_left = $urandom_range(300, 50);
      n_stall++;
    end
    m_lv_ready <= stall_left == 0 && $urandom_range(99, 0) < ready_pct;
    if (!rst_n) begin
      if (!reset_op_set) begin
        fo_t op = stim.next(model);
        op[`KD_FO_SEARCH] = 1;
        s_op_valid <= 1;
        s_op_data  <= op;
        reset_op_set = 1;
        reset_op_due = 1;
      end
      return;
    end
    reset_op_set = 0;
    if (op_taken) s_op_valid <= 0;
    if (op_taken || !s_op_valid) begin
      if (script.size() > 0 && $urandom_range(99, 0) < offer_pct) begin
        s_op_valid <= 1;
        s_op_data  <= script.pop_front();
      end else if (script.size() == 0 && ops_left > 0 && $urandom_range(99, 0) < offer_pct) begin
        s_op_valid <= 1;
        s_op_data  <= stim.next(model);
        ops_left--;
      end
    end
  endtask

  initial begin
    void'($value$plusargs("SEED=%d", seed));
    process::self().srandom(seed + 1);
    forever begin
      @(negedge clk);
      drive_step();
    end
  end

  // PHASES
  task automatic wait_idle(string name);
    longint start = cycle;
    while (!abort && (ops_left > 0 || script.size() > 0 || s_op_valid || expected.size() > 0)) begin
      @(posedge clk);
      if (reset_pct > 0 && rst_n && (s_op_valid || expected.size() > 0) && $urandom_range(
              9999, 0
          ) < reset_pct) begin
        @(negedge clk);
        rst_n <= 0;
        repeat ($urandom_range(3, 1)) @(negedge clk);
        rst_n <= 1;
      end
      if (cycle - progress > STALL_LIMIT) begin
        fail($sformatf(
             "watchdog in phase %s, no transfer for %0d clocks with %0d results due",
             name,
             STALL_LIMIT,
             expected.size()
             ));
        abort = 1;
      end
    end
    repeat (QUIET) @(posedge clk);
    $display("phase %s done after %0d clocks, %0d operations and %0d results so far", name,
             cycle - start, n_ops, n_results);
  endtask

  task automatic run_phase(string name, int count);
    if (abort) return;
    ops_left = count;
    wait_idle(name);
  endtask

  // Fills a table of count live links and zeroes every other live entry.
  task automatic set_table(int count);
    bit in_pool[int];
    stim.choose_pool(count);
    foreach (stim.pool[i]) in_pool[stim.pool[i]] = 1;
    for (int link = 0; link < NLINK; link++) begin
      if (!in_pool.exists(link) && model.live(link))
        script.push_back(make_op(link, 0, 0, 0, 0, 0, 0, 0));
    end
    foreach (stim.pool[i]) script.push_back(stim.fill(stim.pool[i]));
  endtask

  task automatic check_known(kd_level_model m, longint unsigned budget, longint unsigned want,
                             string what);
    longint unsigned got = m.level(budget);
    if (got != want)
      fail($sformatf("model self-check %s: level %h, worked out %h", what, got, want));
  endtask

  // Second derivation of the level for the self-check. Links saturate in order
  // of their breakpoint ceil(D * 2^16 / w), and between two breakpoints the
  // water used is linear in the level. The level can sit exactly on a
  // breakpoint, so each breakpoint is tried with its links full before the
  // segment below it is solved.
  function automatic longint unsigned level_by_breakpoints(kd_level_model m,
                                                           longint unsigned budget);
    longint unsigned room = m.excess(budget);
    longint unsigned limit = room << `KD_FRAC_W;
    longint unsigned full_sum = 0;
    longint unsigned open_weight = 0;
    longint unsigned point[$];
    int link[$];
    if (m.demand_sum() <= room) return `KD_LEVEL_INF;
    for (int i = 0; i < m.nlink; i++) begin
      if (m.live(i)) begin
        point.push_back(((m.demand[i] << `KD_FRAC_W) + m.weight[i] - 1) / m.weight[i]);
        link.push_back(i);
        open_weight += m.weight[i];
      end
    end
    while (point.size() > 0) begin
      longint unsigned lowest = point[0];
      longint unsigned next_sum = full_sum;
      longint unsigned next_weight = open_weight;
      foreach (point[j]) if (point[j] < lowest) lowest = point[j];
      foreach (point[j]) begin
        if (point[j] == lowest) begin
          next_sum += m.demand[link[j]] << `KD_FRAC_W;
          next_weight -= m.weight[link[j]];
        end
      end
      if (next_sum + next_weight * lowest > limit) return (limit - full_sum) / open_weight;
      for (int j = point.size() - 1; j >= 0; j--) begin
        if (point[j] == lowest) begin
          point.delete(j);
          link.delete(j);
        end
      end
      full_sum = next_sum;
      open_weight = next_weight;
    end
    return `KD_LEVEL_INF;
  endfunction

  task automatic cross_check(kd_level_model m, longint unsigned budget);
    longint unsigned want = level_by_breakpoints(m, budget);
    longint unsigned got = m.level(budget);
    if (got != want)
      fail($sformatf(
           "model self-check: level %h, by breakpoints %h, %0d live, budget %0d",
           got,
           want,
           m.live_count(),
           budget
           ));
  endtask

  // Hand-worked answers for the reference itself
  task automatic model_selftest();
    kd_level_model m = new(NLINK);
    m.write(5, 10, 1, 7);
    m.write(9, 100, 3, 3);
    check_known(m, 50, 64'd10 << 16, "link 5 full, link 9 at 3L = 30");
    check_known(m, 20, 64'd163840, "L + 3L = 10");
    check_known(m, 11, 64'd16384, "L + 3L = 1");
    check_known(m, 119, 64'd33 << 16, "link 5 full, 3L = 99");
    check_known(m, 120, `KD_LEVEL_INF, "every demand fits exactly");
    check_known(m, 9, 0, "budget below the bases");
    if (m.reserve(5) != 3 || m.reserve(9) != 7) fail("model self-check reserve");
    m.serve(9);
    if (m.reserve(5) != 0) fail("model self-check reserve of a served link");
    m.new_cycle();
    if (m.reserve(5) != 3) fail("model self-check reserve after a new cycle");
    m.write(9, 100, 0, 3);
    if (m.reserve(5) != 0 || m.base_sum() != 7) fail("model self-check zero entry");
    check_known(m, 50, `KD_LEVEL_INF, "one link left");
    m.reset();
    m.write(200, Q_MAX, 1, 0);
    check_known(m, Q_MAX - 1, (Q_MAX - 1) << 16, "weight 1, one TQ short");
    for (int i = 0; i < NLINK; i++) m.write(i, Q_MAX, W_MAX, 0);
    check_known(m, Q_MAX, (Q_MAX << 16) / (NLINK * W_MAX), "every link at the largest values");

    // random tables from the stimulus, against the breakpoint derivation
    for (int round = 0; round < 200; round++) begin
      m.reset();
      stim.profile = profile_t'(round % 4);
      stim.choose_pool($urandom_range(NLINK, 1));
      foreach (stim.pool[i]) begin
        fo_t op = stim.fill(stim.pool[i]);
        m.write(stim.pool[i], op[`KD_FO_DEMAND], op[`KD_FO_WEIGHT], op[`KD_FO_BASE]);
      end
      for (int search = 0; search < 10; search++) begin
        cross_check(
            m, stim.budget_for(
            m, stim.pool[0], m.demand[stim.pool[0]], m.weight[stim.pool[0]], m.base[stim.pool[0]]));
      end
    end
    stim.profile = PROFILE_RANDOM;
  endtask

  initial begin
    automatic string only;
    void'($value$plusargs("SEED=%d", seed));
    process::self().srandom(seed + 2);
    if (!$value$plusargs("test=%s", only)) only = "";
    $display("seed %0d", seed);
    model_selftest();
    stim.choose_pool(NLINK);
    repeat (3) @(negedge clk);
    rst_n <= 1;
    repeat (3) @(negedge clk);

    // Tables of 1 to 256 live links
    if (only == "" || only == "tables") begin
      automatic int sizes[$] = '{1, 2, 0, 0, 0, NLINK};
      sizes[2] = $urandom_range(16, 3);
      sizes[3] = $urandom_range(128, 17);
      sizes[4] = $urandom_range(NLINK - 1, 129);
      foreach (sizes[i]) begin
        set_table(sizes[i]);
        run_phase($sformatf("tables_%0d", sizes[i]), 600);
      end
    end

    if (only == "" || only == "ties") begin
      profile_now  = PROFILE_TIE;
      stim.profile = PROFILE_TIE;
      for (int round = 0; round < 4; round++) begin
        stim.tie_step = (round == 0) ? 1 : (round == 1) ? 3 : (round == 2) ? 1000 : 65535;
        set_table((round % 2 == 0) ? 64 : NLINK);
        run_phase($sformatf("ties_%0d", stim.tie_step), 400);
      end
    end

    if (only == "" || only == "extremes") begin
      profile_now  = PROFILE_EXTREME;
      stim.profile = PROFILE_EXTREME;
      set_table(NLINK);
      run_phase("extremes_256", 600);
      set_table(8);
      run_phase("extremes_8", 600);
    end

    if (only == "" || only == "zero_demand") begin
      profile_now  = PROFILE_ZERO_DEMAND;
      stim.profile = PROFILE_ZERO_DEMAND;
      set_table(32);
      run_phase("zero_demand", 300);
    end

    profile_now  = PROFILE_RANDOM;
    stim.profile = PROFILE_RANDOM;

    // Every link at the largest demand, then at weight 255 and weight 1, so
    // that sums, products and the reserve reach their widths. Link 0 alone at
    // weight 1 takes the level close to 2^40.
    if (only == "" || only == "largest") begin
      automatic longint unsigned budgets[$] = '{Q_MAX, Q_MAX - 1, Q_MAX / 2, 1, 0};
      for (int link = 0; link < NLINK; link++) begin
        script.push_back(make_op(link, Q_MAX, W_MAX, Q_MAX, 0, 0, 0, link == 0));
      end
      script.push_back(make_op(3, Q_MAX, W_MAX, Q_MAX, Q_MAX, 1, 0, 0));
      for (int link = 0; link < NLINK; link++) begin
        script.push_back(make_op(link, Q_MAX, W_MAX, 0, 0, 0, 0, 0));
      end
      foreach (budgets[i]) script.push_back(make_op(7, Q_MAX, W_MAX, 0, budgets[i], 1, 1, 0));
      for (int link = 0; link < NLINK; link++) begin
        script.push_back(make_op(link, Q_MAX, 1, 0, 0, 0, 0, 0));
      end
      foreach (budgets[i]) script.push_back(make_op(9, Q_MAX, 1, 0, budgets[i], 1, 0, 0));
      for (int link = 1; link < NLINK; link++) script.push_back(make_op(link, 0, 0, 0, 0, 0, 0, 0));
      foreach (budgets[i]) script.push_back(make_op(0, Q_MAX, 1, 0, budgets[i], 1, 0, 0));
      run_phase("largest", 0);
    end

    if (only == "" || only == "single") begin
      stim.zero_pct = 30;
      set_table(1);
      run_phase("single", 300);
      stim.zero_pct = 5;
    end

    if (only == "" || only == "zeroing") begin
      stim.zero_pct = 40;
      set_table(64);
      run_phase("zeroing", 800);
      stim.zero_pct = 5;
    end

    if (only == "" || only == "cycles") begin
      stim.serve_pct  = 60;
      stim.newcyc_pct = 15;
      set_table(48);
      run_phase("cycles", 800);
      stim.serve_pct  = 40;
      stim.newcyc_pct = 3;
    end

    if (only == "" || only == "back_to_back") begin
      offer_pct = 100;
      ready_pct = 100;
      set_table(NLINK);
      run_phase("back_to_back", 1000);
      set_table(4);
      run_phase("back_to_back_4", 600);
    end

    if (only == "" || only == "backpressure") begin
      offer_pct = 100;
      ready_pct = 20;
      stall_pct = 5;
      stim.search_pct = 80;
      set_table(100);
      run_phase("backpressure", 1000);
      stim.search_pct = 50;
      stall_pct = 0;
    end

    if (only == "" || only == "reset") begin
      offer_pct = 90;
      ready_pct = 70;
      reset_pct = 40;
      set_table(128);
      run_phase("reset", 1500);
      reset_pct = 0;
    end

    // Long random run over changing table sizes
    if (only == "" || only == "soak") begin
      offer_pct = 90;
      ready_pct = 80;
      stim.search_pct = 80;
      for (int round = 0; round < 6; round++) begin
        set_table((round == 0) ? NLINK : $urandom_range(NLINK, 1));
        run_phase($sformatf("soak_%0d", stim.pool.size()), 1000);
      end
      stim.search_pct = 50;
    end

    // Throughput and latency with every link live and m_lv_ready high
    if (only == "" || only == "perf") begin
      offer_pct = 100;
      ready_pct = 100;
      stim.zero_pct = 0;
      set_table(NLINK);
      run_phase("perf_fill", 0);
      measure = 1;
      stim.search_pct = 100;
      run_phase("perf_search", 500);
      stim.search_pct = 0;
      run_phase("perf_plain", 500);
      stim.search_pct = 50;
      run_phase("perf_mixed", 500);
      measure = 0;
      stim.zero_pct = 5;
    end

    $display("operations %0d, results %0d: infinite %0d, starved %0d, between %0d", n_ops,
             n_results, n_inf, n_starved, n_interior);
    $display("levels one TQ short of saturating a link %0d", n_edge);
    $display(
        "exact fit %0d, ties %0d, extremes %0d, zero demand %0d, empty %0d, single %0d, all live %0d",
        n_exact_fit, n_tie, n_extreme, n_zero_demand, n_empty, n_single, n_full);
    $display(
        "nonzero reserve %0d, zeroed entries %0d, new cycles %0d, results held %0d, stalls %0d",
        n_reserve, n_zeroed, n_newcyc, n_held, n_stall);
    $display(
        "resets with work pending %0d, operations waiting over a reset %0d, taken by clock %0d after it",
        n_reset_busy, n_reset_op, reset_accept_max + 1);
    $display("latency, handshake to m_lv_valid: at most %0d clocks over %0d results (limit %0d)",
             latency_max, n_latency, LATENCY_MAX);
    $display(
        "interval after a SEARCH operation: %0d to %0d clocks over %0d (limit %0d), after another: at most %0d over %0d (limit %0d)",
        (n_search_gap > 0) ? search_gap_min : 0, search_gap_max, n_search_gap, SEARCH_GAP_MAX,
        plain_gap_max, n_plain_gap, PLAIN_GAP_MAX);

    if (only == "" || only == "perf") begin
      if (n_latency == 0 || n_search_gap == 0 || n_plain_gap == 0)
        fail("throughput and latency not measured");
      if (latency_max > LATENCY_MAX) fail($sformatf("latency %0d clocks", latency_max));
      if (search_gap_max > SEARCH_GAP_MAX)
        fail($sformatf("%0d clocks after a SEARCH operation", search_gap_max));
      if (plain_gap_max > PLAIN_GAP_MAX)
        fail($sformatf("%0d clocks after an operation without SEARCH", plain_gap_max));
    end
    if (only == "") begin
      if (n_inf == 0 || n_starved == 0 || n_interior == 0) fail("a kind of level never seen");
      if (n_exact_fit == 0) fail("no budget exactly at the demands");
      if (n_edge == 0) fail("no level next to a saturation point");
      if (n_tie == 0 || n_extreme == 0) fail("no tie or extreme level between the bounds");
      if (n_zero_demand == 0 || n_single == 0 || n_full == 0 || n_empty == 0)
        fail("a table size never searched");
      if (n_stall == 0) fail("m_lv_ready never stalled");
      if (n_reserve == 0 || n_zeroed == 0 || n_newcyc == 0)
        fail("reserve or cycle never exercised");
      if (n_held == 0) fail("no result held by m_lv_ready");
      if (n_reset_busy == 0 || n_reset_op == 0) fail("no reset with work pending");
    end

    finish_unit("kd_fair_unit");
  end

  initial begin
    #(64'd10 * 5_000_000);
    $display("TEST FAILED kd_fair_unit: time limit");
    $fatal(1);
  end

endmodule
