// Unit testbench of kd_stat against a model of the counters, cycle figures and utilization.
`include "kd_defs.vh"

/* verilator lint_off DECLFILENAME */
/* verilator lint_off UNUSEDSIGNAL */

module kd_stat_tb;

  localparam int NLINK = 256;
  localparam longint CNT_MAX = (64'd1 << 48) - 1;
  localparam longint SUM_MAX = (64'd1 << 32) - 1;
  localparam int TICK = 5;  // clocks per TQ

  logic clk = 0;
  logic rst_n = 0;
  logic [31:0] now = 0;
  logic ctrl_enable = 1;
  logic time_load = 0;
  logic cnt_clear = 0;
  logic pr_valid = 0;
  logic [`KD_PR_W-1:0] pr_data = '0;
  logic us_valid = 0;
  logic [`KD_US_W-1:0] us_data = '0;
  logic cyc_open = 0;
  logic snap_valid = 0;
  logic [7:0] snap_link = 0;
  logic snap_clear = 0;
  wire snap_done;
  wire [`KD_STAT_W-1:0] snap_data;
  logic [31:0] util_interval = 0;
  logic util_write = 0;
  wire [31:0] cycle_last;
  wire [31:0] cycle_min;
  wire [31:0] cycle_max;
  wire [31:0] cycle_count;
  wire [31:0] util_granted;
  wire [31:0] util_used;
  wire [31:0] util_seq;

  kd_stat #(
      .NLINK(NLINK)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .now          (now),
      .ctrl_enable  (ctrl_enable),
      .time_load    (time_load),
      .cnt_clear    (cnt_clear),
      .pr_valid     (pr_valid),
      .pr_data      (pr_data),
      .us_valid     (us_valid),
      .us_data      (us_data),
      .cyc_open     (cyc_open),
      .snap_valid   (snap_valid),
      .snap_link    (snap_link),
      .snap_clear   (snap_clear),
      .snap_done    (snap_done),
      .snap_data    (snap_data),
      .util_interval(util_interval),
      .util_write   (util_write),
      .cycle_last   (cycle_last),
      .cycle_min    (cycle_min),
      .cycle_max    (cycle_max),
      .cycle_count  (cycle_count),
      .util_granted (util_granted),
      .util_used    (util_used),
      .util_seq     (util_seq)
  );

  always #5 clk = ~clk;

  `include "kd_unit_util.svh"

  longint cycle = 0;

  // COUNTER MODEL
  // Applied at the rising edge that samples the inputs: updates, then a snapshot or a clear.
  longint granted[NLINK];
  longint used[NLINK];
  longint wasted[NLINK];
  bit [`KD_STAT_W-1:0] expected[$];
  int snaps_checked = 0;
  int saturated_seen = 0;
  bit snap_open = 0;

  function automatic longint add48(longint total, longint amount);
    return (total + amount > CNT_MAX) ? CNT_MAX : total + amount;
  endfunction

  function automatic void clear_all();
    foreach (granted[l]) begin
      granted[l] = 0;
      used[l] = 0;
      wasted[l] = 0;
    end
  endfunction

  // CYCLE MODEL
  bit have_ref = 0;
  bit enable_prev = 0;
  logic [31:0] ref_time;
  logic [31:0] now_prev = 0;
  logic [31:0] m_last = 0;
  logic [31:0] m_min = '1;
  logic [31:0] m_max = 0;
  logic [31:0] m_count = 0;
  int timed_openings = 0;

  // UTILIZATION MODEL
  // An amount counts in the interval in which it reaches the unit, and one in the first clock
  // in which now has reached the end still counts in the interval that ends.
  bit u_run = 0;
  logic [31:0] u_end;
  longint u_granted = 0;
  longint u_used = 0;
  longint closed_granted[$];
  longint closed_used[$];
  logic [31:0] seq_seen = 0;
  int intervals_checked = 0;

  always @(posedge clk) begin
    cycle++;
    if (rst_n) begin
      longint g_in;
      longint u_in;
      bit lose;

      // snapshot answers
      if (snap_done) begin
        if (expected.size() == 0) fail("snapshot answer without a command");
        else begin
          automatic bit [`KD_STAT_W-1:0] want = expected.pop_front();
          if (snap_data !== want) fail($sformatf("snapshot %h, model %h", snap_data, want));
          if (want[47:0] == CNT_MAX[47:0]) saturated_seen++;
          snaps_checked++;
        end
        snap_open = 0;
      end

      // counters
      if (pr_valid) begin
        automatic int l = pr_data[`KD_PR_LINK];
        granted[l] = add48(granted[l], pr_data[`KD_PR_GRANT]);
      end
      if (us_valid) begin
        automatic int l = us_data[`KD_US_LINK];
        used[l]   = add48(used[l], us_data[`KD_US_USED]);
        wasted[l] = add48(wasted[l], us_data[`KD_US_WASTED]);
      end
      if (snap_valid) begin
        expected.push_back({wasted[snap_link][47:0], used[snap_link][47:0], granted[snap_link][47:0]});
        if (snap_clear) begin
          granted[snap_link] = 0;
          used[snap_link] = 0;
          wasted[snap_link] = 0;
        end
      end
      if (cnt_clear) clear_all();

      // cycle figures
      lose = time_load || cnt_clear || (ctrl_enable && !enable_prev);
      if (cnt_clear) begin
        m_last = 0;
        m_min = '1;
        m_max = 0;
        m_count = 0;
      end else if (cyc_open) begin
        m_count++;
        if (have_ref && !lose) begin
          automatic logic [31:0] delta = now_prev - ref_time;
          m_last = delta;
          if (delta < m_min) m_min = delta;
          if (delta > m_max) m_max = delta;
          timed_openings++;
        end
      end
      if (lose) have_ref = 0;
      else if (cyc_open) have_ref = 1;
      if (cyc_open) ref_time = now_prev;
      now_prev = now;
      enable_prev = ctrl_enable;

      // utilization
      g_in = us_valid ? longint'(us_data[`KD_US_USED]) + longint'(us_data[`KD_US_WASTED]) : 0;
      u_in = us_valid ? longint'(us_data[`KD_US_USED]) : 0;
      if (util_write && util_interval == 0) begin
        u_run = 0;
      end else if ((util_write && util_interval != 0) || (u_run && time_load)) begin
        u_run = 1;
        u_end = now + util_interval;
        u_granted = g_in;
        u_used = u_in;
      end else if (u_run) begin
        u_granted = (u_granted + g_in > SUM_MAX) ? SUM_MAX : u_granted + g_in;
        u_used = (u_used + u_in > SUM_MAX) ? SUM_MAX : u_used + u_in;
        if ($signed(now - u_end) >= 0) begin
          closed_granted.push_back(u_granted);
          closed_used.push_back(u_used);
          u_granted = 0;
          u_used = 0;
          u_end = u_end + util_interval;
        end
      end

      // interval results as the unit posts them
      if (util_seq != seq_seen) begin
        seq_seen = util_seq;
        if (closed_granted.size() == 0) fail("interval closed that the model did not close");
        else begin
          automatic longint want_g = closed_granted.pop_front();
          automatic longint want_u = closed_used.pop_front();
          if (util_granted != want_g[31:0] || util_used != want_u[31:0])
            fail($sformatf("interval %0d granted %0d used %0d, model %0d and %0d", util_seq,
                           util_granted, util_used, want_g, want_u));
          intervals_checked++;
        end
      end
    end
  end

  // STIMULUS HELPERS
  // Inputs change at the falling edge and hold for one clock.
  int burst_left = 0;
  int link_span = 8;
  int us_pct = 40;
  int snap_pct = 20;
  int clear_pct = 0;

  task automatic random_clock();
    pr_valid <= 0;
    us_valid <= 0;
    snap_valid <= 0;
    cnt_clear <= 0;
    if (burst_left == 0 && $urandom_range(99, 0) < 4) burst_left = $urandom_range(32, 1);
    if (burst_left > 0) begin
      burst_left--;
      pr_valid <= 1;
      pr_data <= '0;
      pr_data[`KD_PR_LINK] <= 8'($urandom_range(link_span - 1, 0));
      pr_data[`KD_PR_SERIAL] <= 8'($urandom);
      pr_data[`KD_PR_GRANT] <= ($urandom_range(9, 0) == 0) ? 24'hffffff : 24'($urandom_range(20000, 0));
    end
    // kd_bmon sends at most one record every two clocks
    if (!us_valid && $urandom_range(99, 0) < us_pct) begin
      int g = $urandom_range(20000, 0);
      int u = $urandom_range(g, 0);
      us_valid <= 1;
      us_data <= '0;
      us_data[`KD_US_LINK] <= 8'($urandom_range(link_span - 1, 0));
      us_data[`KD_US_USED] <= 24'(u);
      us_data[`KD_US_WASTED] <= 24'(g - u);
    end
    if (!snap_open && $urandom_range(99, 0) < snap_pct) begin
      snap_open = 1;
      snap_valid <= 1;
      snap_link <= 8'($urandom_range(link_span - 1, 0));
      snap_clear <= $urandom_range(1, 0);
    end else if ($urandom_range(999, 0) < clear_pct) begin
      cnt_clear <= 1;
    end
  endtask

  task automatic quiet();
    pr_valid <= 0;
    us_valid <= 0;
    snap_valid <= 0;
    cnt_clear <= 0;
    cyc_open <= 0;
    util_write <= 0;
    time_load <= 0;
  endtask

  // Reads every link of the span with a clearing snapshot, which also checks that nothing was
  // lost or counted twice.
  task automatic drain_links();
    for (int l = 0; l < link_span; l++) begin
      @(negedge clk);
      quiet();
      snap_open = 1;
      snap_valid <= 1;
      snap_link <= 8'(l);
      snap_clear <= 1;
      @(negedge clk);
      snap_valid <= 0;
      while (snap_open) @(negedge clk);
    end
  endtask

  always @(negedge clk) if (rst_n && cycle % TICK == 0) now <= now + 1;

  task automatic check_cycle(string where);
    repeat (3) @(negedge clk);
    if (cycle_last != m_last || cycle_min != m_min || cycle_max != m_max || cycle_count != m_count)
      fail($sformatf("%s: cycle last %0d min %0d max %0d count %0d, model %0d %0d %0d %0d", where,
                     cycle_last, cycle_min, cycle_max, cycle_count, m_last, m_min, m_max, m_count));
  endtask

  task automatic open_after(int clocks);
    repeat (clocks) @(negedge clk);
    cyc_open <= 1;
    @(negedge clk);
    cyc_open <= 0;
  endtask

  initial begin
    string only;
    if (!$value$plusargs("test=%s", only)) only = "";
    clear_all();
    repeat (4) @(negedge clk);
    rst_n <= 1;
    repeat (2) @(negedge clk);

    // Bursts of presentations at one per clock, window use at up to one per two clocks and
    // snapshots on eight links, so back-to-back updates of one link are common.
    if (only == "" || only == "counters") begin
      clear_pct = 2;
      repeat (40000) begin
        @(negedge clk);
        random_clock();
      end
      clear_pct = 0;
      quiet();
      repeat (10) @(negedge clk);
      drain_links();
      $display("counters: %0d snapshots checked", snaps_checked);
      if (snaps_checked < 1000) fail("too few snapshots");
    end

    // Every counter of one link saturates, using one update of the largest grant per clock.
    if (only == "" || only == "saturate") begin
      @(negedge clk);
      quiet();
      pr_valid <= 1;
      pr_data <= '0;
      pr_data[`KD_PR_LINK] <= 8'd9;
      pr_data[`KD_PR_GRANT] <= 24'hffffff;
      us_valid <= 1;
      us_data <= '0;
      us_data[`KD_US_LINK] <= 8'd9;
      us_data[`KD_US_USED] <= 24'hffffff;
      us_data[`KD_US_WASTED] <= 24'hffffff;
      repeat ((1 << 24) + 2) @(negedge clk);
      quiet();
      repeat (10) @(negedge clk);
      saturated_seen = 0;
      link_span = 10;
      drain_links();
      link_span = 8;
      if (saturated_seen == 0) fail("no saturated snapshot");
    end

    // Cycle figures: the first opening after reset, a clear, a time load and an enable rise
    // gives no time, and every opening counts.
    if (only == "" || only == "cycle") begin
      quiet();
      @(negedge clk);
      cnt_clear <= 1;
      @(negedge clk);
      cnt_clear <= 0;
      check_cycle("after clear");
      open_after(3);
      check_cycle("first opening");
      for (int i = 0; i < 40; i++) begin
        open_after($urandom_range(200, 4));
        check_cycle($sformatf("opening %0d", i));
        if (i == 10 || i == 30) begin
          @(negedge clk);
          time_load <= 1;
          now <= now + 32'd100000;
          @(negedge clk);
          @(negedge clk);
          time_load <= 0;
        end
        if (i == 20) begin
          @(negedge clk);
          ctrl_enable <= 0;
          repeat (5) @(negedge clk);
          ctrl_enable <= 1;
        end
        if (i == 25) begin
          @(negedge clk);
          cnt_clear <= 1;
          @(negedge clk);
          cnt_clear <= 0;
        end
      end
      check_cycle("end");
      $display("cycle: %0d openings, %0d timed", m_count, timed_openings);
      if (timed_openings < 30) fail("too few timed openings");
    end

    // Utilization over intervals of 50 TQ with random window use, one time load and a stop.
    if (only == "" || only == "util") begin
      quiet();
      @(negedge clk);
      util_interval <= 50;
      util_write <= 1;
      @(negedge clk);
      util_write <= 0;
      repeat (20000) begin
        @(negedge clk);
        us_valid <= 0;
        if (!us_valid && $urandom_range(99, 0) < 45) begin
          int g = $urandom_range(3000, 0);
          int u = $urandom_range(g, 0);
          us_valid <= 1;
          us_data <= '0;
          us_data[`KD_US_LINK] <= 8'($urandom_range(255, 0));
          us_data[`KD_US_USED] <= 24'(u);
          us_data[`KD_US_WASTED] <= 24'(g - u);
        end
        if (cycle % 7000 == 0) begin
          time_load <= 1;
          now <= now - 32'd777;
          @(negedge clk);
          @(negedge clk);
          time_load <= 0;
        end
      end
      us_valid <= 0;
      @(negedge clk);
      util_interval <= 0;
      util_write <= 1;
      @(negedge clk);
      util_write <= 0;
      repeat (400) @(negedge clk);
      $display("util: %0d intervals checked", intervals_checked);
      if (intervals_checked < 60) fail("too few intervals");
      drain_links();
    end

    if (expected.size() != 0) fail("snapshot never answered");
    finish_unit("kd_stat_unit");
  end

endmodule
