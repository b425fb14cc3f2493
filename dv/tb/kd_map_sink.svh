// MAP SINK
// Random backpressure within the MAC's longest stall, and a long stall on
// request that holds a map past the deadline of the next one.
class kd_map_sink;
  virtual kd_stream_if bus;
  virtual kd_time_if   tb;
  kd_scoreboard        scoreboard;
  kd_rand              rng;
  int unsigned         stall_permille;   // chance per clock that a stall starts
  int unsigned         stall_max = `KD_GATE_STALL_MAX;
  int unsigned         stall_left;
  int unsigned         long_stall;       // clocks to hold the next header, past any deadline
  int unsigned         long_stalls;
  int unsigned         longest_stall;
  int unsigned         low_run;
  bit                  pending;
  bit [127:0]          pending_data;
  bit                  pending_last;
  bit [31:0]           presented;
  longint unsigned     presented_clock;
  int unsigned         maps_done;
  int unsigned         records;

  function new(virtual kd_stream_if bus, virtual kd_time_if tb, kd_rand rng);
    this.bus = bus;
    this.tb = tb;
    this.rng = rng;
  endfunction

  task automatic run();
    bus.tready = 0;
    forever begin
      @(negedge bus.clk);
      if (!tb.rst_n) begin
        pending = 0;
        stall_left = 0;
        bus.tready = 0;
        continue;
      end
      if (long_stall > 0 && bus.tvalid && bus.tdata[`KD_M_TYPE] == `KD_MT_HEADER) begin
        stall_left = long_stall;
        long_stall = 0;
        long_stalls++;
      end
      if (stall_left > 0) begin
        stall_left--;
        bus.tready = 0;
      end else if (stall_permille != 0 && bus.tready && rng.chance(stall_permille)) begin
        stall_left = rng.range(1, stall_max) - 1;
        bus.tready = 0;
      end else begin
        bus.tready = 1;
      end
      low_run = bus.tready ? 0 : low_run + 1;
      if (low_run > longest_stall) longest_stall = low_run;

      #0.2;
      if (pending && !bus.tvalid) tb_error("m_map_tvalid fell without a transfer");
      if (pending && bus.tvalid && (bus.tdata != pending_data || bus.tlast != pending_last))
        tb_error("m_map_tdata or m_map_tlast changed while stalled");
      if (bus.tvalid && !pending) begin
        pending = 1;
        pending_data = bus.tdata;
        pending_last = bus.tlast;
        presented = tb.now;
        presented_clock = tb.cycle;
        scoreboard.map_presented = 1;
      end
      if (bus.tvalid && bus.tready) begin
        if (trace)
          tb_info($sformatf("m_map type %0d link %0d serial %0d flags %03b last %0d %0d %0d, presented %0d now %0d",
                            bus.tdata[`KD_M_TYPE], bus.tdata[`KD_M_LINK], bus.tdata[`KD_M_SERIAL],
                            bus.tdata[123:121], bus.tlast, bus.tdata[63:32], bus.tdata[31:0], presented, tb.now));
        pending = 0;
        scoreboard.map_presented = 0;
        records++;
        if (bus.tlast) maps_done++;
        scoreboard.map(bus.tdata, bus.tlast, presented, presented_clock, tb.now, tb.cycle);
      end
    end
  endtask

  // Returns a few clocks after the next map has left, so that counters read
  // then do not meet a map.
  task automatic wait_map_done(longint unsigned limit);
    int unsigned from = maps_done;
    longint unsigned waited = 0;
    while (maps_done == from && waited < limit) begin
      @(negedge tb.clk);
      waited++;
    end
    if (maps_done == from) tb_error($sformatf("no map left within %0d clocks", limit));
    repeat (20) @(negedge tb.clk);
  endtask
endclass
