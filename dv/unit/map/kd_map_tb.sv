// Unit testbench of kd_map against a model of the map rules.
`include "kd_defs.vh"

// The model and stimulus classes live in the bench file, and lint does not follow
// class members through handles or the record fields a bench leaves unread.
/* verilator lint_off DECLFILENAME */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */

typedef bit [31:0] tq_t;
typedef bit [`KD_REC_W-1:0] rec_t;
typedef bit [`KD_MQ_W-1:0] mq_t;
typedef bit [`KD_Q_W-1:0] quanta_t;

localparam int MAP_DEPTH = `KD_MAP_DEPTH;
localparam int MAP_STORE = `KD_MAP_STORE;
localparam int MAP_MSG_DEPTH = `KD_MAP_MSG_DEPTH;
localparam int MAP_QUEUE = `KD_MAP_CLOSE_Q;

function automatic bit is_message(bit [3:0] record_type);
  return record_type == `KD_GT_REGISTER || record_type == `KD_GT_DEREGISTER;
endfunction

// ONE CLOSED MAP
class kd_map_frame;
  tq_t number;
  tq_t start;
  tq_t len;
  tq_t deadline;
  rec_t windows[$];
  quanta_t grants[$];
  int n_msgs;
  int sent;  // records that have left, header included

  function int total();
    return 1 + windows.size() + n_msgs;
  endfunction
endclass

// MODEL
class kd_map_model;
  rec_t parts[$];  // parts of open frames in arrival order
  quanta_t part_grants[$];
  tq_t part_frames[$];
  rec_t msgs[$];  // messages not yet sent, oldest first
  kd_map_frame waiting[$];
  kd_map_frame active;
  bit header_due;
  bit late_due;

  longint entries_sent;
  longint maps_sent;
  longint maps_late;

  // coverage
  int n_maps;
  int n_empty_maps;
  int n_no_parts;  // closes of frames without a part while later frames hold parts
  int n_full_frames;
  int n_queue_full;
  int n_store_full;
  int n_msg_full;
  int n_close_refused;
  int n_flush_active;
  int n_flush_waiting;
  int n_flush_open;
  int n_gate_presented;
  int max_frames_open;

  function void reset();
    parts.delete();
    part_grants.delete();
    part_frames.delete();
    msgs.delete();
    waiting.delete();
    active = null;
    header_due = 0;
    late_due = 0;
  endfunction

  // Windows in the store: open parts, closed maps and the rest of the active one.
  function int stored();
    int n = parts.size();
    foreach (waiting[i]) n += waiting[i].windows.size();
    if (active != null && active.sent <= active.windows.size())
      n += active.windows.size() - (active.sent == 0 ? 0 : active.sent - 1);
    return n;
  endfunction

  function int frames_open();
    int n = 0;
    foreach (part_frames[i]) if (i == 0 || part_frames[i] != part_frames[i-1]) n++;
    return n;
  endfunction

  // Map entry of a part or message
  static function rec_t entry_of(mq_t q);
    rec_t r = '0;
    bit [3:0] t = q[`KD_MQ_TYPE];
    r[127:124] = t;
    r[119:112] = q[`KD_MQ_LINK];
    r[110:96]  = q[`KD_MQ_LLID];
    r[94:88]   = q[`KD_MQ_ONU];
    r[87:80]   = q[`KD_MQ_SERIAL];
    if (is_message(t)) return r;
    r[123]   = q[`KD_MQ_BUNDLE] && t == `KD_GT_GATE;
    r[122]   = q[`KD_MQ_MORE];
    r[121]   = q[`KD_MQ_CONT];
    r[79:64] = q[`KD_MQ_RTT];
    r[63:32] = q[`KD_MQ_START];
    r[31:0]  = q[`KD_MQ_STOP];
    return r;
  endfunction

  static function rec_t header_of(kd_map_frame m);
    rec_t r = '0;
    r[127:124] = 4'd8;
    r[111:96] = 16'(m.windows.size() + m.n_msgs);
    r[95:64] = m.number;
    r[63:32] = m.start;
    r[31:0] = m.len;
    return r;
  endfunction

  // Record the active map shows next, with its data quanta when it is a window.
  function rec_t next_record(output quanta_t grant, output bit last, output bit window);
    int i = active.sent;
    int w = active.windows.size();
    last   = i == active.total() - 1;
    grant  = '0;
    window = 0;
    if (i == 0) return header_of(active);
    if (i - 1 < w) begin
      grant  = active.grants[i-1];
      window = 1;
      return active.windows[i-1];
    end
    return msgs[0];
  endfunction
endclass

// STIMULUS
class kd_map_stim;
  int part_pct = 40;
  int msg_pct = 3;
  int ready_pct = 80;
  int stall_pct = 0;  // per mille of clocks that start a stall
  int stall_max = `KD_GATE_STALL_MAX;
  int flush_pct = 0;  // per ten thousand
  int reset_pct = 0;
  int epoch_pct = 0;  // per ten thousand
  int epoch_close_pct = 0;  // closes that meet a bank change
  int gap_min = 300;
  int gap_max = 900;
  int late_min = 10;  // frame start less margin less now at the close
  int late_max = 200;
  int advance_pct = 2;  // chance that the next part goes to a later frame
  int disc_pct = 5;
  int range_pct = 5;
  int tick_pct = 25;

  tq_t last_start;
  bit [7:0] serial;

  function mq_t part(tq_t frame);
    mq_t q = '0;
    int kind = $urandom_range(99, 0);
    bit [3:0] t = `KD_GT_GATE;
    if (kind < disc_pct) t = `KD_GT_DISC;
    else if (kind < disc_pct + range_pct) t = `KD_GT_RANGE;
    serial++;
    last_start += tq_t'($urandom_range(40, 0));
    q[`KD_MQ_TYPE] = t;
    q[`KD_MQ_LINK] = 8'($urandom);
    q[`KD_MQ_ONU] = 7'($urandom);
    q[`KD_MQ_LLID] = 15'($urandom);
    q[`KD_MQ_SERIAL] = serial;
    q[`KD_MQ_GRANT] = 24'($urandom);
    q[`KD_MQ_BUNDLE] = 1'($urandom_range(1, 0));
    q[`KD_MQ_RTT] = 16'($urandom);
    if (t == `KD_GT_GATE) begin
      q[`KD_MQ_MORE] = $urandom_range(9, 0) == 0;
      q[`KD_MQ_CONT] = $urandom_range(9, 0) == 0;
    end
    q[`KD_MQ_FRAME] = frame;
    q[`KD_MQ_START] = last_start;
    q[`KD_MQ_STOP]  = last_start + tq_t'($urandom_range(300, 1));
    return q;
  endfunction

  function mq_t message();
    mq_t q = '0;
    q[`KD_MQ_TYPE] = ($urandom_range(1, 0) == 1) ? `KD_GT_REGISTER : `KD_GT_DEREGISTER;
    q[`KD_MQ_LINK] = 8'($urandom);
    q[`KD_MQ_ONU] = 7'($urandom);
    q[`KD_MQ_LLID] = 15'($urandom);
    q[`KD_MQ_SERIAL] = 8'($urandom);
    // kd_tl leaves these fields of a message as they are, and the map must not show them
    q[`KD_MQ_GRANT] = 24'($urandom);
    q[`KD_MQ_START] = $urandom;
    q[`KD_MQ_STOP] = $urandom;
    q[`KD_MQ_RTT] = 16'($urandom);
    q[`KD_MQ_FRAME] = $urandom;
    q[`KD_MQ_BUNDLE] = 1'($urandom);
    return q;
  endfunction
endclass

module kd_map_tb;

  localparam longint WATCHDOG = 400000;

  logic clk;
  logic rst_n = 0;
  logic [31:0] now = 0;
  logic flush = 0;
  logic [`KD_EPOCH_W-1:0] epoch = 0;
  logic [`KD_GP_VW-1:0] gp_bank0 = '0;
  logic [`KD_GP_VW-1:0] gp_bank1 = '0;
  logic close_valid = 0;
  wire close_ready;
  logic [`KD_FT_W-1:0] close_data = '0;
  logic s_mq_valid = 0;
  wire s_mq_ready;
  logic [`KD_MQ_W-1:0] s_mq_data = '0;
  wire msg_room;
  wire m_map_tvalid;
  logic m_map_tready = 0;
  wire [`KD_REC_W-1:0] m_map_tdata;
  wire m_map_tlast;
  wire pr_valid;
  wire [`KD_PR_W-1:0] pr_data;
  wire irq_deadline;
  wire [`KD_NCNT-1:0] cnt_inc;

  kd_map #(
      .STORE    (MAP_STORE),
      .MSG_DEPTH(MAP_MSG_DEPTH),
      .CLOSE_Q  (MAP_QUEUE)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .now         (now),
      .flush       (flush),
      .epoch       (epoch),
      .gp_bank0    (gp_bank0),
      .gp_bank1    (gp_bank1),
      .close_valid (close_valid),
      .close_ready (close_ready),
      .close_data  (close_data),
      .s_mq_valid  (s_mq_valid),
      .s_mq_ready  (s_mq_ready),
      .s_mq_data   (s_mq_data),
      .msg_room    (msg_room),
      .m_map_tvalid(m_map_tvalid),
      .m_map_tready(m_map_tready),
      .m_map_tdata (m_map_tdata),
      .m_map_tlast (m_map_tlast),
      .pr_valid    (pr_valid),
      .pr_data     (pr_data),
      .irq_deadline(irq_deadline),
      .cnt_inc     (cnt_inc)
  );

  initial clk = 0;
  always #5 clk = ~clk;

  kd_map_model model = new;
  kd_map_stim stim = new;
  longint cycle = 0;

  `include "kd_unit_util.svh"

  function automatic int margin_of(logic [`KD_EPOCH_W-1:0] e);
    logic [`KD_GP_VW-1:0] bank = e[0] ? gp_bank1 : gp_bank0;
    return int'(bank[32*`KD_GP_RTT_MAX+:16]) + int'(bank[32*`KD_GP_MAC_MARGIN+:16]);
  endfunction

  // MONITOR AND MODEL STEP
  bit run = 0;
  bit prev_valid = 0;
  bit prev_ready = 0;
  bit mq_taken = 0;
  bit close_taken = 0;
  int quiet = 0;  // clocks since the last close or part
  longint dut_gate_sent = 0;
  longint dut_map_sent = 0;
  longint dut_late = 0;

  task automatic monitor_step();
    bit active_at_start;
    bit start_now;
    bit fresh;
    bit in_message;
    int msgs_waiting;
    quanta_t grant;
    bit last;
    bit window;
    rec_t expect_record;
    cycle++;
    mq_taken = s_mq_valid && s_mq_ready;
    close_taken = close_valid && close_ready;
    if (!rst_n) begin
      if (m_map_tvalid !== 1'b0) fail("m_map_tvalid high in reset");
      model.reset();
      dut_gate_sent = model.entries_sent;
      dut_map_sent = model.maps_sent;
      dut_late = model.maps_late;
      run = 0;
      prev_valid = 0;
      quiet = 0;
      return;
    end

    // close and intake flow control
    if (model.waiting.size() >= MAP_QUEUE) model.n_queue_full++;
    if (model.waiting.size() >= MAP_QUEUE && close_ready !== 1'b0)
      fail("close_ready high with the close queue full");
    if (run && model.waiting.size() < MAP_QUEUE && quiet >= 3 && close_ready !== 1'b1)
      fail("close_ready low with room and no close or part for three clocks");
    if (close_valid && !close_ready) model.n_close_refused++;
    in_message = is_message(s_mq_data[`KD_MQ_TYPE]);
    if (run && model.msgs.size() < MAP_MSG_DEPTH && msg_room !== 1'b1)
      fail("msg_room low with room in the queue");
    if (model.msgs.size() >= MAP_MSG_DEPTH) model.n_msg_full++;
    if (s_mq_valid && !in_message && run && model.stored() < MAP_STORE && s_mq_ready !== 1'b1)
      fail("part refused with room in the store");
    if (s_mq_valid && !in_message && !s_mq_ready) model.n_store_full++;
    if (s_mq_valid && in_message && s_mq_ready !== msg_room)
      fail("message ready differs from msg_room");

    // presented record, judged late with now of its first clock
    if (irq_deadline !== model.late_due) fail("irq_deadline differs from the model");
    if (cnt_inc[`KD_C_MAP_LATE] !== model.late_due) fail("MAP_LATE differs from the model");
    model.late_due = 0;
    if (model.header_due) begin
      tq_t slack = now - model.active.deadline;
      if (m_map_tvalid !== 1'b1) fail("header not presented after its start");
      model.late_due = !slack[31] && slack != 0;
      if (model.late_due) model.maps_late++;
    end
    fresh = m_map_tvalid && !(prev_valid && !prev_ready);
    if (m_map_tvalid === 1'b1) begin
      if (model.active == null) begin
        fail("record presented without a map in progress");
      end else begin
        expect_record = model.next_record(grant, last, window);
        if (m_map_tdata !== expect_record)
          fail($sformatf("m_map_tdata %h expected %h", m_map_tdata, expect_record));
        if (m_map_tlast !== last) fail("m_map_tlast differs from the model");
        if (fresh && window && expect_record[127:124] == `KD_GT_GATE) begin
          model.n_gate_presented++;
          if (pr_valid !== 1'b1) fail("GATE entry presented without pr_valid");
          else if (pr_data !== {grant, expect_record[87:80], expect_record[119:112]})
            fail("pr_data differs from the model");
        end else if (pr_valid !== 1'b0) begin
          fail("pr_valid without a new GATE entry");
        end
      end
    end else if (pr_valid !== 1'b0) begin
      fail("pr_valid without a record");
    end

    // counters, which may lag the handshake by a clock or two
    dut_gate_sent += cnt_inc[`KD_C_GATE_SENT];
    dut_map_sent += cnt_inc[`KD_C_MAP_SENT];
    dut_late += cnt_inc[`KD_C_MAP_LATE];
    if (dut_gate_sent > model.entries_sent || dut_gate_sent + 2 < model.entries_sent)
      fail("GATE_SENT count off");
    if (dut_map_sent > model.maps_sent || dut_map_sent + 2 < model.maps_sent)
      fail("MAP_SENT count off");

    active_at_start = model.active != null;
    start_now = run && !active_at_start && model.waiting.size() > 0 && !flush;

    // record leaving
    if (m_map_tvalid && m_map_tready && model.active != null) begin
      expect_record = model.next_record(grant, last, window);
      if (model.active.sent > 0) model.entries_sent++;
      if (model.active.sent > model.active.windows.size()) void'(model.msgs.pop_front());
      model.active.sent++;
      if (last) begin
        model.maps_sent++;
        model.active = null;
      end
    end

    // intake
    if (mq_taken && in_message) begin
      model.msgs.push_back(kd_map_model::entry_of(s_mq_data));
    end else if (mq_taken && !flush) begin
      model.parts.push_back(kd_map_model::entry_of(s_mq_data));
      model.part_grants.push_back(s_mq_data[`KD_MQ_GRANT]);
      model.part_frames.push_back(s_mq_data[`KD_MQ_FRAME]);
    end

    msgs_waiting = model.msgs.size();

    // time load or close
    if (flush) begin
      if (model.active != null) model.n_flush_active++;
      if (model.waiting.size() > 0) model.n_flush_waiting++;
      if (model.parts.size() > 0) model.n_flush_open++;
      model.waiting.delete();
      model.parts.delete();
      model.part_grants.delete();
      model.part_frames.delete();
    end else if (close_taken) begin
      kd_map_frame m = new;
      m.number = close_data[`KD_FT_NUMBER];
      m.start = close_data[`KD_FT_START];
      m.len = close_data[`KD_FT_LEN];
      m.deadline = m.start - tq_t'(margin_of(epoch));
      while (model.part_frames.size() > 0 && model.part_frames[0] == m.number) begin
        m.windows.push_back(model.parts.pop_front());
        m.grants.push_back(model.part_grants.pop_front());
        void'(model.part_frames.pop_front());
      end
      if (m.windows.size() == 0 && model.parts.size() > 0) model.n_no_parts++;
      if (m.windows.size() == MAP_DEPTH) model.n_full_frames++;
      if (model.part_frames.size() > 0 && $signed(model.part_frames[0] - m.number) < 0)
        fail("stimulus left parts of a closed frame");
      model.waiting.push_back(m);
    end

    // header of the next map, with the messages taken up to this clock
    model.header_due = 0;
    if (start_now) begin
      model.active = model.waiting.pop_front();
      model.active.n_msgs = msgs_waiting;
      if (model.active.total() == 1) model.n_empty_maps++;
      model.n_maps++;
      model.header_due = 1;
    end
    if (model.frames_open() > model.max_frames_open) model.max_frames_open = model.frames_open();

    quiet = (close_taken || mq_taken) ? 0 : quiet + 1;
    prev_valid = m_map_tvalid;
    prev_ready = m_map_tready;
    run = 1;
  endtask

  initial
    forever begin
      @(posedge clk);
      monitor_step();
    end

  // DRIVERS
  // The driver plays kd_tl and kd_frame. Parts go to the write frame W in start order, no
  // close comes while a part is offered, and a message is offered only while msg_room is high.
  tq_t frame_c = 0;
  tq_t frame_w = 0;
  int  parts_in_w = 0;
  int  close_gap = 500;
  int  stall_run = 0;
  int  n_long_stall = 0;
  bit  traffic = 0;
  bit  closes_on = 1;

  task automatic drive_step();
    bit offered;
    if (!rst_n) begin
      s_mq_valid <= 0;
      close_valid <= 0;
      flush <= 0;
      frame_w = frame_c;
      parts_in_w = 0;
      return;
    end

    // bookkeeping of the last edge
    if (flush) begin
      frame_w = frame_c;
      parts_in_w = 0;
      close_valid <= 0;
    end else if (close_taken) begin
      frame_c++;
      if ($signed(frame_w - frame_c) < 0) begin
        frame_w = frame_c;
        parts_in_w = 0;
      end
      close_valid <= 0;
    end
    if (mq_taken || flush) s_mq_valid <= 0;
    offered = s_mq_valid && !mq_taken && !flush;

    // close when due and no part is on offer
    if (close_gap > 0) close_gap--;
    if (closes_on && close_gap == 0 && !offered && !(close_valid && !close_taken && !flush)) begin
      tq_t len = tq_t'($urandom_range(8000, 1024));
      int margin = margin_of(epoch);
      tq_t start = now + tq_t'(margin + $urandom_range(
          stim.late_max - stim.late_min, 0
      ) + stim.late_min);
      close_valid <= 1;
      close_data  <= {32'd0, len, len, start, frame_c};
      close_gap = $urandom_range(stim.gap_max, stim.gap_min);
      if ($urandom_range(99, 0) < stim.epoch_close_pct) epoch <= epoch + 1'b1;
    end else if (!offered && !(close_valid && !close_taken && !flush) && traffic) begin
      if ($urandom_range(99, 0) < stim.msg_pct) begin
        if (msg_room) begin
          s_mq_valid <= 1;
          s_mq_data  <= stim.message();
        end
      end else if ($urandom_range(
              99, 0
          ) < stim.part_pct && model.frames_open() < 400 && model.parts.size() < MAP_STORE) begin
        if (parts_in_w == MAP_DEPTH || $urandom_range(99, 0) < stim.advance_pct) begin
          frame_w += tq_t'($urandom_range(2, 1));
          parts_in_w = 0;
        end
        parts_in_w++;
        s_mq_valid <= 1;
        s_mq_data  <= stim.part(frame_w);
      end
    end

    flush <= $urandom_range(9999, 0) < stim.flush_pct;

    // ready with stalls
    if (stall_run > 0) begin
      stall_run--;
      m_map_tready <= 0;
    end else if ($urandom_range(999, 0) < stim.stall_pct) begin
      stall_run = $urandom_range(stim.stall_max, 1);
      if (stall_run > `KD_GATE_STALL_MAX) n_long_stall++;
      m_map_tready <= 0;
    end else begin
      m_map_tready <= $urandom_range(99, 0) < stim.ready_pct;
    end

    if ($urandom_range(9999, 0) < stim.epoch_pct) epoch <= epoch + 1'b1;
    if ($urandom_range(99, 0) < stim.tick_pct) now <= now + 1;
  endtask

  initial
    forever begin
      @(negedge clk);
      drive_step();
    end

  // PHASES
  task automatic drain(string name);
    longint start = cycle;
    int gap_min = stim.gap_min;
    int gap_max = stim.gap_max;
    traffic = 0;
    stim.gap_min = 5;
    stim.gap_max = 40;
    close_gap = 5;
    while (s_mq_valid || model.msgs.size() > 0 || model.waiting.size() > 0 ||
           model.active != null || model.parts.size() > 0) begin
      @(posedge clk);
      if (cycle - start > WATCHDOG) begin
        fail($sformatf("watchdog while draining phase %s", name));
        return;
      end
    end
    // Stop the closes so that the totals settle.
    closes_on = 0;
    while (close_valid || model.waiting.size() > 0 || model.active != null) @(posedge clk);
    repeat (4) @(posedge clk);
    closes_on = 1;
    stim.gap_min = gap_min;
    stim.gap_max = gap_max;
    if (dut_gate_sent != model.entries_sent)
      fail($sformatf("GATE_SENT %0d expected %0d", dut_gate_sent, model.entries_sent));
    if (dut_map_sent != model.maps_sent) fail("MAP_SENT total differs from the model");
    if (dut_late != model.maps_late) fail("MAP_LATE total differs from the model");
  endtask

  task automatic run_phase(string name, int clocks);
    longint start = cycle;
    traffic = 1;
    while (cycle - start < longint'(clocks)) begin
      @(posedge clk);
      if (stim.reset_pct > 0 && $urandom_range(9999, 0) < stim.reset_pct) begin
        @(negedge clk);
        rst_n <= 0;
        repeat ($urandom_range(4, 1)) @(negedge clk);
        rst_n <= 1;
      end
    end
    drain(name);
    $display("phase %s: %0d clocks, maps %0d (late %0d, empty %0d), entries %0d", name,
             cycle - start, model.n_maps, model.maps_late, model.n_empty_maps, model.entries_sent);
  endtask

  function automatic void set_margins(int rtt0, int mac0, int rtt1, int mac1);
    gp_bank0[32*`KD_GP_RTT_MAX+:32] = 32'(rtt0);
    gp_bank0[32*`KD_GP_MAC_MARGIN+:32] = 32'(mac0);
    gp_bank1[32*`KD_GP_RTT_MAX+:32] = 32'(rtt1);
    gp_bank1[32*`KD_GP_MAC_MARGIN+:32] = 32'(mac1);
  endfunction

  initial begin
    string only;
    int seed;
    if (!$value$plusargs("test=%s", only)) only = "";
    if ($value$plusargs("SEED=%d", seed)) void'($urandom(seed));
    set_margins(12500, 64, 3000, 200);
    repeat (4) @(negedge clk);
    rst_n <= 1;
    repeat (2) @(negedge clk);

    if (only == "" || only == "basic") run_phase("basic", 20000);

    // Many parts to a frame and many frames ahead, so kd_tl's frame limit and the store bind.
    if (only == "" || only == "full") begin
      stim.part_pct = 100;
      stim.msg_pct = 0;
      stim.advance_pct = 0;
      stim.gap_min = 1200;
      stim.gap_max = 2500;
      stim.ready_pct = 100;
      run_phase("full", 25000);
      stim.advance_pct = 30;
      stim.ready_pct   = 20;
      run_phase("far", 25000);
      stim.part_pct = 40;
      stim.msg_pct = 3;
      stim.advance_pct = 2;
      stim.gap_min = 300;
      stim.gap_max = 900;
      stim.ready_pct = 80;
    end

    // Stalls within the MAC's limit and beyond it make maps late and fill the close queue.
    if (only == "" || only == "stall") begin
      stim.part_pct  = 70;
      stim.stall_pct = 40;
      stim.ready_pct = 50;
      stim.gap_min   = 20;
      stim.gap_max   = 300;
      stim.late_min  = -20;
      stim.late_max  = 60;
      stim.tick_pct  = 100;
      run_phase("stall", 30000);
      stim.stall_max   = 600;
      stim.advance_pct = 20;
      run_phase("long_stall", 30000);
      stim.stall_max = `KD_GATE_STALL_MAX;
      stim.advance_pct = 2;
      stim.part_pct = 40;
      stim.stall_pct = 0;
      stim.ready_pct = 80;
      stim.gap_min = 300;
      stim.gap_max = 900;
      stim.late_min = 10;
      stim.late_max = 200;
      stim.tick_pct = 25;
    end

    // The message queue fills and the timeline serves parts meanwhile.
    if (only == "" || only == "messages") begin
      stim.msg_pct   = 40;
      stim.ready_pct = 30;
      stim.gap_min   = 100;
      stim.gap_max   = 1500;
      run_phase("messages", 20000);
      stim.msg_pct   = 3;
      stim.ready_pct = 80;
      stim.gap_min   = 300;
      stim.gap_max   = 900;
    end

    // Time loads in every state, with the bank changing under the late rule.
    if (only == "" || only == "flush") begin
      stim.flush_pct = 30;
      stim.epoch_pct = 20;
      stim.epoch_close_pct = 30;
      stim.msg_pct = 15;
      stim.ready_pct = 40;
      stim.gap_min = 50;
      stim.gap_max = 400;
      stim.late_min = -30;
      stim.late_max = 30;
      stim.advance_pct = 10;
      run_phase("flush", 30000);
      stim.stall_pct = 30;
      stim.stall_max = 300;
      stim.gap_min   = 10;
      stim.gap_max   = 100;
      run_phase("flush_stall", 30000);
      stim.stall_pct = 0;
      stim.stall_max = `KD_GATE_STALL_MAX;
      stim.flush_pct = 0;
      stim.epoch_pct = 0;
      stim.epoch_close_pct = 0;
      stim.msg_pct = 3;
      stim.ready_pct = 80;
      stim.gap_min = 300;
      stim.gap_max = 900;
      stim.late_min = 10;
      stim.late_max = 200;
      stim.advance_pct = 2;
    end

    // A reset lets the frame numbers start again just below the wrap.
    if (only == "" || only == "wrap") begin
      @(negedge clk);
      rst_n <= 0;
      @(negedge clk);
      rst_n <= 1;
      now   <= 32'hffff_f000;
      stim.last_start = 32'hffff_f000;
      frame_c = 32'hffff_fff0;
      frame_w = frame_c;
      parts_in_w = 0;
      stim.tick_pct = 100;
      stim.late_min = -40;
      stim.late_max = 40;
      stim.gap_min = 50;
      stim.gap_max = 300;
      stim.advance_pct = 10;
      run_phase("wrap", 20000);
      stim.tick_pct = 25;
      stim.late_min = 10;
      stim.late_max = 200;
      stim.gap_min = 300;
      stim.gap_max = 900;
      stim.advance_pct = 2;
    end

    if (only == "" || only == "reset") begin
      stim.reset_pct = 5;
      stim.msg_pct   = 10;
      run_phase("reset", 20000);
      stim.reset_pct = 0;
      stim.msg_pct   = 3;
    end

    $display("maps %0d late %0d empty %0d full %0d, closes of frames without parts %0d",
             model.n_maps, model.maps_late, model.n_empty_maps, model.n_full_frames,
             model.n_no_parts);
    $display("clocks with the close queue full %0d, closes refused %0d, most frames open %0d",
             model.n_queue_full, model.n_close_refused, model.max_frames_open);
    $display("parts refused %0d, clocks with the message queue full %0d", model.n_store_full,
             model.n_msg_full);
    $display("time loads with a map in progress %0d, with maps waiting %0d, with open parts %0d",
             model.n_flush_active, model.n_flush_waiting, model.n_flush_open);
    $display("GATE entries presented %0d, stalls beyond the limit %0d", model.n_gate_presented,
             n_long_stall);
    if (only == "") begin
      if (model.maps_late == 0) fail("no late map");
      if (model.n_empty_maps == 0) fail("no empty map");
      if (model.n_no_parts == 0) fail("no close of a frame without parts");
      if (model.n_full_frames == 0) fail("no map of a full frame");
      if (model.n_queue_full == 0) fail("close queue never full");
      if (model.n_store_full == 0) fail("store never full");
      if (model.n_msg_full == 0) fail("message queue never full");
      if (model.n_flush_active == 0) fail("no time load during a map");
      if (model.n_flush_waiting == 0) fail("no time load with maps waiting");
      if (model.n_flush_open == 0) fail("no time load with open parts");
      if (model.max_frames_open < 8) fail("fewer than eight frames open at once");
      if (n_long_stall == 0) fail("no stall beyond the limit");
    end

    finish_unit("kd_map_unit");
  end

  initial begin
    #(64'd10 * WATCHDOG * 20);
    $display("TEST FAILED kd_map_unit: watchdog");
    $fatal(1);
  end

endmodule
