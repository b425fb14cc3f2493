// Unit testbench of kd_gq against a model queue.
`include "kd_defs.vh"

// The model and stimulus classes live in the bench file, and lint does not follow
// class members through handles or the record fields a bench leaves unread.
/* verilator lint_off DECLFILENAME */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */

typedef bit [31:0] tq_t;
typedef bit [`KD_QG_W-1:0] qg_t;
typedef bit [15:0] key_t;  // link and serial

function automatic key_t key_of(qg_t q);
  return {q[`KD_QG_LINK], q[`KD_QG_SERIAL]};
endfunction

function automatic key_t leader_of(qg_t q);
  return {q[`KD_QG_LEAD_LINK], q[`KD_QG_LEAD_SERIAL]};
endfunction

// MODEL QUEUE
class kd_gq_model;
  int depth;
  qg_t entries[$];
  bit stale[$];
  bit out_valid;

  // Leaders by link and serial: presented or not, and their transmit start less deadline
  bit lead_shown[key_t];
  bit [15:0] lead_margin[key_t];
  bit [`KD_REC_W-1:0] out_data;

  // outcomes of the previous clock
  bit cx_due;
  bit cx_late_due;
  bit [`KD_CX_W-1:0] cx_expect;
  bit pr_due;
  bit [`KD_PR_W-1:0] pr_expect;
  bit sent_due;

  int n_sent;
  int n_cancel;
  int n_full;
  int n_flush_kept;
  int n_late_message;
  int n_late_disc;
  int n_quiet_present;  // non-GATE records sent without a presentation report
  int n_tie;
  int n_stall_cancel;
  int n_message_kept;
  int n_stale_drop;
  int n_follower_kept;  // followers sent after their leader's deadline, inside their own
  int n_bundle_cancel;
  int n_block_cancel;  // GATEs of a blocked ONU cancelled before their deadline
  int n_follower_orphan;  // followers cancelled at the deadline of a leader not presented

  function new(int d);
    depth = d;
  endfunction

  function void reset();
    entries.delete();
    stale.delete();
    out_valid = 0;
    lead_shown.delete();
    lead_margin.delete();
    cx_due = 0;
    cx_late_due = 0;
    pr_due = 0;
    sent_due = 0;
  endfunction

  static function bit is_message(qg_t q);
    return q[`KD_QG_TYPE] == `KD_GT_REGISTER || q[`KD_QG_TYPE] == `KD_GT_DEREGISTER;
  endfunction

  // Discovery windows, like messages, are never cancelled for a late deadline.
  static function bit never_late(qg_t q);
    return is_message(q) || q[`KD_QG_TYPE] == `KD_GT_DISC;
  endfunction

  // Earliest deadline, first arrival among equals.
  function int head_index();
    int best = 0;
    for (int i = 1; i < entries.size(); i++) begin
      tq_t a = entries[i][`KD_QG_DEADLINE];
      tq_t b = entries[best][`KD_QG_DEADLINE];
      if ($signed(a - b) < 0) best = i;
    end
    return best;
  endfunction

  static function bit [`KD_REC_W-1:0] gate_of(qg_t q);
    bit [`KD_REC_W-1:0] g = '0;
    g[`KD_G_TYPE] = q[`KD_QG_TYPE];
    g[`KD_G_BUNDLE] = q[`KD_QG_BUNDLE] && q[`KD_QG_TYPE] == `KD_GT_GATE;
    g[`KD_G_LINK] = q[`KD_QG_LINK];
    g[`KD_G_LLID] = q[`KD_QG_LLID];
    g[`KD_G_ONU] = q[`KD_QG_ONU];
    g[`KD_G_SERIAL] = q[`KD_QG_SERIAL];
    g[`KD_G_START] = q[`KD_QG_START];
    g[`KD_G_LENGTH] = q[`KD_QG_LENGTH];
    return g;
  endfunction

  // A flush keeps every record in its queue order with the current time as deadline,
  // and every record but REGISTER and DEREGISTER becomes stale.
  function void flush_keep(tq_t now);
    qg_t kept[$];
    bit kept_stale[$];
    while (entries.size() > 0) begin
      int  h = head_index();
      qg_t q = entries[h];
      if (!is_message(q)) kept_stale.push_back(1);
      else kept_stale.push_back(stale[h]);
      if (is_message(q) && !stale[h]) n_message_kept++;
      q[`KD_QG_DEADLINE] = now;
      kept.push_back(q);
      entries.delete(h);
      stale.delete(h);
    end
    entries = kept;
    stale   = kept_stale;
  endfunction

  // One clock of the rule, given the inputs seen at the clock edge.
  function void step(tq_t now, bit flush, bit push, qg_t push_data, bit tready, bit stalled,
                     bit [`KD_NONU-1:0] blocked);
    bit out_fire = out_valid && tready;
    cx_due = 0;
    cx_late_due = 0;
    pr_due = 0;
    sent_due = out_fire;
    if (out_fire) n_sent++;
    if (flush) begin
      if (out_valid && !out_fire) n_flush_kept++;
      flush_keep(now);
      if (out_fire) out_valid = 0;
      if (push) begin
        push_data[`KD_QG_DEADLINE] = now;
        entries.push_back(push_data);
        stale.push_back(0);
      end
      return;
    end
    if (entries.size() == depth) n_full++;
    if (entries.size() > 0 && stale[head_index()]) begin
      int h = head_index();
      entries.delete(h);
      stale.delete(h);
      n_stale_drop++;
      if (out_fire) out_valid = 0;
    end else if (entries.size() > 0 && (!out_valid || tready)) begin
      int   h = head_index();
      qg_t  q = entries[h];
      tq_t  slack = q[`KD_QG_DEADLINE] - now;
      bit   gate = q[`KD_QG_TYPE] == `KD_GT_GATE;
      bit   follower = gate && q[`KD_QG_BUNDLE];
      key_t leader = leader_of(q);
      bit   after_lead = follower && lead_shown.exists(leader) && lead_shown[leader];
      tq_t  own_slack = q[`KD_QG_START] - tq_t'(lead_margin[leader]) - now;
      for (int i = 0; i < entries.size(); i++)
      if (i != h && entries[i][`KD_QG_DEADLINE] == q[`KD_QG_DEADLINE]) n_tie++;
      entries.delete(h);
      stale.delete(h);
      if (after_lead) begin
        if (slack[31] && !own_slack[31]) n_follower_kept++;
        slack = own_slack;
      end
      if ((!never_late(q) && slack[31]) || (gate && blocked[q[`KD_QG_ONU]])) begin
        if (follower) n_bundle_cancel++;
        if (follower && !after_lead && slack[31] && !own_slack[31]) n_follower_orphan++;
        cx_due = 1;
        cx_late_due = !never_late(q) && slack[31];
        if (!cx_late_due) n_block_cancel++;
        cx_expect = '0;
        cx_expect[`KD_CX_TYPE] = q[`KD_QG_TYPE];
        cx_expect[`KD_CX_LINK] = q[`KD_QG_LINK];
        cx_expect[`KD_CX_SERIAL] = q[`KD_QG_SERIAL];
        cx_expect[`KD_CX_CYCLE] = q[`KD_QG_CYCLE];
        cx_expect[`KD_CX_GRANT] = q[`KD_QG_GRANT];
        n_cancel++;
        if (stalled) n_stall_cancel++;
        if (out_fire) out_valid = 0;
      end else begin
        if (is_message(q) && slack[31]) n_late_message++;
        if (!is_message(q) && never_late(q) && slack[31]) n_late_disc++;
        out_valid = 1;
        out_data = gate_of(q);
        // only GATE records report their presentation to the timeline
        pr_due = gate;
        if (gate && !follower) lead_shown[key_of(q)] = 1;
        pr_expect = {q[`KD_QG_GRANT], q[`KD_QG_SERIAL], q[`KD_QG_LINK]};
        if (!pr_due) n_quiet_present++;
      end
    end else if (out_fire) begin
      out_valid = 0;
    end
    if (push) begin
      if (push_data[`KD_QG_TYPE] == `KD_GT_GATE && !push_data[`KD_QG_BUNDLE]) begin
        tq_t margin = push_data[`KD_QG_START] - push_data[`KD_QG_DEADLINE];
        lead_shown[key_of(push_data)]  = 0;
        lead_margin[key_of(push_data)] = margin[15:0];
      end
      entries.push_back(push_data);
      stale.push_back(0);
    end
  endfunction
endclass

// STIMULUS
class kd_gq_stim;
  int push_pct = 50;
  int ready_pct = 70;
  int stall_pct = 0;
  int flush_pct = 0;
  int reset_pct = 0;
  int tie_pct = 20;
  int message_pct = 10;
  int late_min = -40;
  int late_max = 400;
  int tick_num = 3;
  int follower_pct = 30;
  int block_pct = 0;
  int onu_span = 127;
  tq_t last_deadline;
  key_t serial;  // link and serial, never repeated while a record waits
  bit leader_valid;  // a follower can join the last GATE leader
  bit [6:0] leader_onu;
  tq_t leader_deadline;
  tq_t leader_start;
  key_t leader_key;
  bit [15:0] leader_margin;

  // The timeline marks a follower once it has seen its leader presented on pr.
  bit seen[key_t];

  function qg_t record(tq_t now);
    qg_t q = '0;
    int  kind = $urandom_range(99, 0);
    serial++;
    if (kind < message_pct) q[`KD_QG_TYPE] = kind[0] ? `KD_GT_REGISTER : `KD_GT_DEREGISTER;
    else if (kind < message_pct + 5) q[`KD_QG_TYPE] = `KD_GT_DISC;
    else if (kind < message_pct + 10) q[`KD_QG_TYPE] = `KD_GT_RANGE;
    else q[`KD_QG_TYPE] = `KD_GT_GATE;
    q[`KD_QG_LINK] = serial[15:8];
    q[`KD_QG_ONU] = 7'($urandom_range(onu_span, 0));
    q[`KD_QG_LLID] = 15'($urandom);
    q[`KD_QG_SERIAL] = serial[7:0];
    q[`KD_QG_CYCLE] = 16'($urandom);
    q[`KD_QG_GRANT] = 24'($urandom);
    q[`KD_QG_START] = $urandom;
    q[`KD_QG_LENGTH] = $urandom;
    if (kind < message_pct) q[`KD_QG_DEADLINE] = now;
    else if ($urandom_range(99, 0) < tie_pct) q[`KD_QG_DEADLINE] = last_deadline;
    else q[`KD_QG_DEADLINE] = now + tq_t'($urandom_range(late_max - late_min, 0) + late_min);

    // Bundles: a follower of the last leader carries that leader's deadline, or its
    // own when it was placed after the leader had been presented. Leaders have
    // margins of their own, as after a commit that changes MAC_MARGIN.
    if (q[`KD_QG_TYPE] == `KD_GT_GATE) begin
      if (leader_valid && $urandom_range(99, 0) < follower_pct) begin
        q[`KD_QG_BUNDLE] = 1;
        q[`KD_QG_ONU] = leader_onu;
        q[`KD_QG_LEAD_LINK] = leader_key[15:8];
        q[`KD_QG_LEAD_SERIAL] = leader_key[7:0];
        leader_start += tq_t'($urandom_range(150, 1));
        q[`KD_QG_START] = leader_start;
        if (seen.exists(leader_key) && $urandom_range(3, 0) == 0)
          q[`KD_QG_DEADLINE] = leader_start - tq_t'(leader_margin);
        else q[`KD_QG_DEADLINE] = leader_deadline;
      end else begin
        leader_margin = 16'($urandom_range(60, 0));
        q[`KD_QG_START] = q[`KD_QG_DEADLINE] + tq_t'(leader_margin);
        q[`KD_QG_LEAD_LINK] = q[`KD_QG_LINK];
        q[`KD_QG_LEAD_SERIAL] = q[`KD_QG_SERIAL];
        leader_valid = 1;
        leader_onu = q[`KD_QG_ONU];
        leader_deadline = q[`KD_QG_DEADLINE];
        leader_start = q[`KD_QG_START];
        leader_key = key_of(q);
      end
    end else begin
      q[`KD_QG_BUNDLE] = 1'($urandom_range(1, 0));
    end
    mark(q);
    last_deadline = q[`KD_QG_DEADLINE];
    return q;
  endfunction

  // SHOWN of a GATE follower, as the timeline keeps it while the record is offered
  function void mark(ref qg_t q);
    if (q[`KD_QG_TYPE] == `KD_GT_GATE && q[`KD_QG_BUNDLE])
      q[`KD_QG_SHOWN] = seen.exists(leader_of(q));
  endfunction
endclass

module kd_gq_tb;

  localparam int DEPTH = 32;
  localparam longint WATCHDOG = 200000;

  logic clk;
  logic rst_n = 0;
  logic [31:0] now = 0;
  logic flush = 0;
  logic [`KD_NONU-1:0] blocked_vec = '0;
  logic s_gq_valid = 0;
  wire s_gq_ready;
  logic [`KD_QG_W-1:0] s_gq_data = '0;
  wire m_gate_tvalid;
  logic m_gate_tready = 0;
  wire [`KD_REC_W-1:0] m_gate_tdata;
  wire cx_valid;
  wire [`KD_CX_W-1:0] cx_data;
  wire pr_valid;
  wire [`KD_PR_W-1:0] pr_data;
  wire irq_deadline;
  wire [`KD_NCNT-1:0] cnt_inc;

  kd_gq #(
      .DEPTH(DEPTH)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .now          (now),
      .flush        (flush),
      .blocked_vec  (blocked_vec),
      .s_gq_valid   (s_gq_valid),
      .s_gq_ready   (s_gq_ready),
      .s_gq_data    (s_gq_data),
      .m_gate_tvalid(m_gate_tvalid),
      .m_gate_tready(m_gate_tready),
      .m_gate_tdata (m_gate_tdata),
      .cx_valid     (cx_valid),
      .cx_data      (cx_data),
      .pr_valid     (pr_valid),
      .pr_data      (pr_data),
      .irq_deadline (irq_deadline),
      .cnt_inc      (cnt_inc)
  );

  initial clk = 0;
  always #5 clk = ~clk;

  kd_gq_model model = new(DEPTH);
  kd_gq_stim stim = new;
  longint cycle = 0;

  `include "kd_unit_util.svh"

  bit first_after_reset = 1;
  bit directed = 0;  // the directed cases drive the inputs themselves
  bit watch_valid = 0;  // outcomes of one record, for the directed cases
  key_t watch_key;
  int watch_cancels;
  int watch_late;
  int watch_presents;
  int stall_run = 0;
  int pushes_left = 0;
  int tick_phase = 0;
  int latency_max = 0;
  longint push_clock;
  bit timing_latency = 0;

  // MONITOR AND MODEL STEP
  task automatic monitor_step();
    bit push;
    bit ready_expect;
    bit offered_message;
    cycle++;
    if (!rst_n) begin
      if (m_gate_tvalid !== 1'b0) fail("m_gate_tvalid high while rst_n is low");
      model.reset();
      stim.seen.delete();
      first_after_reset = 1;
      return;
    end
    if (pr_valid) stim.seen[{pr_data[`KD_PR_LINK], pr_data[`KD_PR_SERIAL]}] = 1;
    if (watch_valid && cx_valid && {cx_data[`KD_CX_LINK], cx_data[`KD_CX_SERIAL]} == watch_key)
      watch_cancels++;
    if (watch_valid && cx_valid && irq_deadline &&
        {cx_data[`KD_CX_LINK], cx_data[`KD_CX_SERIAL]} == watch_key)
      watch_late++;
    if (watch_valid && pr_valid && {pr_data[`KD_PR_LINK], pr_data[`KD_PR_SERIAL]} == watch_key)
      watch_presents++;

    if (m_gate_tvalid !== model.out_valid) fail("m_gate_tvalid differs from the model");
    else if (m_gate_tvalid && m_gate_tdata !== model.out_data)
      fail($sformatf("m_gate_tdata %h expected %h", m_gate_tdata, model.out_data));
    if (cx_valid !== model.cx_due) fail("cx_valid differs from the model");
    else if (cx_valid && cx_data !== model.cx_expect)
      fail($sformatf("cx_data %h expected %h", cx_data, model.cx_expect));
    if (irq_deadline !== model.cx_late_due) fail("irq_deadline differs from the model");
    if (cnt_inc[`KD_C_GATE_CANCEL] !== model.cx_due) fail("GATE_CANCEL count wrong");
    if (cnt_inc[`KD_C_GATE_SENT] !== model.sent_due) fail("GATE_SENT count wrong");
    if (pr_valid !== model.pr_due) fail("pr_valid differs from the model");
    else if (pr_valid && pr_data !== model.pr_expect) fail("pr_data wrong");

    offered_message = s_gq_data[`KD_QG_TYPE] == `KD_GT_REGISTER ||
        s_gq_data[`KD_QG_TYPE] == `KD_GT_DEREGISTER;
    ready_expect = !first_after_reset &&
        (model.entries.size() < DEPTH || (flush && !offered_message));
    if (s_gq_ready !== ready_expect) fail("s_gq_ready differs from the model");
    push = s_gq_valid && s_gq_ready && (!flush || offered_message);

    if (timing_latency && m_gate_tvalid && cycle - push_clock > longint'(latency_max))
      latency_max = int'(cycle - push_clock);
    if (push && model.entries.size() == 0 && !model.out_valid) begin
      push_clock = cycle;
      timing_latency = 1;
    end else if (m_gate_tvalid || cx_valid) begin
      timing_latency = 0;
    end

    model.step(now, flush, push, s_gq_data, m_gate_tready, stall_run > 0, blocked_vec);
    first_after_reset = 0;
  endtask

  initial
    forever begin
      @(posedge clk);
      monitor_step();
    end

  // DRIVERS
  task automatic drive_step();
    if (directed) return;
    if (!rst_n) begin
      s_gq_valid <= 0;
      flush <= 0;
      stim.leader_valid = 0;
      return;
    end

    if (s_gq_valid && s_gq_ready) begin
      s_gq_valid <= 0;
    end else if (s_gq_valid) begin
      qg_t held = s_gq_data;
      stim.mark(held);
      s_gq_data <= held;
    end
    if (!(s_gq_valid && !s_gq_ready) && pushes_left > 0 && $urandom_range(
            99, 0
        ) < stim.push_pct) begin
      s_gq_valid <= 1;
      s_gq_data  <= stim.record(now);
      pushes_left--;
    end

    // Long stalls stay within the MAC's limit.
    if (stall_run > 0) begin
      stall_run--;
      m_gate_tready <= 0;
    end else if ($urandom_range(999, 0) < stim.stall_pct) begin
      stall_run = $urandom_range(`KD_GATE_STALL_MAX, 1);
      m_gate_tready <= 0;
    end else begin
      m_gate_tready <= $urandom_range(99, 0) < stim.ready_pct;
    end

    if ($urandom_range(999, 0) < stim.flush_pct) begin
      flush <= 1;
      stim.leader_valid = 0;
    end else begin
      flush <= 0;
    end

    // Blocks come and go on a few ONUs
    if ($urandom_range(999, 0) < stim.block_pct) begin
      int onu = $urandom_range(7, 0);
      blocked_vec[onu] <= ~blocked_vec[onu];
    end

    tick_phase = (tick_phase + 1) % 16;
    if (tick_phase < stim.tick_num) now <= now + 1;
  endtask

  initial
    forever begin
      @(negedge clk);
      drive_step();
    end

  // PHASES
  task automatic run_phase(string name, int count);
    longint start = cycle;
    pushes_left = count;
    while (pushes_left > 0 || s_gq_valid || model.entries.size() > 0 || model.out_valid) begin
      @(posedge clk);
      if (stim.reset_pct > 0 && $urandom_range(9999, 0) < stim.reset_pct) begin
        @(negedge clk);
        rst_n <= 0;
        repeat ($urandom_range(4, 1)) @(negedge clk);
        rst_n <= 1;
      end
      if (cycle - start > WATCHDOG) begin
        fail($sformatf("watchdog in phase %s", name));
        return;
      end
    end
    repeat (10) @(posedge clk);
    $display("phase %s done after %0d cycles, sent %0d cancelled %0d", name, cycle - start,
             model.n_sent, model.n_cancel);
  endtask

  // DIRECTED CASES
  // Each starts from a reset with now at 0 and m_gate_tready high. Inputs are set
  // on the falling edge before the clock that samples them.
  function automatic qg_t gate_record(key_t key, bit [6:0] onu, tq_t deadline, tq_t start,
                                      key_t leader);
    qg_t q = '0;
    q[`KD_QG_TYPE] = `KD_GT_GATE;
    q[`KD_QG_LINK] = key[15:8];
    q[`KD_QG_SERIAL] = key[7:0];
    q[`KD_QG_ONU] = onu;
    q[`KD_QG_BUNDLE] = leader != key;
    q[`KD_QG_LEAD_LINK] = leader[15:8];
    q[`KD_QG_LEAD_SERIAL] = leader[7:0];
    q[`KD_QG_START] = start;
    q[`KD_QG_LENGTH] = 32'd100;
    q[`KD_QG_DEADLINE] = deadline;
    stim.mark(q);
    return q;
  endfunction

  task automatic directed_start(key_t watched);
    directed = 1;
    @(negedge clk);
    rst_n <= 0;
    s_gq_valid <= 0;
    flush <= 0;
    blocked_vec <= '0;
    m_gate_tready <= 1;
    now <= 0;
    repeat (3) @(negedge clk);
    rst_n <= 1;
    watch_valid = 1;
    watch_key = watched;
    watch_cancels = 0;
    watch_late = 0;
    watch_presents = 0;
    @(negedge clk);
  endtask

  task automatic offer(qg_t q);
    if (!s_gq_ready) fail("directed record refused");
    s_gq_valid <= 1;
    s_gq_data  <= q;
    @(negedge clk);
  endtask

  task automatic directed_end();
    s_gq_valid <= 0;
    repeat (8) @(negedge clk);
    watch_valid = 0;
    directed = 0;
  endtask

  // W's follower A arrives after W was presented and after the leader Q, presented
  // next. A is judged by its own deadline, 38033 - 37905 = 128, and is sent.
  task automatic follower_cancelled_alone();
    key_t p_key = 16'h0110;
    key_t q_key = 16'h0111;
    key_t w_key = 16'h0212;
    key_t a_key = 16'h0213;
    directed_start(a_key);
    offer(gate_record(p_key, 7'd0, 32'd20, 32'd49018, p_key));
    offer(gate_record(q_key, 7'd0, 32'd8, 32'd49006, q_key));
    m_gate_tready <= 0;
    offer(gate_record(w_key, 7'd1, 32'd0, 32'd37905, w_key));
    s_gq_valid <= 0;
    m_gate_tready <= 1;
    @(negedge clk);
    now <= 1;
    offer(gate_record(a_key, 7'd1, 32'd0, 32'd38033, w_key));
    directed_end();
    if (watch_presents != 1 || watch_cancels != 0)
      fail($sformatf(
           "follower of a presented leader: presented %0d cancelled %0d",
           watch_presents,
           watch_cancels
           ));
  endtask

  // P and W lead on ONU 0 with deadline 0. P is presented, W is cancelled late, and
  // W's follower A keeps W's deadline, so A is cancelled with the deadline interrupt.
  task automatic follower_without_leader();
    key_t p_key = 16'h0320;
    key_t w_key = 16'h0321;
    key_t a_key = 16'h0322;
    directed_start(a_key);
    offer(gate_record(p_key, 7'd0, 32'd0, 32'd63504, p_key));
    offer(gate_record(w_key, 7'd0, 32'd0, 32'd14271, w_key));
    now <= 1;
    offer(gate_record(a_key, 7'd0, 32'd0, 32'd14272, w_key));
    directed_end();
    if (watch_presents != 0 || watch_late != 1)
      fail($sformatf(
           "follower of a cancelled leader: presented %0d cancelled late %0d",
           watch_presents,
           watch_late
           ));
  endtask

  initial begin
    string only;
    if (!$value$plusargs("test=%s", only)) only = "";
    repeat (4) @(negedge clk);
    rst_n <= 1;
    repeat (2) @(negedge clk);

    if (only == "" || only == "basic") run_phase("basic", 2000);

    if (only == "" || only == "full") begin
      stim.push_pct  = 100;
      stim.ready_pct = 10;
      stim.late_min  = 200;
      stim.late_max  = 3000;
      run_phase("full", 1500);
      stim.push_pct  = 50;
      stim.ready_pct = 70;
      stim.late_min  = -40;
      stim.late_max  = 400;
    end

    // Records wait behind a stalled head until their deadline passes.
    if (only == "" || only == "stall") begin
      stim.stall_pct = 30;
      stim.tick_num  = 16;
      stim.late_min  = 0;
      stim.late_max  = 150;
      run_phase("stall", 2000);
      stim.stall_pct = 0;
      stim.tick_num  = 3;
      stim.late_min  = -40;
      stim.late_max  = 400;
    end

    if (only == "" || only == "flush") begin
      stim.flush_pct = 20;
      stim.ready_pct = 30;
      run_phase("flush", 2000);
      stim.flush_pct = 0;
      stim.ready_pct = 70;
    end

    if (only == "" || only == "wrap") begin
      @(negedge clk);
      now <= 32'hffff_ff00;
      stim.tick_num = 16;
      run_phase("wrap", 1500);
      stim.tick_num = 3;
    end

    // GATEs of blocked ONUs are cancelled at the output stage, without the deadline interrupt.
    if (only == "" || only == "blocked") begin
      stim.onu_span  = 7;
      stim.block_pct = 20;
      stim.late_min  = 100;
      run_phase("blocked", 2000);
      @(negedge clk);
      blocked_vec <= '0;
      stim.onu_span  = 127;
      stim.block_pct = 0;
      stim.late_min  = -40;
    end

    if (only == "" || only == "reset") begin
      stim.reset_pct = 20;
      run_phase("reset", 2000);
      stim.reset_pct = 0;
    end

    if (only == "" || only == "follower_cancelled_alone") follower_cancelled_alone();
    if (only == "" || only == "follower_without_leader") follower_without_leader();

    $display("sent %0d cancelled %0d (under stall %0d) full %0d flushed while presented %0d",
             model.n_sent, model.n_cancel, model.n_stall_cancel, model.n_full, model.n_flush_kept);
    $display("late messages sent %0d equal deadlines %0d latency from empty %0d",
             model.n_late_message, model.n_tie, latency_max);
    $display("late discovery windows sent %0d", model.n_late_disc);
    $display("records sent without a presentation report %0d", model.n_quiet_present);
    $display("messages kept over a flush %0d stale drops %0d", model.n_message_kept,
             model.n_stale_drop);
    $display("followers sent past their leader's deadline %0d, followers cancelled %0d",
             model.n_follower_kept, model.n_bundle_cancel);
    $display("followers cancelled at the deadline of a leader not presented %0d",
             model.n_follower_orphan);
    $display("GATEs of blocked ONUs cancelled %0d", model.n_block_cancel);
    if (latency_max > 6) fail("latency from an empty queue above 6 clocks");
    if (only == "") begin
      if (model.n_cancel == 0 || model.n_stall_cancel == 0) fail("no cancellation under stall");
      if (model.n_full == 0) fail("queue never full");
      if (model.n_flush_kept == 0) fail("no flush with a presented record");
      if (model.n_late_message == 0) fail("no late message");
      if (model.n_late_disc == 0) fail("no late discovery window");
      if (model.n_tie == 0) fail("no equal deadlines");
      if (model.n_quiet_present == 0) fail("no ranging, discovery or message record presented");
      if (model.n_message_kept == 0) fail("no message kept over a flush");
      if (model.n_follower_kept == 0) fail("no follower judged by its own deadline");
      if (model.n_bundle_cancel == 0) fail("no follower cancelled");
      if (model.n_follower_orphan == 0) fail("no follower cancelled with its leader");
      if (model.n_block_cancel == 0) fail("no GATE of a blocked ONU cancelled");
    end

    finish_unit("kd_gq_unit");
  end

  initial begin
    #(64'd10 * WATCHDOG * 10);
    $display("TEST FAILED kd_gq_unit: watchdog");
    $fatal(1);
  end

endmodule
