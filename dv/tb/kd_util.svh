// TEST STATUS
string       test_name = "none";
int unsigned test_seed = 1;
int unsigned error_count = 0;
string       first_error = "";
longint unsigned watchdog_cycles = 2_000_000;
bit          test_done = 0;
bit          trace = 0;     // +TRACE prints every record handshake
bit          framed_build = 0;  // kd_top_frame is the DUT
bit          tick_every_clock = 0;  // mpcp_tick high in every clock, set in a test's new()

// COMMIT PROBE
// Set by kd_tb at every commit release: clocks from the swap to the release
// and table requests the intake sent in between.
int unsigned probe_hold_clocks = 0;
int unsigned probe_hold_tables = 0;
int unsigned probe_releases = 0;
// Table requests leaving the intake, per link, by the entry they write
int unsigned probe_table_live[`KD_NLINK];
int unsigned probe_table_zero[`KD_NLINK];
// Polling cycle of the last granting request per link, as the intake numbered
// it, and the latest cycle number. Both are -1 until the first such request.
int          probe_served_cycle[`KD_NLINK];
int          probe_cycle = -1;
// Clock, counted as tb.cycle, of the last RETIRE entry handed to the intake,
// and its link
longint unsigned probe_retire_clock = 0;
int          probe_retire_link = -1;
int unsigned probe_retires = 0;
// High in a clock in which a per-link counter update enters a statistics bank,
// sampled at every falling edge. Polling build only.
bit          probe_stat_update = 0;

// FAULT INJECTION
// A test sets fault_sei_left, and kd_tb forces kd_tl's SEI back to now in that many
// start steps that would then land on the window before, recording each one's link
// and clock. Polling build only.
int unsigned fault_sei_left = 0;
int          fault_links[$];
longint unsigned fault_clocks[$];

// The run ends at its first error. A failing long test would otherwise run on
// to its watchdog or the wall-clock limit and only repeat the first finding.
function automatic void tb_error(string msg);
  error_count++;
  if (error_count == 1) first_error = msg;
  if (error_count <= 20) $display("[%0t] ERROR %s", $time, msg);
  if (!test_done) tb_finish();
endfunction

function automatic void tb_info(string msg);
  $display("[%0t] %s", $time, msg);
endfunction

// Prints the single result line. A failing test leaves through $fatal so
// the simulator exits non-zero.
function automatic void tb_finish(string reason = "");
  if (test_done) return;
  test_done = 1;
  if (reason != "") tb_error(reason);
  if (error_count == 0) begin
    $display("TEST PASSED %s", test_name);
    $finish;
  end else begin
    $display("TEST FAILED %s: %s (%0d errors)", test_name, first_error, error_count);
    $fatal(1);
  end
endfunction

// TIME ARITHMETIC
function automatic int tdiff(bit [31:0] a, bit [31:0] b);
  return $signed(a - b);
endfunction

function automatic bit [31:0] tmax(bit [31:0] a, bit [31:0] b);
  return (tdiff(a, b) >= 0) ? a : b;
endfunction

function automatic longint unsigned umin(longint unsigned a, longint unsigned b);
  return (a < b) ? a : b;
endfunction

function automatic longint unsigned umax(longint unsigned a, longint unsigned b);
  return (a > b) ? a : b;
endfunction

// RANDOM NUMBERS
// Every model owns a generator seeded from the test seed, so adding a thread
// or a model does not change the stimulus of the others.
class kd_rand;
  bit [63:0] state;

  function new(longint unsigned seed, int unsigned stream = 0);
    state = seed * 64'h9e37_79b9_7f4a_7c15 + {32'd0, stream} * 64'hbf58_476d_1ce4_e5b9 + 1;
    repeat (4) void'(next());
  endfunction

  function bit [31:0] next();
    state ^= state >> 12;
    state ^= state << 25;
    state ^= state >> 27;
    return 32'((state * 64'h2545_f491_4f6c_dd1d) >> 32);
  endfunction

  function int unsigned range(int unsigned low, int unsigned high);
    if (high <= low) return low;
    return low + next() % (high - low + 1);
  endfunction

  function bit chance(int unsigned permille);
    return (next() % 1000) < permille;
  endfunction
endclass

function automatic kd_rand rand_stream(longint unsigned seed, int unsigned stream);
  kd_rand generator = new(seed, stream);
  return generator;
endfunction
