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
localparam int MAP_MSG_DEPTH = `KD_MAP_MSG_DEPTH;
localparam int MAP_QUEUE = 4;  // closed maps that can wait for their header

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
  bit owns;
  bit buffer;
  bit late;
  int sent;  // records that have left, header included

  function int total();
    return 1 + windows.size() + n_msgs;
  endfunction
endclass

// MODEL
class kd_map_model;
  bit cur_buf;
  bit busy[2];
  rec_t parts[2][$];
  quanta_t part_grants[2][$];
  rec_t msgs[$];  // messages not yet sent, oldest first
  int claimed;  // of those, promised to the active and waiting maps
  kd_map_frame waiting[$];
  kd_map_frame active;
  bit header_due;
  int margin_prev;

  longint entries_sent;
  longint maps_sent;
  longint maps_late;

  // coverage
  int n_maps;
  int n_empty_maps;
  int n_full;
  int n_no_buffer;
  int n_queued;
  int n_dropped;
  int n_msg_refused;
  int n_flush_active;
  int n_flush_waiting;
  int n_part_at_close;
  int n_gate_presented;
  int max_waiting;

  function void reset();
    cur_buf = 0;
    busy[0] = 0;
    busy[1] = 0;
    parts[0].delete();
    parts[1].delete();
    part_grants[0].delete();
    part_grants[1].delete();
    msgs.delete();
    claimed = 0;
    waiting.delete();
    active = null;
    header_due = 0;
  endfunction

  // Entry fields as in the m_map record table.
  static function rec_t entry_of(mq_t q);
    rec_t r = '0;
    bit [3:0] t = q[`KD_MQ_TYPE];
    r[127:124] = t;
    r[119:112] = q[`KD_MQ_LINK];
    r[110:96] = q[`KD_MQ_LLID];
    r[94:88] = q[`KD_MQ_ONU];
    r[87:80] = q[`KD_MQ_SERIAL];
    if (is_message(t)) return r;
    r[123] = q[`KD_MQ_BUNDLE] && t == `KD_GT_GATE;
    r[122] = q[`KD_MQ_MORE];
    r[121] = q[`KD_MQ_CONT];
    r[63:32] = q[`KD_MQ_START];
    r[31:0] = q[`KD_MQ_STOP];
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
    last = i == active.total() - 1;
    grant = '0;
    window = 0;
    if (i == 0) return header_of(active);
    if (i - 1 < w) begin
      grant  = active.grants[i-1];
      window = 1;
      return active.windows[i-1];
    end
    return msgs[0];
  endfunction

  function int remaining_msgs(kd_map_frame m);
    int out = m.sent - 1 - m.windows.size();
    if (out < 0) out = 0;
    return m.n_msgs - out;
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
  int gap_min = 300;
  int gap_max = 900;
  int late_min = 10;  // frame start less margin less now at the close
  int late_max = 200;
  int switch_pct = 2;  // chance that the next part goes to frame C + 1
  int disc_pct = 5;
  int range_pct = 5;
  int tick_pct = 25;

  tq_t last_start;
  bit [7:0] serial;

  function mq_t part(bit next);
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
    if (t == `KD_GT_GATE) begin
      q[`KD_MQ_MORE] = $urandom_range(9, 0) == 0;
      q[`KD_MQ_CONT] = $urandom_range(9, 0) == 0;
    end
    q[`KD_MQ_NEXT] = next;
    q[`KD_MQ_START] = last_start;
    q[`KD_MQ_STOP] = last_start + tq_t'($urandom_range(300, 1));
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
    q[`KD_MQ_BUNDLE] = 1'($urandom);
    q[`KD_MQ_NEXT] = 1'($urandom);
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
  logic [`KD_FT_W-1:0] close_data = '0;
  logic s_mq_valid = 0;
  wire s_mq_ready;
  logic [`KD_MQ_W-1:0] s_mq_data = '0;
  wire [1:0] frame_full;
  wire next_free;
  wire m_map_tvalid;
  logic m_map_tready = 0;
  wire [`KD_REC_W-1:0] m_map_tdata;
  wire m_map_tlast;
  wire pr_valid;
  wire [`KD_PR_W-1:0] pr_data;
  wire irq_deadline;
  wire [`KD_NCNT-1:0] cnt_inc;

  kd_map #(
      .DEPTH    (MAP_DEPTH),
      .MSG_DEPTH(MAP_MSG_DEPTH)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .now         (now),
      .flush       (flush),
      .epoch       (epoch),
      .gp_bank0    (gp_bank0),
      .gp_bank1    (gp_bank1),
      .close_valid (close_valid),
      .close_data  (close_data),
      .s_mq_valid  (s_mq_valid),
      .s_mq_ready  (s_mq_ready),
      .s_mq_data   (s_mq_data),
      .frame_full  (frame_full),
      .next_free   (next_free),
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
  int errors = 0;
  string first_error = "";

  task automatic fail(string why);
    errors++;
    if (first_error == "") first_error = why;
    if (errors < 20) $display("%0t ERROR %s", $time, why);
  endtask

  function automatic int margin_of(logic [`KD_EPOCH_W-1:0] e);
    logic [`KD_GP_VW-1:0] bank = e[0] ? gp_bank1 : gp_bank0;
    return int'(bank[32*`KD_GP_RTT_MAX+:16]) + int'(bank[32*`KD_GP_MAC_MARGIN+:16]);
  endfunction

  // MONITOR AND MODEL STEP
  bit run = 0;
  bit prev_valid = 0;
  bit prev_ready = 0;
  bit mq_taken = 0;
  longint dut_gate_sent = 0;
  longint dut_map_sent = 0;
  longint dut_late = 0;

  task automatic monitor_step();
    bit active_at_start;
    bit owns;
    bit start_now;
    bit fresh;
    bit in_message;
    quanta_t grant;
    bit last;
    bit window;
    rec_t expect_record;
    cycle++;
    mq_taken = s_mq_valid && s_mq_ready;
    if (!rst_n) begin
      if (m_map_tvalid !== 1'b0) fail("m_map_tvalid high in reset");
      model.reset();
      dut_gate_sent = model.entries_sent;
      dut_map_sent = model.maps_sent;
      dut_late = model.maps_late;
      run = 0;
      prev_valid = 0;
      return;
    end

    // buffer flags
    if (frame_full[0] !== (model.busy[model.cur_buf] ||
                           model.parts[model.cur_buf].size() == MAP_DEPTH))
      fail("frame_full[0] differs from the model");
    if (frame_full[1] !== (model.parts[!model.cur_buf].size() == MAP_DEPTH))
      fail("frame_full[1] differs from the model");
    if (next_free !== !model.busy[!model.cur_buf]) fail("next_free differs from the model");
    if (model.busy[model.cur_buf]) model.n_no_buffer++;
    if (model.parts[model.cur_buf].size() == MAP_DEPTH) model.n_full++;

    // presented record
    if (model.header_due) begin
      if (m_map_tvalid !== 1'b1) fail("header not presented after its start");
      if (irq_deadline !== model.active.late) fail("irq_deadline differs from the model");
      if (cnt_inc[`KD_C_MAP_LATE] !== model.active.late) fail("MAP_LATE differs from the model");
    end else begin
      if (irq_deadline !== 1'b0) fail("irq_deadline without a header");
      if (cnt_inc[`KD_C_MAP_LATE] !== 1'b0) fail("MAP_LATE without a header");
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

    // handshakes on the input
    in_message = is_message(s_mq_data[`KD_MQ_TYPE]);
    if (s_mq_valid && !in_message && s_mq_ready !== run) fail("window part refused");
    if (s_mq_valid && in_message && run && model.msgs.size() < MAP_MSG_DEPTH && s_mq_ready !== 1'b1)
      fail("message refused with room in the queue");
    if (s_mq_valid && in_message && !s_mq_ready) model.n_msg_refused++;

    // A frame closing in the clock in which its buffer's old map leaves has no buffer.
    active_at_start = model.active != null;
    owns = !model.busy[model.cur_buf];
    start_now = run && !active_at_start && model.waiting.size() > 0 && !flush;

    // record leaving
    if (m_map_tvalid && m_map_tready && model.active != null) begin
      expect_record = model.next_record(grant, last, window);
      if (model.active.sent > 0) model.entries_sent++;
      if (model.active.sent > model.active.windows.size()) begin
        void'(model.msgs.pop_front());
        model.claimed--;
      end
      model.active.sent++;
      if (last) begin
        model.maps_sent++;
        if (model.active.owns) model.busy[model.active.buffer] = 0;
        model.active = null;
      end
    end

    // intake, the part before a close in the same clock
    if (s_mq_valid && s_mq_ready && in_message) begin
      model.msgs.push_back(kd_map_model::entry_of(s_mq_data));
    end else if (s_mq_valid && s_mq_ready && !flush) begin
      bit b = model.cur_buf ^ s_mq_data[`KD_MQ_NEXT];
      if (model.busy[b] || model.parts[b].size() >= MAP_DEPTH) fail("stimulus wrote a busy or full frame");
      model.parts[b].push_back(kd_map_model::entry_of(s_mq_data));
      model.part_grants[b].push_back(s_mq_data[`KD_MQ_GRANT]);
      if (close_valid && !s_mq_data[`KD_MQ_NEXT]) model.n_part_at_close++;
    end

    if (flush) begin
      if (model.active != null) model.n_flush_active++;
      if (model.waiting.size() > 0) model.n_flush_waiting++;
      model.waiting.delete();
      for (int b = 0; b < 2; b++) begin
        model.parts[b].delete();
        model.part_grants[b].delete();
        model.busy[b] = model.active != null && model.active.owns && int'(model.active.buffer) == b;
      end
      if (model.active != null && model.active.owns) model.cur_buf = !model.active.buffer;
      model.claimed = model.active != null ? model.remaining_msgs(model.active) : 0;
    end else if (close_valid && run) begin
      kd_map_frame m = new;
      m.number = close_data[`KD_FT_NUMBER];
      m.start = close_data[`KD_FT_START];
      m.len = close_data[`KD_FT_LEN];
      m.deadline = m.start - tq_t'(model.margin_prev);
      m.owns = owns;
      m.buffer = model.cur_buf;
      if (owns) begin
        m.windows = model.parts[model.cur_buf];
        m.grants  = model.part_grants[model.cur_buf];
      end
      m.n_msgs = model.msgs.size() - model.claimed;
      if (active_at_start) model.n_queued++;
      if (model.waiting.size() - int'(start_now) < (owns ? MAP_QUEUE : MAP_QUEUE - 2)) begin
        model.waiting.push_back(m);
        model.claimed += m.n_msgs;
        if (owns) begin
          model.busy[model.cur_buf] = 1;
          model.parts[model.cur_buf].delete();
          model.part_grants[model.cur_buf].delete();
        end
      end else begin
        model.n_dropped++;
        if (m.windows.size() > 0) fail("close dropped with windows in its frame");
      end
      model.cur_buf = !model.cur_buf;
    end

    // header of the next map
    model.header_due = 0;
    if (start_now) begin
      tq_t slack = now - model.waiting[0].deadline;
      model.active = model.waiting.pop_front();
      model.active.late = !slack[31] && slack != 0;
      if (model.active.late) model.maps_late++;
      if (model.active.total() == 1) model.n_empty_maps++;
      model.n_maps++;
      model.header_due = 1;
    end
    if (model.waiting.size() > model.max_waiting) model.max_waiting = model.waiting.size();

    model.margin_prev = margin_of(epoch);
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
  // The driver plays kd_tl and kd_frame: parts in start order into C or C + 1 as the flags
  // allow, closes at random gaps and messages held until taken.
  bit in_next;
  int close_gap = 500;
  tq_t frame_number = 0;
  int stall_run = 0;
  int n_long_stall = 0;
  bit traffic = 0;
  bit closes_on = 1;

  task automatic drive_step();
    bit part_now;
    if (!rst_n) begin
      s_mq_valid <= 0;
      close_valid <= 0;
      flush <= 0;
      in_next = 0;
      return;
    end

    // close
    close_valid <= 0;
    if (closes_on && --close_gap <= 0) begin
      tq_t len = tq_t'($urandom_range(8000, 1024));
      int margin = margin_of(epoch);
      tq_t start = now + tq_t'(margin + $urandom_range(stim.late_max - stim.late_min, 0) +
                                stim.late_min);
      close_valid <= 1;
      close_data <= {len, len, start, frame_number};
      frame_number++;
      close_gap = $urandom_range(stim.gap_max, stim.gap_min);
    end

    // part or message
    if (!s_mq_valid || mq_taken) begin
      s_mq_valid <= 0;
      part_now = 0;
      if (traffic && $urandom_range(99, 0) < stim.msg_pct) begin
        s_mq_valid <= 1;
        s_mq_data  <= stim.message();
      end else if (traffic && $urandom_range(99, 0) < stim.part_pct) begin
        if (!in_next && (frame_full[0] || $urandom_range(99, 0) < stim.switch_pct)) in_next = 1;
        if (!in_next && !frame_full[0]) part_now = 1;
        else if (in_next && next_free && !frame_full[1]) part_now = 1;
        if (part_now) begin
          s_mq_valid <= 1;
          s_mq_data  <= stim.part(in_next);
        end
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

  // A close moves C + 1 to C, so later parts of the old C + 1 go to the new C.
  initial
    forever begin
      @(posedge clk);
      if (rst_n && (flush || close_valid)) in_next = 0;
    end

  // PHASES
  task automatic drain(string name);
    longint start = cycle;
    traffic = 0;
    while (s_mq_valid || model.msgs.size() > 0 || model.waiting.size() > 0 ||
           model.active != null || model.parts[0].size() > 0 || model.parts[1].size() > 0) begin
      @(posedge clk);
      if (cycle - start > WATCHDOG) begin
        fail($sformatf("watchdog while draining phase %s", name));
        return;
      end
    end
    repeat (4) @(posedge clk);
    if (dut_gate_sent != model.entries_sent) fail($sformatf("GATE_SENT %0d expected %0d",
                                                           dut_gate_sent, model.entries_sent));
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

    // Frames fill up and kd_tl moves on to C + 1 or waits.
    if (only == "" || only == "full") begin
      stim.part_pct = 100;
      stim.msg_pct = 0;
      stim.switch_pct = 0;
      stim.gap_min = 1200;
      stim.gap_max = 2500;
      stim.ready_pct = 100;
      run_phase("full", 25000);
      stim.part_pct = 40;
      stim.msg_pct = 3;
      stim.switch_pct = 2;
      stim.gap_min = 300;
      stim.gap_max = 900;
      stim.ready_pct = 80;
    end

    // Stalls within the MAC's limit and beyond it make maps late and queue closes.
    if (only == "" || only == "stall") begin
      stim.part_pct = 70;
      stim.stall_pct = 40;
      stim.ready_pct = 50;
      stim.gap_min = 100;
      stim.gap_max = 400;
      stim.late_min = -20;
      stim.late_max = 60;
      stim.tick_pct = 100;
      run_phase("stall", 30000);
      stim.stall_max = 600;
      stim.switch_pct = 20;
      run_phase("long_stall", 30000);
      stim.stall_max = `KD_GATE_STALL_MAX;
      stim.switch_pct = 2;
      stim.part_pct = 40;
      stim.stall_pct = 0;
      stim.ready_pct = 80;
      stim.gap_min = 300;
      stim.gap_max = 900;
      stim.late_min = 10;
      stim.late_max = 200;
      stim.tick_pct = 25;
    end

    // Messages find the queue full and wait for the timeline.
    if (only == "" || only == "messages") begin
      stim.msg_pct = 40;
      stim.ready_pct = 30;
      stim.gap_min = 20;
      stim.gap_max = 200;
      run_phase("messages", 20000);
      stim.msg_pct = 3;
      stim.ready_pct = 80;
      stim.gap_min = 300;
      stim.gap_max = 900;
    end

    // Time loads in every state, with the bank changing under the late rule.
    if (only == "" || only == "flush") begin
      stim.flush_pct = 30;
      stim.epoch_pct = 20;
      stim.msg_pct = 15;
      stim.ready_pct = 40;
      stim.gap_min = 50;
      stim.gap_max = 400;
      stim.late_min = -30;
      stim.late_max = 30;
      run_phase("flush", 30000);
      stim.stall_pct = 30;
      stim.stall_max = 300;
      stim.gap_min = 30;
      stim.gap_max = 200;
      run_phase("flush_stall", 30000);
      stim.stall_pct = 0;
      stim.stall_max = `KD_GATE_STALL_MAX;
      stim.flush_pct = 0;
      stim.epoch_pct = 0;
      stim.msg_pct = 3;
      stim.ready_pct = 80;
      stim.gap_min = 300;
      stim.gap_max = 900;
      stim.late_min = 10;
      stim.late_max = 200;
    end

    if (only == "" || only == "wrap") begin
      @(negedge clk);
      now <= 32'hffff_f000;
      stim.last_start = 32'hffff_f000;
      stim.tick_pct = 100;
      stim.late_min = -40;
      stim.late_max = 40;
      run_phase("wrap", 20000);
      stim.tick_pct = 25;
      stim.late_min = 10;
      stim.late_max = 200;
    end

    if (only == "" || only == "reset") begin
      stim.reset_pct = 5;
      stim.msg_pct = 10;
      run_phase("reset", 20000);
      stim.reset_pct = 0;
      stim.msg_pct = 3;
    end

    $display("maps %0d late %0d empty %0d queued closes %0d dropped closes %0d deepest queue %0d",
             model.n_maps, model.maps_late, model.n_empty_maps, model.n_queued, model.n_dropped,
             model.max_waiting);
    $display("clocks with C full %0d, C without a buffer %0d, parts in a close clock %0d",
             model.n_full, model.n_no_buffer, model.n_part_at_close);
    $display("messages refused %0d, time loads with a map in progress %0d, with maps waiting %0d",
             model.n_msg_refused, model.n_flush_active, model.n_flush_waiting);
    $display("GATE entries presented %0d, stalls beyond the limit %0d", model.n_gate_presented,
             n_long_stall);
    if (only == "") begin
      if (model.maps_late == 0) fail("no late map");
      if (model.n_empty_maps == 0) fail("no empty map");
      if (model.n_queued == 0) fail("no close while a map was being sent");
      if (model.n_full == 0) fail("no full frame");
      if (model.n_no_buffer == 0) fail("no frame C without a buffer");
      if (model.n_msg_refused == 0) fail("message queue never full");
      if (model.n_flush_active == 0) fail("no time load during a map");
      if (model.n_flush_waiting == 0) fail("no time load with maps waiting");
      if (model.n_part_at_close == 0) fail("no part in a close clock");
      if (n_long_stall == 0) fail("no stall beyond the limit");
    end

    if (errors == 0) $display("TEST PASSED kd_map_unit");
    else $display("TEST FAILED kd_map_unit: %s", first_error);
    if (errors != 0) $fatal(1);
    $finish;
  end

  initial begin
    #(64'd10 * WATCHDOG * 20);
    $display("TEST FAILED kd_map_unit: watchdog");
    $fatal(1);
  end

endmodule
