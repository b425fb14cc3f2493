`timescale 1ns / 1ps
`include "kd_defs.vh"

module kd_tb;
  import kd_tb_pkg::*;

  // CLOCK AND TIME BASE
  logic clk;
  // The first edge comes after every initial block has driven reset low.
  initial begin
    clk = 0;
    #10;
    forever #1.5 clk = ~clk;
  end

  kd_time_if   tb (.clk(clk));
  kd_axil_if   axil (.clk(clk));
  kd_stream_if rpt (.clk(clk));
  kd_stream_if burst (.clk(clk));
  kd_stream_if gate (.clk(clk));
  kd_stream_if map (.clk(clk));

  // Three ticks every 16 clocks give one 16 ns quantum per 5.33 clocks of 3 ns.
  // A test can tick in every clock instead, the fastest rate the ports allow.
  logic [3:0] phase;
  initial phase = 0;
  always @(posedge clk) phase <= phase + 1;
  assign tb.tick = tick_every_clock || (phase == 0) || (phase == 5) || (phase == 10);

  initial begin
    tb.now = 0;
    tb.cycle = 0;
    tb.post_reset = 0;
  end

  always @(posedge clk) begin
    tb.cycle <= tb.cycle + 1;
    if (!tb.rst_n) tb.now <= 0;
    else if (tb.load) tb.now <= tb.load_time;
    else if (tb.tick) tb.now <= tb.now + 1;
    tb.post_reset <= !tb.rst_n ? 0 : tb.post_reset + 1;
  end

  // DUT
`ifdef KD_FRAMED
  kd_top_frame u_dut (
      .clk            (clk),
      .rst_n          (tb.rst_n),
      .mpcp_tick      (tb.tick),
      .mpcp_load      (tb.load),
      .mpcp_load_time (tb.load_time),
      .s_axil_awvalid (axil.awvalid),
      .s_axil_awready (axil.awready),
      .s_axil_awaddr  (axil.awaddr),
      .s_axil_awprot  (axil.awprot),
      .s_axil_wvalid  (axil.wvalid),
      .s_axil_wready  (axil.wready),
      .s_axil_wdata   (axil.wdata),
      .s_axil_wstrb   (axil.wstrb),
      .s_axil_bvalid  (axil.bvalid),
      .s_axil_bready  (axil.bready),
      .s_axil_bresp   (axil.bresp),
      .s_axil_arvalid (axil.arvalid),
      .s_axil_arready (axil.arready),
      .s_axil_araddr  (axil.araddr),
      .s_axil_arprot  (axil.arprot),
      .s_axil_rvalid  (axil.rvalid),
      .s_axil_rready  (axil.rready),
      .s_axil_rdata   (axil.rdata),
      .s_axil_rresp   (axil.rresp),
      .s_rpt_tvalid   (rpt.tvalid),
      .s_rpt_tready   (rpt.tready),
      .s_rpt_tdata    (rpt.tdata),
      .s_burst_tvalid (burst.tvalid),
      .s_burst_tready (burst.tready),
      .s_burst_tdata  (burst.tdata),
      .m_map_tvalid   (map.tvalid),
      .m_map_tready   (map.tready),
      .m_map_tdata    (map.tdata),
      .m_map_tlast    (map.tlast),
      .irq            (tb.irq)
  );

  assign gate.tvalid = 1'b0;
  assign gate.tdata  = '0;
`else
  kd_top_poll u_dut (
      .clk            (clk),
      .rst_n          (tb.rst_n),
      .mpcp_tick      (tb.tick),
      .mpcp_load      (tb.load),
      .mpcp_load_time (tb.load_time),
      .s_axil_awvalid (axil.awvalid),
      .s_axil_awready (axil.awready),
      .s_axil_awaddr  (axil.awaddr),
      .s_axil_awprot  (axil.awprot),
      .s_axil_wvalid  (axil.wvalid),
      .s_axil_wready  (axil.wready),
      .s_axil_wdata   (axil.wdata),
      .s_axil_wstrb   (axil.wstrb),
      .s_axil_bvalid  (axil.bvalid),
      .s_axil_bready  (axil.bready),
      .s_axil_bresp   (axil.bresp),
      .s_axil_arvalid (axil.arvalid),
      .s_axil_arready (axil.arready),
      .s_axil_araddr  (axil.araddr),
      .s_axil_arprot  (axil.arprot),
      .s_axil_rvalid  (axil.rvalid),
      .s_axil_rready  (axil.rready),
      .s_axil_rdata   (axil.rdata),
      .s_axil_rresp   (axil.rresp),
      .s_rpt_tvalid   (rpt.tvalid),
      .s_rpt_tready   (rpt.tready),
      .s_rpt_tdata    (rpt.tdata),
      .s_burst_tvalid (burst.tvalid),
      .s_burst_tready (burst.tready),
      .s_burst_tdata  (burst.tdata),
      .m_gate_tvalid  (gate.tvalid),
      .m_gate_tready  (gate.tready),
      .m_gate_tdata   (gate.tdata),
      .irq            (tb.irq)
  );

  assign map.tvalid = 1'b0;
  assign map.tdata  = '0;
  assign map.tlast  = 1'b0;
`endif

  // RESET BEHAVIOUR
  // In reset and in the first clock after it, no port may take or offer a
  // transfer at the coming rising edge.
  always @(negedge clk) begin
    #0.25;
    if (tb.rst_n !== 1'b1 || tb.post_reset == 0) begin
      string when;
      when = (tb.rst_n !== 1'b1) ? "in reset" : "in the first clock after reset";
      if (axil.awready || axil.wready || axil.arready || rpt.tready || burst.tready)
        tb_error($sformatf("a port is ready %s (awready %0b wready %0b arready %0b s_rpt %0b s_burst %0b)",
                           when, axil.awready, axil.wready, axil.arready, rpt.tready, burst.tready));
      if (gate.tvalid || map.tvalid || axil.bvalid || axil.rvalid || tb.irq)
        tb_error($sformatf("an output is valid %s (m_gate %0b m_map %0b bvalid %0b rvalid %0b irq %0b)",
                           when, gate.tvalid, map.tvalid, axil.bvalid, axil.rvalid, tb.irq));
    end
  end

  // COMMIT PROBE
  // Polling build only, the framed tests do not use it. A gate-level netlist has no such
  // internal signals, so it runs only tests that do not read the probe.
`ifndef KD_FRAMED
`ifndef KD_GLS
  int unsigned hold_clocks;
  int unsigned hold_tables;

  always @(posedge clk) begin
    if (u_dut.u_core.commit_swap) begin
      hold_clocks = 0;
      hold_tables = 0;
    end else begin
      hold_clocks = hold_clocks + 1;
    end
    if (u_dut.u_core.u_rpt.table_push) hold_tables = hold_tables + 1;
    if (u_dut.u_core.commit_release) begin
      probe_hold_clocks = hold_clocks;
      probe_hold_tables = hold_tables;
      probe_releases = probe_releases + 1;
    end
  end

  wire [`KD_RQ_W-1:0] rpt_request = u_dut.u_core.u_rpt.m_req_data;

  always @(posedge clk) begin
    if (tb.rst_n && u_dut.u_core.u_rpt.m_req_valid && u_dut.u_core.u_rpt.m_req_ready &&
        rpt_request[`KD_RQ_SYNC]) begin
      if (rpt_request[`KD_RQ_LIVE]) probe_table_live[rpt_request[`KD_RQ_LINK]]++;
      else probe_table_zero[rpt_request[`KD_RQ_LINK]]++;
    end
  end

  initial foreach (probe_served_cycle[i]) probe_served_cycle[i] = -1;

  always @(posedge clk) begin
    if (tb.rst_n && u_dut.u_core.u_rpt.m_req_valid && u_dut.u_core.u_rpt.m_req_ready &&
        !rpt_request[`KD_RQ_SYNC]) begin
      probe_cycle = int'(rpt_request[`KD_RQ_CYCLE]);
      probe_served_cycle[rpt_request[`KD_RQ_LINK]] = probe_cycle;
    end
  end

  // RETIRE PROBE
  always @(posedge clk)
    if (tb.rst_n && u_dut.u_core.u_rpt.rp_retire_valid) begin
      probe_retire_clock = tb.cycle;
      probe_retire_link = int'(u_dut.u_core.u_rpt.rp_retire_link);
      probe_retires = probe_retires + 1;
    end

  // STATISTICS PROBE
  always @(negedge clk) probe_stat_update = u_dut.u_core.u_stat.pr_valid || u_dut.u_core.u_stat.us_valid;

  // FAULT INJECTION
  // The overlap guard cannot fire under legal stimulus. This forces kd_tl's start
  // floor (u_tl.floor_reg, the later of SEI and the spacing bound) back to now for
  // one clock in the start step of a leader whose round-trip start lies before the
  // clear time of the window before it, so the window lands on that window and the
  // guard must move it. The first of a pair is forced only while the next request
  // already waits, so the two come a placement apart.
  int tl_taken_link = -1;
  bit floor_forced = 0;
  wire [`KD_TIME_W-1:0] tl_clear_ahead = u_dut.u_core.u_tl.tail_clear_reg - u_dut.u_core.u_tl.reach_reg;
  wire tl_would_meet = u_dut.u_core.u_tl.state_reg == 4'd4 && u_dut.u_core.u_tl.tail_valid_reg &&
      !u_dut.u_core.u_tl.can_follow && !tl_clear_ahead[`KD_TIME_W-1] && tl_clear_ahead != 0;

  always @(posedge clk) begin
    if (u_dut.u_core.u_tl.s_disc_valid && u_dut.u_core.u_tl.s_disc_ready)
      tl_taken_link = int'(u_dut.u_core.u_tl.s_disc_data[`KD_GR_LINK]);
    else if (u_dut.u_core.u_tl.s_grant_valid && u_dut.u_core.u_tl.s_grant_ready)
      tl_taken_link = int'(u_dut.u_core.u_tl.s_grant_data[`KD_GR_LINK]);
  end

  always @(negedge clk) begin
    if (floor_forced) begin
      release u_dut.u_core.u_tl.floor_reg;
      floor_forced = 0;
    end else if (fault_sei_left > 0 && tl_would_meet &&
                 (fault_sei_left == 1 || u_dut.u_core.u_tl.s_grant_valid)) begin
      force u_dut.u_core.u_tl.floor_reg = u_dut.u_core.u_tl.now_reg;
      floor_forced = 1;
      fault_sei_left--;
      fault_links.push_back(tl_taken_link);
      fault_clocks.push_back(tb.cycle);
    end
  end
`endif
`endif

  // WATCHDOG
  always @(posedge clk)
    if (tb.cycle > watchdog_cycles) tb_finish($sformatf("watchdog after %0d clocks", tb.cycle));

  // TEST SELECTION
  initial begin
    kd_env env;
    kd_test_base test;
    longint unsigned limit;
    tb.rst_n = 0;
    tb.load = 0;
    tb.load_time = 0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "none";
    if (!$value$plusargs("SEED=%d", test_seed)) test_seed = 1;
    if ($value$plusargs("WATCHDOG=%d", limit)) watchdog_cycles = limit;
    trace = $test$plusargs("TRACE");
    env = new(tb, axil, rpt, burst, gate, test_seed);
`ifdef KD_FRAMED
    env.attach_map(map);
    // framed tests share names with polling ones, so they are looked up first
    test = create_test_frame(test_name, env);
    if (test == null) test = create_test(test_name, env);
`else
    test = create_test(test_name, env);
`endif
    if (test == null) tb_finish($sformatf("no test named %s", test_name));
    tb_info($sformatf("test %s seed %0d", test_name, test_seed));
    test.run();
  end
endmodule
