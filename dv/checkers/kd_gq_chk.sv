// Bound checker of the GATE queue: stream rules, order and occupancy.
`include "kd_defs.vh"

module kd_gq_chk #(
    parameter DEPTH   = 32,
    parameter NONU    = `KD_NONU,
    parameter COUNT_W = $clog2(DEPTH + 1),
    parameter SW      = `KD_QG_W + 2 + `KD_TIME_W
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [`KD_TIME_W-1:0] now,
    input logic                  flush,
    input logic [      NONU-1:0] blocked_vec,
    input logic                  s_gq_valid,
    input logic                  s_gq_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [  `KD_QG_W-1:0] s_gq_data,            // all but the fields copied out
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                  m_gate_tvalid,
    input logic                  m_gate_tready,
    input logic [ `KD_REC_W-1:0] m_gate_tdata,
    input logic                  cx_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [  `KD_CX_W-1:0] cx_data,              // type, link and serial only
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                  pr_valid,
    input logic                  irq_deadline,
    input logic [     DEPTH-1:0] valid_reg,
    input logic [   COUNT_W-1:0] count_reg,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [        SW-1:0] entry_reg    [DEPTH],  // deadline, type and stale bit only
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                 cancel_late
);

  localparam TW = `KD_TIME_W;
  localparam STALE = `KD_QG_W;

  function automatic logic is_message(logic [`KD_GT_W-1:0] record_type);
    return record_type == `KD_GT_REGISTER || record_type == `KD_GT_DEREGISTER;
  endfunction

  wire  head_stale = entry_reg[0][STALE];

  logic past_valid;
  always_ff @(posedge clk) past_valid <= rst_n;

  // STREAM RULES
  a_gate_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_gate_tvalid && !m_gate_tready |=> m_gate_tvalid && $stable(
      m_gate_tdata
  ));

  a_gate_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !m_gate_tvalid);

  a_gate_quiet_after_reset :
  assert property (@(posedge clk) rst_n && !past_valid |-> !m_gate_tvalid && !s_gq_ready);

  a_full_refuses :
  assert property (@(posedge clk) disable iff (!rst_n)
      count_reg == DEPTH && !flush |-> !s_gq_ready);

  a_one_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) !(cx_valid && pr_valid));

  a_deadline_irq_cancels :
  assert property (@(posedge clk) disable iff (!rst_n) irq_deadline |-> cx_valid);

  // A GATE of an ONU blocked when it would move to the output register is never presented.
  logic [`KD_NONU-1:0] blocked_past;
  always_ff @(posedge clk) blocked_past <= {{(`KD_NONU - NONU) {1'b0}}, blocked_vec};

  a_blocked_not_presented :
  assert property (@(posedge clk) disable iff (!rst_n)
      pr_valid && past_valid |-> !blocked_past[m_gate_tdata[`KD_G_ONU]]);

  a_presented_is_sent :
  assert property (@(posedge clk) disable iff (!rst_n) pr_valid |-> m_gate_tvalid);

  // Presentation is reported for GATE records only, because ranging serials are numbered apart.
  a_presented_is_gate :
  assert property (@(posedge clk) disable iff (!rst_n)
      pr_valid |-> m_gate_tdata[`KD_G_TYPE] == `KD_GT_GATE);

  a_gate_reported :
  assert property (@(posedge clk) disable iff (!rst_n) m_gate_tvalid && !$past(
      m_gate_tvalid && !m_gate_tready
  ) && past_valid && m_gate_tdata[`KD_G_TYPE] == `KD_GT_GATE |-> pr_valid);

  // A free output always takes the head, so nothing waits behind an empty register.
  a_progress :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_reg[0] && !head_stale && (!m_gate_tvalid || m_gate_tready) && !flush |=>
      cx_valid || m_gate_tvalid);

  // OCCUPANCY
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) count_reg <= DEPTH);

  a_valid_packed :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_reg == DEPTH'((64'd1 << count_reg) - 64'd1));

  // FLUSH
  // A flush keeps the REGISTER and DEREGISTER records, and only they are live afterwards.
  genvar k;
  generate
    for (k = 0; k < DEPTH; k = k + 1) begin : kept
      a_flush_keeps_messages :
      assert property (@(posedge clk) disable iff (!rst_n) flush && valid_reg[k] && is_message(
          entry_reg[k][`KD_QG_TYPE]
      ) && !entry_reg[k][STALE] |=> count_reg != 0);

      a_flush_stales_windows :
      assert property (@(posedge clk) disable iff (!rst_n)
          flush |=> !valid_reg[k] || entry_reg[k][STALE] || is_message(
          entry_reg[k][`KD_QG_TYPE]
      ));
    end
  endgenerate

  a_flush_holds_head :
  assert property (@(posedge clk) disable iff (!rst_n) flush |=> !cx_valid && !pr_valid);

  a_stale_silent :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_reg[0] && head_stale && !flush |=> !cx_valid && !pr_valid);

  // DEADLINE ORDER
  // The queue stays sorted, so the head that moves out is never later than a record left behind.
  genvar g;
  generate
    for (g = 0; g + 1 < DEPTH; g = g + 1) begin : order
      wire [TW-1:0] step = entry_reg[g+1][`KD_QG_DEADLINE] - entry_reg[g][`KD_QG_DEADLINE];
      a_sorted :
      assert property (@(posedge clk) disable iff (!rst_n) valid_reg[g+1] |-> !step[TW-1]);
    end
  endgenerate

  // A record that leaves earlier than the one before it must have arrived after that one left.
  logic [TW-1:0] last_sent;
  logic last_sent_valid;
  logic early_arrival;
  wire pop = valid_reg[0] && !head_stale && (!m_gate_tvalid || m_gate_tready) && !flush;
  wire push = s_gq_valid && s_gq_ready && (!flush || is_message(s_gq_data[`KD_QG_TYPE]));
  wire [TW-1:0] head_deadline = entry_reg[0][`KD_QG_DEADLINE];
  wire [TW-1:0] new_deadline = s_gq_data[`KD_QG_DEADLINE];
  wire [TW-1:0] head_step = head_deadline - last_sent;
  wire [TW-1:0] new_vs_last = new_deadline - last_sent;
  wire [TW-1:0] new_vs_head = new_deadline - head_deadline;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      last_sent_valid <= 1'b0;
      early_arrival   <= 1'b0;
    end else if (pop) begin
      last_sent_valid <= 1'b1;
      last_sent <= head_deadline;
      early_arrival <= push && new_vs_head[TW-1];
    end else if (push && last_sent_valid && new_vs_last[TW-1]) begin
      early_arrival <= 1'b1;
    end
  end

  a_leave_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop && last_sent_valid && head_step[TW-1] |-> early_arrival);

  // RECORD LEDGER
  // Every record taken is kept here by arrival until its cancel or presentation is
  // seen, and a window is dropped by a flush. A record leaving is matched by type, link
  // and serial. Serials wrap, so two waiting records can share these, and then the one
  // the queue would send first is taken.
  typedef struct packed {
    logic [`KD_GT_W-1:0]     kind;
    logic [`KD_LINK_W-1:0]   link;
    logic [`KD_SERIAL_W-1:0] serial;
  } record_key_t;

  typedef struct packed {
    record_key_t                        key;
    logic [TW-1:0]                      deadline;
    logic                               kept;      // kept over a flush, with the time of the flush as deadline
    logic                               follower;
    logic [`KD_LINK_W+`KD_SERIAL_W-1:0] leader;    // link and serial of a follower's leader
    logic [TW-1:0]                      start;
    logic [`KD_ONU_W-1:0]               onu;
  } waiting_t;

  // DEADLINE RULE
  // A GATE leader is known by link and serial from its arrival on, with its transmit
  // start less deadline. A follower is judged by its start less that margin once its
  // own leader has been presented, and every other record by its queue deadline.
  logic leader_shown[logic [15:0]];
  logic [15:0] leader_margin[logic [15:0]];
  logic [TW-1:0] now_past;
  logic ledger_cancel_ok;
  logic ledger_late_ok;
  logic ledger_present_ok;

  waiting_t waiting[longint unsigned];
  longint unsigned arrivals;
  logic pushed_past;
  logic out_free_past;
  logic ledger_taken_ok;
  logic ledger_count_ok;
  logic ledger_order_ok;

  wire shown = out_free_past && m_gate_tvalid;
  wire leaving = cx_valid || shown;
  wire record_key_t cx_key = {cx_data[`KD_CX_TYPE], cx_data[`KD_CX_LINK], cx_data[`KD_CX_SERIAL]};
  wire record_key_t out_key = {
    m_gate_tdata[`KD_G_TYPE], m_gate_tdata[`KD_G_LINK], m_gate_tdata[`KD_G_SERIAL]
  };
  wire record_key_t in_key = {
    s_gq_data[`KD_QG_TYPE], s_gq_data[`KD_QG_LINK], s_gq_data[`KD_QG_SERIAL]
  };

  int live;
  always_comb begin
    live = 0;
    for (int e = 0; e < DEPTH; e++) if (valid_reg[e] && !entry_reg[e][STALE]) live++;
  end

  wire is_gate = s_gq_data[`KD_QG_TYPE] == `KD_GT_GATE;
  wire is_follower = is_gate && s_gq_data[`KD_QG_BUNDLE];
  wire is_leader = is_gate && !s_gq_data[`KD_QG_BUNDLE];
  wire [TW-1:0] in_margin = s_gq_data[`KD_QG_START] - new_deadline;

  always_ff @(posedge clk) now_past <= now;

  // The record left in the previous clock, judged with that clock's time and blocks.
  /* verilator lint_off BLKSEQ */
  task automatic judge(waiting_t w, logic cancelled);
    logic [15:0] lead = w.leader;
    logic after_lead = w.follower && leader_shown.exists(lead) && leader_shown[lead];
    logic [TW-1:0] margin = after_lead ? {16'd0, leader_margin[lead]} : {TW{1'b0}};
    logic [TW-1:0] judged = after_lead ? w.start - margin : w.deadline;
    logic [TW-1:0] slack = judged - now_past;
    logic never_late = is_message(w.key.kind) || w.key.kind == `KD_GT_DISC;
    logic late = slack[TW-1] && !never_late;
    logic gate = w.key.kind == `KD_GT_GATE;
    logic blocked = gate && blocked_past[w.onu];
    if (cancelled) begin
      if (!late && !blocked) ledger_cancel_ok <= 1'b0;
      if (irq_deadline != late) ledger_late_ok <= 1'b0;
    end else begin
      if (late || blocked) ledger_present_ok <= 1'b0;
      if (gate && !w.follower) leader_shown[w.key[15:0]] = 1'b1;
    end
  endtask

  always @(posedge clk) begin
    record_key_t leave_key;
    longint unsigned newest;
    longint unsigned match;
    logic found;
    logic [TW-1:0] later;
    longint unsigned dropped[$];

    if (!rst_n) begin
      waiting.delete();
      arrivals = 0;
      pushed_past <= 1'b0;
      out_free_past <= 1'b0;
      ledger_taken_ok <= 1'b1;
      ledger_count_ok <= 1'b1;
      ledger_order_ok <= 1'b1;
      ledger_cancel_ok <= 1'b1;
      ledger_late_ok <= 1'b1;
      ledger_present_ok <= 1'b1;
      leader_shown.delete();
      leader_margin.delete();
    end else begin
      // A record pushed in the previous clock was not in the queue when this pulse popped.
      newest = arrivals - 1;
      ledger_count_ok <= waiting.size() == live + (leaving ? 1 : 0);
      ledger_taken_ok <= 1'b1;
      ledger_order_ok <= 1'b1;
      ledger_cancel_ok <= 1'b1;
      ledger_late_ok <= 1'b1;
      ledger_present_ok <= 1'b1;

      // leaving record
      if (leaving) begin
        leave_key = cx_valid ? cx_key : out_key;
        found = 1'b0;
        match = 0;
        foreach (waiting[a]) begin
          if (waiting[a].key == leave_key && !(pushed_past && a == newest)) begin
            if (found) begin
              later = waiting[match].deadline - waiting[a].deadline;
              if (!later[TW-1] && later != 0) match = a;
            end else begin
              match = a;
            end
            found = 1'b1;
          end
        end
        ledger_taken_ok <= found;
        if (found) begin
          foreach (waiting[a]) begin
            if (a != match && !(pushed_past && a == newest)) begin
              later = waiting[a].deadline - waiting[match].deadline;
              if (later[TW-1]) ledger_order_ok <= 1'b0;
              if (later == 0 && a < match && !(waiting[a].kept && waiting[match].kept))
                ledger_order_ok <= 1'b0;
            end
          end
          judge(waiting[match], cx_valid);
          waiting.delete(match);
        end
      end

      // flush
      if (flush) begin
        dropped.delete();
        foreach (waiting[a]) begin
          if (is_message(waiting[a].key.kind)) begin
            waiting[a].deadline = now;
            waiting[a].kept = 1'b1;
          end else begin
            dropped.push_back(a);
          end
        end
        foreach (dropped[d]) waiting.delete(dropped[d]);
      end

      // new record
      pushed_past <= push;
      if (push) begin
        waiting[arrivals] = '{
            in_key,
            flush ? now : new_deadline,
            1'b0,
            is_follower,
            {s_gq_data[`KD_QG_LEAD_LINK], s_gq_data[`KD_QG_LEAD_SERIAL]},
            s_gq_data[`KD_QG_START],
            s_gq_data[`KD_QG_ONU]
        };
        arrivals++;
        if (is_leader) begin
          leader_shown[in_key[15:0]]  = 1'b0;
          leader_margin[in_key[15:0]] = in_margin[15:0];
        end
      end
      out_free_past <= !m_gate_tvalid || m_gate_tready;
    end
  end
  /* verilator lint_on BLKSEQ */

  // Each flag judges the previous clock.
  a_leaves_once :
  assert property (@(posedge clk) disable iff (!rst_n) ledger_taken_ok);

  a_nothing_lost :
  assert property (@(posedge clk) disable iff (!rst_n) ledger_count_ok);

  a_leave_earliest :
  assert property (@(posedge clk) disable iff (!rst_n) ledger_order_ok);

  a_presented_once :
  assert property (@(posedge clk) disable iff (!rst_n) !(cx_valid && shown));

  a_cancel_by_rule :
  assert property (@(posedge clk) disable iff (!rst_n) ledger_cancel_ok);

  a_deadline_irq_by_rule :
  assert property (@(posedge clk) disable iff (!rst_n) ledger_late_ok);

  a_present_by_rule :
  assert property (@(posedge clk) disable iff (!rst_n) ledger_present_ok);

  // COVER
  // The stall is counted in clocks here, because consecutive repetition is avoided in SVA.
  int unsigned stall_clocks;

  always_ff @(posedge clk) begin
    if (!rst_n || !m_gate_tvalid || m_gate_tready) stall_clocks <= 0;
    else if (stall_clocks < `KD_GATE_STALL_MAX) stall_clocks <= stall_clocks + 1;
  end

  c_cancel_at_deadline :
  cover property (@(posedge clk) disable iff (!rst_n) cancel_late);
  c_gate_stall_max :
  cover property (@(posedge clk) disable iff (!rst_n) stall_clocks == `KD_GATE_STALL_MAX);

endmodule

bind kd_gq kd_gq_chk #(
    .DEPTH  (DEPTH),
    .NONU   (NONU),
    .COUNT_W(COUNT_W),
    .SW     (SW)
) u_chk (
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
    .irq_deadline (irq_deadline),
    .valid_reg    (valid_reg),
    .count_reg    (count_reg),
    .entry_reg    (entry_reg),
    .cancel_late  (cancel & head_late)
);
