typedef class kd_scoreboard;

// RECEIVER MODEL
// Delivers REPORT and REGISTER_ACK records on s_rpt once the OLT time has
// reached their arrival, and burst events on s_burst once the segment ends.
class kd_mac;
  virtual kd_stream_if rpt_bus;
  virtual kd_stream_if burst_bus;
  virtual kd_time_if   tb;
  kd_scoreboard        scoreboard;
  kd_rand              rng;
  kd_upstream          reports[$];
  kd_upstream          bursts[$];
  kd_upstream          raw[$];           // records a test sends as they are
  bit                  hold;             // stop delivering REPORTs
  int unsigned         drop_permille;    // REPORTs lost on the fibre
  int unsigned         dropped;
  bit [31:0]           last_burst_end;
  bit                  burst_seen;
  int unsigned         overlaps;
  bit                  burst_hold;       // stop delivering segments
  int                  drop_link = -1;   // lose this link's next REPORT
  int unsigned         segments_sent;

  function new(virtual kd_stream_if rpt_bus, virtual kd_stream_if burst_bus,
               virtual kd_time_if tb, kd_rand rng);
    this.rpt_bus = rpt_bus;
    this.burst_bus = burst_bus;
    this.tb = tb;
    this.rng = rng;
  endfunction

  function void flush();
    reports.delete();
    bursts.delete();
    raw.delete();
    burst_seen = 0;
    rpt_bus.tvalid = 0;
    burst_bus.tvalid = 0;
  endfunction

  function void insert(ref kd_upstream items[$], kd_upstream item);
    int i = items.size();
    while (i > 0 && tdiff(items[i-1].arrival, item.arrival) > 0) i--;
    items.insert(i, item);
  endfunction

  function void push_report(kd_upstream item);
    if (item.record[`KD_R_TYPE] == `KD_RT_REPORT && item.record[`KD_R_LINK] == drop_link) begin
      drop_link = -1;
      dropped++;
      return;
    end
    if (item.record[`KD_R_TYPE] == `KD_RT_REPORT && drop_permille != 0 && rng.chance(drop_permille)) begin
      dropped++;
      return;
    end
    insert(reports, item);
  endfunction

  function void push_burst(kd_upstream item);
    insert(bursts, item);
  endfunction

  function kd_upstream next_report();
    if (raw.size() > 0) return raw.pop_front();
    if (!hold && reports.size() > 0 && tdiff(tb.now, reports[0].arrival) >= 0) return reports.pop_front();
    return null;
  endfunction

  task automatic run_rpt();
    kd_upstream item;
    bit fired = 0;
    rpt_bus.tvalid = 0;
    rpt_bus.tdata = 0;
    forever begin
      @(negedge rpt_bus.clk);
      if (fired || !tb.rst_n) rpt_bus.tvalid = 0;
      fired = 0;
      if (!rpt_bus.tvalid && tb.rst_n) begin
        item = next_report();
        if (item != null) begin
          rpt_bus.tvalid = 1;
          rpt_bus.tdata = item.record;
        end
      end
      #0.2;
      if (rpt_bus.tvalid && rpt_bus.tready) begin
        if (trace)
          tb_info($sformatf("s_rpt type %0d link %0d bytes %0d receive %0d now %0d", rpt_bus.tdata[`KD_R_TYPE],
                            rpt_bus.tdata[`KD_R_LINK], rpt_bus.tdata[`KD_R_QBYTES], rpt_bus.tdata[`KD_R_RXTIME],
                            tb.now));
        scoreboard.report(rpt_bus.tdata, tb.now, tb.cycle);
        fired = 1;
      end
    end
  endtask

  task automatic run_burst();
    kd_upstream item;
    bit fired = 0;
    burst_bus.tvalid = 0;
    burst_bus.tdata = 0;
    forever begin
      @(negedge burst_bus.clk);
      if (fired || !tb.rst_n) burst_bus.tvalid = 0;
      fired = 0;
      if (!burst_bus.tvalid && tb.rst_n && !burst_hold && bursts.size() > 0 &&
          tdiff(tb.now, bursts[0].burst_end) >= 0) begin
        item = bursts.pop_front();
        // segments at the receiver never overlap unless a test injects it
        if (!item.injected && burst_seen && tdiff(item.arrival, last_burst_end) < 0) begin
          overlaps++;
          tb_error($sformatf("burst of link %0d at %0d overlaps the previous one ending at %0d",
                             item.record[`KD_B_LINK], item.arrival, last_burst_end));
        end
        if (!item.injected) begin
          burst_seen = 1;
          last_burst_end = item.burst_end;
        end
        burst_bus.tvalid = 1;
        burst_bus.tdata = item.record;
      end
      #0.2;
      if (burst_bus.tvalid && burst_bus.tready) begin
        if (trace)
          tb_info($sformatf("s_burst link %0d status %0d unknown %0d cont %0d start %0d end %0d now %0d",
                            burst_bus.tdata[`KD_B_LINK], burst_bus.tdata[`KD_B_STATUS],
                            burst_bus.tdata[`KD_B_UNKNOWN], burst_bus.tdata[`KD_B_CONT],
                            burst_bus.tdata[`KD_B_START], burst_bus.tdata[`KD_B_END], tb.now));
        segments_sent++;
        scoreboard.burst(burst_bus.tdata, tb.now);
        fired = 1;
      end
    end
  endtask
endclass

// GATE SINK
// Random backpressure, with stalls up to the specification's longest.
class kd_gate_sink;
  virtual kd_stream_if bus;
  virtual kd_time_if   tb;
  kd_scoreboard        scoreboard;
  kd_rand              rng;
  int unsigned         stall_permille;   // chance per clock that a stall starts
  int unsigned         stall_max = `KD_GATE_STALL_MAX;
  int unsigned         stall_left;
  int                  stall_link = -1;  // stall once this link's record is presented
  int                  stall_kind = `KD_GT_GATE;
  int unsigned         longest_stall;
  int unsigned         low_run;
  bit                  pending;
  bit [127:0]          pending_data;
  bit [31:0]           presented;
  longint unsigned     presented_clock;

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
      // tvalid and tdata have settled since the rising edge, so the stall can
      // start in the very clock the GATE is presented.
      if (stall_link >= 0 && bus.tvalid && bus.tdata[`KD_G_TYPE] == stall_kind &&
          bus.tdata[`KD_G_LINK] == stall_link) begin
        stall_left = stall_max;
        stall_link = -1;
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
      if (pending && !bus.tvalid) tb_error("m_gate_tvalid fell without a transfer");
      if (pending && bus.tvalid && bus.tdata != pending_data) tb_error("m_gate_tdata changed while stalled");
      if (bus.tvalid && !pending) begin
        pending = 1;
        pending_data = bus.tdata;
        if (bus.tdata[`KD_G_TYPE] == `KD_GT_GATE) scoreboard.model.presented_link = bus.tdata[`KD_G_LINK];
        presented = tb.now;
        presented_clock = tb.cycle;
      end
      if (bus.tvalid && bus.tready) begin
        if (trace)
          tb_info($sformatf("m_gate type %0d link %0d serial %0d bundle %0d start %0d length %0d, presented %0d now %0d",
                            bus.tdata[`KD_G_TYPE], bus.tdata[`KD_G_LINK], bus.tdata[`KD_G_SERIAL],
                            bus.tdata[`KD_G_BUNDLE], bus.tdata[`KD_G_START], bus.tdata[`KD_G_LENGTH],
                            presented, tb.now));
        pending = 0;
        scoreboard.model.presented_link = -1;
        scoreboard.presented_clock = presented_clock;
        scoreboard.gate(bus.tdata, presented, tb.now, tb.cycle);
      end
    end
  endtask
endclass
