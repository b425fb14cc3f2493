class kd_env;
  virtual kd_time_if   tb;
  virtual kd_axil_if   axil;
  virtual kd_stream_if rpt_bus;
  virtual kd_stream_if burst_bus;
  virtual kd_stream_if gate_bus;

  kd_rand              rng;
  kd_ref_model         model;
  kd_axil_sw           sw;
  kd_mac               mac;
  kd_gate_sink         sink;
  kd_scoreboard        scoreboard;
  kd_onu               onus[`KD_NONU];
  virtual kd_stream_if map_bus;
  kd_map_sink          map_sink;   // framed build only

  function new(virtual kd_time_if tb, virtual kd_axil_if axil, virtual kd_stream_if rpt_bus,
               virtual kd_stream_if burst_bus, virtual kd_stream_if gate_bus, int unsigned seed);
    this.tb = tb;
    this.axil = axil;
    this.rpt_bus = rpt_bus;
    this.burst_bus = burst_bus;
    this.gate_bus = gate_bus;
    rng = new(seed, 0);
    model = new();
    sw = new(axil, tb, model, rand_stream(seed, 1));
    mac = new(rpt_bus, burst_bus, tb, rand_stream(seed, 2));
    sink = new(gate_bus, tb, rand_stream(seed, 3));
    scoreboard = new(model, mac, tb);
    mac.scoreboard = scoreboard;
    sink.scoreboard = scoreboard;
    sw.idle();
    tb.load = 0;
    tb.load_time = 0;
  endfunction

  function void attach_map(virtual kd_stream_if map_bus);
    this.map_bus = map_bus;
    framed_build = 1;
    map_sink = new(map_bus, tb, rand_stream(test_seed, 4));
    map_sink.scoreboard = scoreboard;
    scoreboard.frames = new(model);
  endfunction

  function kd_onu onu(int index, int unsigned rtt, kd_onu_entry_t params);
    if (onus[index] == null) onus[index] = new(index, rand_stream(test_seed, 100 + index));
    onus[index].rtt = rtt;
    onus[index].rtt_nominal = rtt;
    onus[index].params = params;
    onus[index].idle_late = framed_build;
    scoreboard.onus[index] = onus[index];
    return onus[index];
  endfunction

  task automatic start();
    fork
      sink.run();
      mac.run_rpt();
      mac.run_burst();
      clock_loop();
    join_none
    if (map_sink != null)
      fork
        map_sink.run();
      join_none
  endtask

  task automatic clock_loop();
    forever begin
      @(negedge tb.clk);
      #0.3;
      if (tb.rst_n) scoreboard.step(tb.now);
    end
  endtask

  task automatic clocks(int unsigned count);
    repeat (count) @(negedge tb.clk);
  endtask

  // RESET
  // Every model forgets its state with the block. Records in flight on the
  // fibre are lost, as they would be for a restarted MAC.
  task automatic reset_assert();
    @(negedge tb.clk);
    reset_assert_now();
  endtask

  // Called just after a falling edge, before the monitors judge the handshakes of the
  // coming rising edge.
  task automatic reset_assert_now();
    tb.rst_n = 0;
    model.reset();
    scoreboard.reset();
    mac.flush();
    sw.idle();
    sw.events_popped.delete();
    foreach (onus[i]) if (onus[i] != null) onus[i].reset();
  endtask

  task automatic reset_release();
    @(negedge tb.clk);
    tb.rst_n = 1;
  endtask

  task automatic reset(int unsigned length = 8);
    reset_assert();
    clocks(length);
    reset_release();
    clocks(2);
  endtask
endclass
