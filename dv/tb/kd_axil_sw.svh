// Software model: register access, table programming, commit and interrupt service
class kd_axil_sw;
  virtual kd_axil_if bus;
  virtual kd_time_if tb;
  kd_ref_model       model;
  semaphore          lock;
  kd_rand            rng;
  int unsigned       timeout_clocks = 2000;
  int unsigned       commit_polls = 5000;    // COMMIT_STATUS reads before a commit counts as lost
  bit                isr_running;
  bit                in_service;
  int unsigned       irq_seen[`KD_IRQ_W];
  bit [31:0]         events_popped[$];
  longint unsigned   response_clock;     // of the last CTRL write

  function new(virtual kd_axil_if bus, virtual kd_time_if tb, kd_ref_model model, kd_rand rng);
    this.bus = bus;
    this.tb = tb;
    this.model = model;
    this.rng = rng;
    lock = new(1);
  endfunction

  function void idle();
    bus.awvalid = 0;
    bus.awaddr = 0;
    bus.awprot = 0;
    bus.wvalid = 0;
    bus.wdata = 0;
    bus.wstrb = 0;
    bus.bready = 0;
    bus.arvalid = 0;
    bus.araddr = 0;
    bus.arprot = 0;
    bus.rready = 0;
  endfunction

  // BUS CYCLES
  // Signals change at the falling edge and a handshake is judged just after
  // it, when every combinational ready has settled for the next rising edge.
  // A CTRL write given through write() reaches the model in its response
  // clock, which is sampled ahead of the stream monitors of that clock.
  task automatic raw_write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb, output bit [1:0] resp,
                           input bit track_ctrl = 0);
    bit address_done = 0;
    bit data_done = 0;
    int unsigned waited = 0;
    lock.get();
    @(negedge bus.clk);
    bus.awvalid = 1;
    bus.awaddr = addr;
    bus.awprot = 3'(rng.next());
    bus.wvalid = 1;
    bus.wdata = data;
    bus.wstrb = strb;
    bus.bready = 1;
    while (!(address_done && data_done)) begin
      #0.2;
      if (bus.awvalid && bus.awready) address_done = 1;
      if (bus.wvalid && bus.wready) data_done = 1;
      @(negedge bus.clk);
      if (address_done) bus.awvalid = 0;
      if (data_done) bus.wvalid = 0;
      if (++waited > timeout_clocks) begin
        tb_error($sformatf("AXI write 0x%03x not accepted", addr));
        break;
      end
    end
    waited = 0;
    forever begin
      #0.1;
      if (bus.bvalid) break;
      @(negedge bus.clk);
      if (++waited > 100_000) begin
        tb_error($sformatf("AXI write 0x%03x without response", addr));
        break;
      end
    end
    resp = bus.bresp;
    if (track_ctrl && addr == `KD_A_CTRL && resp == 0) ctrl_written(data);
    @(negedge bus.clk);
    bus.bready = 0;
    lock.put();
  endtask

  task automatic raw_read(bit [11:0] addr, output bit [31:0] data, output bit [1:0] resp);
    int unsigned waited = 0;
    lock.get();
    @(negedge bus.clk);
    bus.arvalid = 1;
    bus.araddr = addr;
    bus.arprot = 3'(rng.next());
    bus.rready = 1;
    forever begin
      #0.2;
      if (bus.arready) break;
      @(negedge bus.clk);
      if (++waited > timeout_clocks) begin
        tb_error($sformatf("AXI read 0x%03x not accepted", addr));
        break;
      end
    end
    @(negedge bus.clk);
    bus.arvalid = 0;
    waited = 0;
    forever begin
      #0.2;
      if (bus.rvalid) break;
      @(negedge bus.clk);
      if (++waited > timeout_clocks) begin
        tb_error($sformatf("AXI read 0x%03x without response", addr));
        break;
      end
    end
    data = bus.rdata;
    resp = bus.rresp;
    @(negedge bus.clk);
    bus.rready = 0;
    lock.put();
  endtask

  task automatic write(bit [11:0] addr, bit [31:0] data);
    bit [1:0] resp;
    raw_write(addr, data, 4'hf, resp, 1);
    if (resp != 0) tb_error($sformatf("write 0x%03x: response %0d", addr, resp));
    if (addr >= `KD_A_SHADOW && addr < `KD_A_SHADOW + 4 * `KD_NGP)
      model.gp_shadow[(addr - `KD_A_SHADOW) / 4] = data & gp_mask((addr - `KD_A_SHADOW) / 4);
    if (addr == `KD_A_CNT_CLEAR && data[0]) begin
      model.stat.clear();
      foreach (model.count[i]) model.count[i] = 0;
    end
  endtask

  // CTRL
  // The write governs the intake from its response clock. A re-poll that the
  // model took shortly before a fall may still have been pending in the
  // block, so it stays open until its GATE shows or the model gives it up.
  function void ctrl_written(bit [31:0] data);
    response_clock = tb.cycle;
    if (data[`KD_CTRL_ENABLE] && !model.enable) begin
      model.settle_repolls(tb.now, 1);
      model.enable = 1;
      model.deregisters_released(tb.now);
      model.stat.restart();
      model.release_repolls(tb.now);
    end else if (!data[`KD_CTRL_ENABLE] && model.enable) begin
      model.enable = 0;
      model.fall(tb.now);
    end
  endfunction

  // STATISTICS
  // Takes one link's snapshot and returns the three 48-bit counters.
  task automatic stat_read(int link, bit clear, output longint unsigned values[3]);
    bit [31:0] words[6];
    write(`KD_A_STAT_CMD, 32'(link) | (32'(clear) << `KD_CMD_CLEAR));
    wait_command(`KD_A_STAT_CMD);
    for (int i = 0; i < 6; i++) read(`KD_A_STAT_DATA0 + 12'(4 * i), words[i]);
    for (int k = 0; k < 3; k++) values[k] = {words[2*k+1][15:0], words[2*k]};
  endtask

  task automatic read(bit [11:0] addr, output bit [31:0] data);
    bit [1:0] resp;
    raw_read(addr, data, resp);
    if (resp != 0) tb_error($sformatf("read 0x%03x: response %0d", addr, resp));
  endtask

  task automatic set_param(int index, bit [31:0] value);
    write(`KD_A_SHADOW + 12'(4 * index), value);
  endtask

  // TABLES
  task automatic wait_command(bit [11:0] addr);
    bit [31:0] value;
    int unsigned polls = 0;
    do begin
      read(addr, value);
      if (++polls > 1000) begin
        tb_error($sformatf("command 0x%03x stays BUSY", addr));
        break;
      end
    end while (value[`KD_CMD_BUSY]);
  endtask

  task automatic write_link(int index, kd_link_entry_t entry);
    write(`KD_A_LINK_DATA0, {entry.weight, 1'b0, entry.onu, 1'b0, entry.llid});
    write(`KD_A_LINK_DATA1, {entry.enable, 7'd0, entry.f});
    write(`KD_A_LINK_DATA2, {8'd0, entry.a});
    write(`KD_A_LINK_DATA3, {8'd0, entry.p});
    write(`KD_A_LINK_CMD, 32'(index) | (32'd1 << `KD_CMD_WRITE));
    wait_command(`KD_A_LINK_CMD);
    model.link_shadow[index] = entry;
    model.link_dirty[index] = 1;
  endtask

  task automatic read_link(int index, bit active, output bit [31:0] words[4],
                           output bit [31:0] status, output bit [31:0] dynamic);
    write(`KD_A_LINK_CMD, 32'(index) | (32'(active) << `KD_CMD_ACTIVE));
    wait_command(`KD_A_LINK_CMD);
    for (int i = 0; i < 4; i++) read(`KD_A_LINK_DATA0 + 12'(4 * i), words[i]);
    read(`KD_A_LINK_STATUS, status);
    read(`KD_A_LINK_DYN, dynamic);
  endtask

  task automatic write_onu(int index, kd_onu_entry_t entry);
    write(`KD_A_ONU_DATA0, {entry.report, entry.guard});
    write(`KD_A_ONU_DATA1, {entry.laser_off, entry.laser_on});
    write(`KD_A_ONU_DATA2, {16'd0, entry.sync});
    write(`KD_A_ONU_CMD, 32'(index) | (32'd1 << `KD_CMD_WRITE));
    wait_command(`KD_A_ONU_CMD);
    model.onu_shadow[index] = entry;
  endtask

  // COMMIT
  // The swap clock lies after the sampling of the last read that shows the
  // old epoch and before the end of the first read that shows the new one.
  task automatic status_read(int old_epoch, output bit [31:0] status);
    bit [31:0] sampled_after = tb.now;
    int unsigned loads = model.load_serial;
    read(`KD_A_COMMIT_STAT, status);
    if (!model.commit_open || model.load_serial != loads) return;
    if (status[15:8] == 8'(old_epoch)) model.land_low = sampled_after;
    else if (!model.land_seen) begin
      model.land_high = tb.now;
      model.land_seen = 1;
    end
  endtask

  // Returns the cause the block reported. The model predicts it from the
  // shadow set and takes the new values when the block reports the landing.
  task automatic commit(output int cause);
    bit [31:0] status;
    int expected = model.validate();
    int old_epoch = model.epoch;
    int unsigned polls = 0;

    if (expected == `KD_CE_NONE) model.commit_begin(tb.now);
    write(`KD_A_COMMIT, 1);
    do begin
      status_read(old_epoch, status);
      if (++polls > commit_polls) begin
        tb_error("commit never completes");
        break;
      end
    end while (status[0] || status[1]);

    cause = status[2] ? int'(status[7:4]) : `KD_CE_NONE;
    if (trace) tb_info($sformatf("commit done, COMMIT_STATUS 0x%04x now %0d", status[15:0], tb.now));
    if (cause != expected)
      tb_error($sformatf("commit cause %0d, model expects %0d", cause, expected));
    if (expected == `KD_CE_NONE && status[2]) model.commit_open = 0;
    if (!status[2] && status[7:4] != 0)
      tb_error($sformatf("landed commit reads cause %0d", status[7:4]));
    if (expected == `KD_CE_NONE) begin
      model.commit_land(tb.now);
      if (status[15:8] != 8'(model.epoch))
        tb_error($sformatf("epoch %0d after commit, expected %0d", status[15:8], model.epoch));
    end else begin
      model.bump(`KD_C_COMMIT_ERR);
      if (status[15:8] != 8'(old_epoch))
        tb_error($sformatf("epoch moved to %0d on a failed commit", status[15:8]));
    end
  endtask

  // INTERRUPT SERVICE
  // Pops every event into events_popped and clears the causes it served.
  task automatic service();
    bit [31:0] status;
    bit [31:0] enabled;
    bit [31:0] count;
    bit [31:0] word;
    in_service = 1;
    read(`KD_A_IRQ_STATUS, status);
    read(`KD_A_IRQ_ENABLE, enabled);
    if ((status & enabled) == 0 && tb.irq)
      tb_error($sformatf("irq high with IRQ_STATUS 0x%02x and IRQ_ENABLE 0x%02x", status, enabled));
    for (int i = 0; i < `KD_IRQ_W; i++) if (status[i]) irq_seen[i]++;
    if (status[`KD_IRQ_EVENT]) begin
      read(`KD_A_EVT_STATUS, count);
      repeat (count[5:0]) begin
        read(`KD_A_EVT_DATA, word);
        events_popped.push_back(word);
      end
    end
    if (status != 0) write(`KD_A_IRQ_STATUS, status);
    in_service = 0;
  endtask

  task automatic run_isr();
    isr_running = 1;
    while (isr_running) begin
      @(negedge bus.clk);
      if (isr_running && tb.irq && tb.rst_n) service();
    end
  endtask

  // Returns once no service routine is on the bus, so a reset can follow.
  task automatic stop_isr();
    isr_running = 0;
    wait (!in_service);
  endtask
endclass
