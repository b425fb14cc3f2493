// Unit testbench of kd_disc_win against the discovery schedule rules.
`include "kd_defs.vh"

/* verilator lint_off UNUSEDSIGNAL */

module kd_disc_win_tb;

  localparam int START_BOUND = 10;  // clocks from a due request with a free port to its valid

  typedef bit [31:0] tq_t;

  logic clk;
  logic rst_n = 0;
  logic [31:0] now = 0;
  logic time_jump = 0;
  logic [7:0] epoch = 0;
  logic ctrl_enable = 0;
  logic [31:0] disc_period = 0;
  logic [15:0] rtt_min = 100;
  logic [15:0] rtt_max = 500;
  logic [15:0] disc_oh = 64;
  logic [15:0] disc_spread = 0;
  logic [15:0] rx_tolerance = 8;
  logic disc_coll = 0;
  logic [1:0] backoff_bits = 0;
  logic port_free = 0;
  wire req_start;
  wire req_valid;
  logic req_ready = 0;
  wire [7:0] req_epoch;
  wire [`KD_Q_W-1:0] req_grant;
  wire [15:0] req_rtt;
  logic pw_valid = 0;
  logic [`KD_PW_W-1:0] pw_data = '0;
  wire win_valid;
  wire [31:0] win_start;
  wire [31:0] win_end_tol;
  wire win_placed;

  kd_disc_win dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .now         (now),
      .time_jump   (time_jump),
      .epoch       (epoch),
      .ctrl_enable (ctrl_enable),
      .disc_period (disc_period),
      .rtt_min     (rtt_min),
      .rtt_max     (rtt_max),
      .disc_oh     (disc_oh),
      .disc_spread (disc_spread),
      .rx_tolerance(rx_tolerance),
      .disc_coll   (disc_coll),
      .backoff_bits(backoff_bits),
      .port_free   (port_free),
      .req_start   (req_start),
      .req_valid   (req_valid),
      .req_ready   (req_ready),
      .req_epoch   (req_epoch),
      .req_grant   (req_grant),
      .req_rtt     (req_rtt),
      .pw_valid    (pw_valid),
      .pw_data     (pw_data),
      .win_valid   (win_valid),
      .win_start   (win_start),
      .win_end_tol (win_end_tol),
      .win_placed  (win_placed)
  );

  initial clk = 0;
  always #5 clk = ~clk;

  int errors = 0;
  string first_error = "";

  task automatic fail(string why);
    errors++;
    if (first_error == "") first_error = why;
    $display("%0t ERROR %s", $time, why);
  endtask

  function automatic int tdiff(tq_t a, tq_t b);
    return $signed(a - b);
  endfunction

  // SCHEDULE MODEL
  // The next request is due at the previous request time plus factor times the
  // period, the factor being 1, or 1 + k after the first collision since it.
  bit have_last;
  tq_t last_now;
  int factor;
  bit coll_seen;
  bit coll_offered;  // collision taken while a request was offered
  bit due_now;  // a request is due: first period, time load, or the due time reached
  int owed;  // clocks a due request has waited with everything free
  int n_requests;
  int n_collided;
  int n_coll_offered;
  int n_loads;
  int n_firsts;
  int n_late_ready;
  int n_windows;

  // previous clock, for the checks of a starting request
  bit valid_prev;
  bit wait_prev;  // offered and not taken
  bit [`KD_Q_W+8+16-1:0] fields_prev;
  bit enable_prev;
  tq_t period_prev;
  bit [7:0] epoch_prev;
  bit [`KD_Q_W-1:0] grant_prev;
  bit [15:0] rtt_min_prev;
  bit pw_disc_prev;
  tq_t pw_s_prev;
  tq_t pw_e_prev;
  bit [15:0] tol_prev;
  bit win_seen;
  tq_t win_s;
  tq_t win_e_tol;

  function automatic bit [`KD_Q_W-1:0] window_grant();
    return `KD_Q_W'(rtt_max - rtt_min) + `KD_Q_W'(disc_oh) + `KD_Q_W'(disc_spread);
  endfunction

  task automatic monitor_step();
    bit sent = req_valid && req_ready;
    bit [`KD_Q_W+8+16-1:0] fields = {req_grant, req_epoch, req_rtt};

    if (!rst_n) begin
      have_last = 0;
      factor = 1;
      coll_seen = 0;
      coll_offered = 0;
      due_now = 0;
      owed = 0;
      valid_prev = 0;
      wait_prev = 0;
      win_seen = 0;
      pw_disc_prev = 0;
      return;
    end

    // request stream
    if (wait_prev && !req_valid) fail("request withdrawn before it was taken");
    if (wait_prev && fields != fields_prev) fail("request fields changed while offered");
    if (req_valid && !wait_prev) begin
      if (!enable_prev) fail("discovery request while CTRL.ENABLE is 0");
      if (period_prev == 0) fail("discovery request while DISC_PERIOD is 0");
      if (req_grant != grant_prev)
        fail($sformatf("discovery grant %0d, expected %0d", req_grant, grant_prev));
      if (req_rtt != rtt_min_prev) fail("discovery RTT is not RTT_MIN");
      if (req_epoch != epoch_prev) fail("discovery request epoch");
    end

    if (req_start && !due_now) fail($sformatf("request before it is due (factor %0d)", factor));

    // due tracking, with the period of this clock
    if (have_last && !due_now && disc_period != 0 && tdiff(
            now, last_now + tq_t'(factor) * disc_period
        ) >= 0)
      due_now = 1;

    if (due_now && ctrl_enable && disc_period != 0 && port_free && !req_valid) owed++;
    else owed = 0;
    if (owed > START_BOUND) fail("due discovery request not started");

    if (sent) begin
      n_requests++;
      have_last = 1;
      last_now  = now;
      due_now   = 0;
      // a collision reported while this request was offered delays the next one
      if (disc_coll) factor = int'(backoff_bits) + 2;
      else if (!coll_offered) factor = 1;
      coll_seen = disc_coll || coll_offered;
      if (coll_offered) n_coll_offered++;
      coll_offered = 0;
    end else if (disc_coll && !coll_seen) begin
      coll_seen = 1;
      coll_offered = req_valid || req_start;
      factor = int'(backoff_bits) + 2;
      due_now = 0;
      n_collided++;
    end
    // a time load counts as a request and makes the next one due at once
    if (time_jump) begin
      have_last = 1;
      last_now  = now;
      due_now   = disc_period != 0;
    end
    if (disc_period == 0) due_now = 0;

    // placed discovery windows
    if (win_placed !== pw_disc_prev)
      fail("DISC_OPEN strobe does not follow a placed discovery window");
    if (pw_disc_prev) begin
      win_seen = 1;
      win_s = pw_s_prev;
      win_e_tol = pw_e_prev + tq_t'(tol_prev);
      n_windows++;
    end
    if (win_valid !== win_seen) fail("win_valid wrong");
    if (win_seen && (win_start !== win_s || win_end_tol !== win_e_tol))
      fail("last window bounds wrong");

    valid_prev = req_valid;
    wait_prev = req_valid && !req_ready;
    fields_prev = fields;
    enable_prev = ctrl_enable;
    period_prev = disc_period;
    epoch_prev = epoch;
    grant_prev = window_grant();
    rtt_min_prev = rtt_min;
    pw_disc_prev = pw_valid && pw_data[`KD_PW_TYPE] == `KD_GT_DISC;
    pw_s_prev = pw_data[`KD_PW_START];
    pw_e_prev = pw_data[`KD_PW_END];
    tol_prev = rx_tolerance;
  endtask

  // DRIVERS
  int tick_phase = 0;
  int coll_pct = 0;
  bit coll_offered_only = 0;  // collisions only while a request is offered
  int free_pct = 70;
  int ready_pct = 40;
  int load_permille = 0;
  int disable_permille = 0;
  int commit_pct = 30;
  bit jump_next = 0;

  task automatic drive_step(bit after_sent);
    tick_phase = (tick_phase + 1) % 16;
    time_jump <= jump_next;
    jump_next = 0;
    if (load_permille > 0 && $urandom_range(999, 0) < load_permille) begin
      now <= now + 32'($urandom_range(1 << 20, 2));
      jump_next = 1;
      n_loads++;
    end else if (tick_phase == 0 || tick_phase == 5 || tick_phase == 10) begin
      now <= now + 1;
    end

    port_free <= $urandom_range(99, 0) < free_pct;
    req_ready <= $urandom_range(99, 0) < ready_pct;
    disc_coll <= coll_pct > 0 && $urandom_range(
        999, 0
    ) < coll_pct && (!coll_offered_only || req_valid);
    backoff_bits <= 2'($urandom);
    rx_tolerance <= 16'($urandom_range(20, 0));

    // A commit lands just after a request, so the new period counts from it.
    if (after_sent && $urandom_range(99, 0) < commit_pct) begin
      epoch <= epoch + 1;
      disc_period <= 32'($urandom_range(400, 60));
      rtt_min <= 16'($urandom_range(300, 0));
      rtt_max <= 16'($urandom_range(1000, 300));
      disc_oh <= 16'($urandom_range(100, 0));
      disc_spread <= 16'($urandom_range(100, 0));
    end

    if (disable_permille > 0 && $urandom_range(999, 0) < disable_permille)
      ctrl_enable <= !ctrl_enable;

    pw_valid <= $urandom_range(99, 0) < 5;
    pw_data <= '0;
    pw_data[`KD_PW_TYPE] <= $urandom_range(1, 0) == 1 ? `KD_GT_DISC : 4'($urandom_range(3, 1));
    pw_data[`KD_PW_START] <= now + 32'($urandom_range(5000, 0));
    pw_data[`KD_PW_END] <= now + 32'($urandom_range(10000, 5000));
  endtask

  task automatic run_phase(string name, int clocks);
    int first = n_requests;
    repeat (clocks) begin
      bit sent;
      @(posedge clk);
      sent = req_valid && req_ready;
      monitor_step();
      #1;
      drive_step(sent);
    end
    $display("phase %s: %0d requests", name, n_requests - first);
    if (n_requests == first && ctrl_enable && disc_period != 0)
      fail($sformatf("no request in phase %s", name));
  endtask

  initial begin
    int seed;
    if ($value$plusargs("SEED=%d", seed)) void'($urandom(seed));

    repeat (4) @(posedge clk);
    #1;
    rst_n = 1;
    ctrl_enable = 1;

    // off: nothing is requested
    run_phase("off", 2000);

    // first window when the period turns nonzero, then one per period
    epoch = epoch + 1;
    disc_period = 100;
    n_firsts++;
    due_now = 1;
    run_phase("steady", 60000);

    // collisions delay the next window by k periods
    coll_pct = 3;
    run_phase("collisions", 80000);
    coll_pct = 0;

    // collisions while a request waits for a slow timeline
    coll_pct = 100;
    coll_offered_only = 1;
    ready_pct = 3;
    run_phase("slow timeline", 40000);
    coll_pct = 0;
    coll_offered_only = 0;
    ready_pct = 40;

    // CTRL.ENABLE toggles
    disable_permille = 2;
    run_phase("enable", 60000);
    disable_permille = 0;
    ctrl_enable = 1;

    // time loads restart the period
    load_permille = 1;
    run_phase("time loads", 60000);
    load_permille = 0;

    // everything at once, with a slow timeline
    coll_pct = 2;
    disable_permille = 1;
    load_permille = 1;
    ready_pct = 10;
    run_phase("mixed", 80000);

    $display("requests %0d collisions applied %0d time loads %0d windows %0d", n_requests,
             n_collided, n_loads, n_windows);
    $display("collisions while a request was offered %0d", n_coll_offered);
    if (n_collided == 0) fail("no collision applied");
    if (n_coll_offered == 0) fail("no collision while a request was offered");
    if (n_loads == 0) fail("no time load");
    if (n_windows == 0) fail("no discovery window placed");
    if (errors == 0) $display("TEST PASSED kd_disc_win_unit");
    else $display("TEST FAILED kd_disc_win_unit: %s (%0d errors)", first_error, errors);
    $finish;
  end

endmodule
