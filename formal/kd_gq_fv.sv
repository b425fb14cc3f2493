// Harness proving kd_gq by k-induction with Yices at 4 links on 2 ONUs, bundle followers included.
`include "kd_defs.vh"

module kd_gq_fv (
    input wire                clk,
    input wire                rst_n,
    input wire                tick,
    input wire                flush,
    input wire [         1:0] blocked,
    input wire                s_gq_valid,
    input wire [`KD_QG_W-1:0] s_gq_data,
    input wire                m_gate_tready
);

  localparam DEPTH = 4;
  localparam NONU = 2;
  localparam NLINK = 4;
  localparam TW = `KD_TIME_W;
  localparam STALE = `KD_QG_W;
  localparam TIE = `KD_QG_W + 1;
  localparam OWN_LO = `KD_QG_W + 2;
  localparam SW = `KD_QG_W + 2 + TW;

  // SERIALS OF THE WATCHED RECORDS
  localparam [`KD_SERIAL_W-1:0] SERIAL_A = 8'd1;
  localparam [`KD_SERIAL_W-1:0] SERIAL_B = 8'd2;
  localparam [`KD_SERIAL_W-1:0] SERIAL_W = 8'd3;  // the leader of A when A is a follower
  localparam [`KD_SERIAL_W-1:0] SERIAL_X = 8'd4;  // a window placed after W and reclaimed

  // WATCHED RECORD STATES
  localparam [1:0] W_FREE = 2'd0;
  localparam [1:0] W_QUEUED = 2'd1;
  localparam [1:0] W_SHOWN = 2'd2;  // in the output register
  localparam [1:0] W_GONE = 2'd3;

  reg [TW-1:0] now_reg;
  wire s_gq_ready;
  wire m_gate_tvalid;
  wire [`KD_REC_W-1:0] m_gate_tdata;
  wire cx_valid;
  wire [`KD_CX_W-1:0] cx_data;
  wire pr_valid;
  wire [`KD_PR_W-1:0] pr_data;
  wire irq_deadline;
  wire [`KD_NCNT-1:0] cnt_inc;

  kd_gq #(
      .DEPTH(DEPTH),
      .NONU (NONU)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .now          (now_reg),
      .flush        (flush),
      .blocked_vec  (blocked),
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

  // TIME AND RESET
  reg started;
  reg tick_past;
  initial started = 1'b0;

  always @(posedge clk) begin
    started   <= 1'b1;
    tick_past <= tick;
    if (!rst_n) now_reg <= {TW{1'b0}};
    else if (tick) now_reg <= now_reg + 1'b1;
  end

  always @(*) begin
    if (!started) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
    end
    if (tick_past) assume (!tick);
  end

  // RECORDS
  // Four records are watched, picked by the source giving them a serial: A (1), then
  // B (2), W (3), a GATE leader taken before A, and X (4), a window placed after W that
  // the timeline reclaims. A follower A belongs to the bundle that W leads. Every other
  // record carries serial 0.
  reg [1:0] a_state;
  reg [1:0] b_state;
  reg w_used;
  wire a_used = (a_state != W_FREE);
  wire b_used = (b_state != W_FREE);

  wire [`KD_GT_W-1:0] in_type = s_gq_data[`KD_QG_TYPE];
  wire in_message = (in_type == `KD_GT_REGISTER) | (in_type == `KD_GT_DEREGISTER);
  wire in_gate = (in_type == `KD_GT_GATE);
  wire in_follower = in_gate & s_gq_data[`KD_QG_BUNDLE];
  wire in_leader = in_gate & ~s_gq_data[`KD_QG_BUNDLE];
  wire [`KD_SERIAL_W-1:0] in_serial = s_gq_data[`KD_QG_SERIAL];
  wire [`KD_LINK_W-1:0] in_link = s_gq_data[`KD_QG_LINK];
  wire [`KD_ONU_W-1:0] in_onu = s_gq_data[`KD_QG_ONU];
  wire [TW-1:0] in_deadline = s_gq_data[`KD_QG_DEADLINE];
  wire [TW-1:0] in_start = s_gq_data[`KD_QG_START];
  wire [TW-1:0] in_slack = in_deadline - now_reg;

  // BUNDLE OF W
  // W's bundle is the timeline's tail from W on, through its followers and the
  // REGISTER and DEREGISTER records, which take no window. Any other window ends it,
  // except X: the timeline goes back to W's bundle when X is cancelled before another
  // window is taken (Grant timeline, Reclaim). A time load ends it too.
  reg w_open;
  reg x_pending;  // X taken and not yet cancelled
  reg x_used;
  reg x_leader;  // X is a GATE leader
  reg [`KD_LINK_W-1:0] x_link;
  reg w_cx;  // W was cancelled
  reg [`KD_ONU_W-1:0] w_onu;
  reg [`KD_LINK_W-1:0] w_link;
  reg [TW-1:0] w_deadline;
  reg [TW-1:0] w_start;
  reg w_out_reg;

  wire [TW-1:0] in_margin = in_start - in_deadline;
  wire [TW-1:0] w_margin = w_start - w_deadline;
  wire [TW-1:0] in_from_leader = in_start - w_start;
  wire [TW-1:0] in_own = in_start - w_margin;
  wire a_joins = w_open & ~x_pending;

  always @(*) begin
    if (s_gq_valid) begin
      // LLID, CYCLE, GRANT and LENGTH are only copied to m_gate, cx and pr, and the
      // leader's link and serial are read by the bound checker only. No decision of
      // the queue reads them, so they are held at zero.
      assume (s_gq_data[`KD_QG_LLID] == 0 && s_gq_data[`KD_QG_CYCLE] == 0);
      assume (s_gq_data[`KD_QG_GRANT] == 0 && s_gq_data[`KD_QG_LENGTH] == 0);
      assume (s_gq_data[`KD_QG_LEAD_LINK] == 0 && s_gq_data[`KD_QG_LEAD_SERIAL] == 0);
      assume (in_link < NLINK && in_onu < NONU);
      assume (in_type >= `KD_GT_GATE && in_type <= `KD_GT_DEREGISTER);
      assume (!s_gq_data[`KD_QG_BUNDLE] || in_gate);
      assume ($signed(in_slack) > -32'sd268435456 && $signed(in_slack) < 32'sd268435456);

      // A leader's deadline is its transmit start less MAC_MARGIN, a 16-bit register.
      if (in_leader) assume (in_margin < 32'h10000);

      assume (in_serial == 8'd0 || (in_serial == SERIAL_A && !a_used) ||
              (in_serial == SERIAL_B && a_used && !b_used) ||
              (in_serial == SERIAL_W && in_leader && !w_used && !a_used) ||
              (in_serial == SERIAL_X && a_joins && !a_used && !in_message && !in_follower));

      // A follower A starts after W on W's ONU. It carries W's deadline, or its start
      // less a MAC_MARGIN when W had been presented before it was placed (Grant
      // timeline, Transmit deadline). kd_tl sets SHOWN from the clock after it sees W
      // on pr (Kaltern-DBA architecture, GATE queue).
      if (in_serial == SERIAL_A && in_follower) begin
        assume (a_joins && in_onu == w_onu);
        assume (in_from_leader != 0 && in_from_leader < 32'h100000);
        assume (s_gq_data[`KD_QG_SHOWN] == w_out_reg);
        assume (in_deadline == w_deadline || (w_out_reg && in_margin < 32'h10000));
      end
    end
  end

  // The source keeps an offered record until it is taken.
  reg held_valid;
  reg [`KD_QG_W-1:0] held_data;

  always @(posedge clk) begin
    held_valid <= rst_n & s_gq_valid & ~s_gq_ready;
    held_data  <= s_gq_data;
  end

  always @(*) if (held_valid) assume (s_gq_valid && s_gq_data == held_data);

  // OUTPUT EVENTS
  // A record entered the output register in the previous clock exactly when the
  // register was free then and holds a record now.
  reg past_free;
  reg past_stall;
  reg [`KD_REC_W-1:0] past_tdata;

  always @(posedge clk) begin
    past_free  <= rst_n & (~m_gate_tvalid | m_gate_tready);
    past_stall <= rst_n & m_gate_tvalid & ~m_gate_tready;
    past_tdata <= m_gate_tdata;
  end

  wire take = s_gq_valid & s_gq_ready;
  wire push = take & (~flush | in_message);
  wire shown = past_free & m_gate_tvalid;
  wire out_fire = m_gate_tvalid & m_gate_tready;
  wire [`KD_SERIAL_W-1:0] cx_serial = cx_data[`KD_CX_SERIAL];
  wire [`KD_SERIAL_W-1:0] out_serial = m_gate_tdata[`KD_G_SERIAL];
  wire x_cx = cx_valid & (cx_serial == SERIAL_X);
  wire x_shown = shown & (out_serial == SERIAL_X);
  wire w_cancel = cx_valid & (cx_serial == SERIAL_W);

  // WATCHED RECORDS
  reg [TW-1:0] a_deadline;
  reg [TW-1:0] b_deadline;
  reg a_message;
  reg b_message;
  reg a_kept;  // kept over a flush, which gave it the time of the flush as deadline
  reg b_kept;

  wire a_cx = cx_valid & (cx_serial == SERIAL_A);
  wire b_cx = cx_valid & (cx_serial == SERIAL_B);
  wire a_shown = shown & (out_serial == SERIAL_A);
  wire b_shown = shown & (out_serial == SERIAL_B);
  wire a_fire = out_fire & (out_serial == SERIAL_A);
  wire b_fire = out_fire & (out_serial == SERIAL_B);
  wire a_leaves = a_cx | a_shown;
  wire b_leaves = b_cx | b_shown;
  wire w_shown = shown & (out_serial == SERIAL_W);

  // A's kind, and the deadline it is judged by
  reg a_gate;
  reg a_follower;
  reg a_never_late;  // REGISTER, DEREGISTER and discovery
  reg [`KD_ONU_W-1:0] a_onu;
  reg [TW-1:0] a_own;  // the queue deadline, or for a follower its start less W's margin
  reg a_after_cx;  // a follower A taken after W was cancelled
  wire w_out = w_out_reg | w_shown;

  always @(posedge clk) begin
    if (!rst_n) begin
      a_state <= W_FREE;
      b_state <= W_FREE;
      w_used <= 1'b0;
      w_out_reg <= 1'b0;
    end else begin
      if (take && in_serial == SERIAL_W) w_used <= 1'b1;
      if (w_shown) w_out_reg <= 1'b1;

      if (take && in_serial == SERIAL_A) begin
        a_state <= push ? W_QUEUED : W_GONE;
        a_deadline <= flush ? now_reg : in_deadline;
        a_own <= flush ? now_reg : (in_follower ? in_own : in_deadline);
        a_message <= in_message;
        a_kept <= 1'b0;
        a_gate <= in_gate;
        a_follower <= in_follower;
        a_never_late <= in_message | (in_type == `KD_GT_DISC);
        a_onu <= in_onu;
        a_after_cx <= w_cx | w_cancel;
      end else if (a_cx || (a_fire && (a_state == W_SHOWN || a_shown))) begin
        a_state <= W_GONE;
      end else if (a_shown) begin
        a_state <= W_SHOWN;
      end else if (flush && a_state == W_QUEUED) begin
        a_state <= a_message ? W_QUEUED : W_GONE;
        a_deadline <= now_reg;
        a_own <= now_reg;
        a_kept <= 1'b1;
      end

      if (take && in_serial == SERIAL_B) begin
        b_state <= push ? W_QUEUED : W_GONE;
        b_deadline <= flush ? now_reg : in_deadline;
        b_message <= in_message;
        b_kept <= 1'b0;
      end else if (b_cx || (b_fire && (b_state == W_SHOWN || b_shown))) begin
        b_state <= W_GONE;
      end else if (b_shown) begin
        b_state <= W_SHOWN;
      end else if (flush && b_state == W_QUEUED) begin
        b_state <= b_message ? W_QUEUED : W_GONE;
        b_deadline <= now_reg;
        b_kept <= 1'b1;
      end
    end
  end

  // W's bundle follows the records taken.
  wire window_taken = take & ~in_message;

  always @(posedge clk) begin
    if (!rst_n) begin
      w_open <= 1'b0;
      x_pending <= 1'b0;
      w_cx <= 1'b0;
      x_used <= 1'b0;
    end else begin
      if (w_cancel) w_cx <= 1'b1;
      if (window_taken && in_serial == SERIAL_W) begin
        w_open <= 1'b1;
        w_onu <= in_onu;
        w_link <= in_link;
        w_deadline <= in_deadline;
        w_start <= in_start;
      end else if (window_taken && in_serial == SERIAL_X) begin
        x_pending <= 1'b1;
        x_used <= 1'b1;
        x_leader <= in_leader;
        x_link <= in_link;
      end else if (window_taken && (x_pending || !in_follower)) begin
        w_open <= 1'b0;
        x_pending <= 1'b0;
      end else if (x_cx) begin
        x_pending <= 1'b0;
      end
      if (x_shown || flush) begin
        w_open <= 1'b0;
        x_pending <= 1'b0;
      end
    end
  end

  // QUEUE CONTENTS
  // Live entries of each watched record, stale ones left out.
  reg [2:0] a_count;
  reg [2:0] b_count;
  reg [2:0] w_count;
  reg [2:0] x_count;
  integer g;

  always @(*) begin
    a_count = 3'd0;
    b_count = 3'd0;
    w_count = 3'd0;
    x_count = 3'd0;
    for (g = 0; g < DEPTH; g = g + 1) begin
      if (dut.valid_reg[g] && !dut.entry_reg[g][STALE]) begin
        if (dut.entry_reg[g][`KD_QG_SERIAL] == SERIAL_A) a_count = a_count + 3'd1;
        if (dut.entry_reg[g][`KD_QG_SERIAL] == SERIAL_B) b_count = b_count + 3'd1;
        if (dut.entry_reg[g][`KD_QG_SERIAL] == SERIAL_W) w_count = w_count + 3'd1;
        if (dut.entry_reg[g][`KD_QG_SERIAL] == SERIAL_X) x_count = x_count + 3'd1;
      end
    end
  end

  // A pulse seen now belongs to a record that left the queue one clock earlier.
  reg a_waiting_past;
  reg b_waiting_past;

  always @(posedge clk) begin
    a_waiting_past <= (a_state == W_QUEUED) & ~a_leaves;
    b_waiting_past <= (b_state == W_QUEUED) & ~b_leaves;
  end

  // DEADLINE RULE
  // A follower is judged by its own deadline once its leader has been presented, and
  // every other record by its queue deadline. REGISTER, DEREGISTER and discovery
  // records are never late. The judgement of the clock in which A moves is compared
  // with the pulse that follows.
  wire [TW-1:0] a_judged = (a_follower & w_out) ? a_own : a_deadline;
  wire [TW-1:0] a_judged_slack = a_judged - now_reg;
  wire [TW-1:0] a_queue_slack = a_deadline - now_reg;
  reg a_late_past;
  reg a_queue_late_past;
  reg a_gate_blocked_past;

  always @(posedge clk) begin
    a_late_past <= a_judged_slack[TW-1] & ~a_never_late;
    a_queue_late_past <= a_queue_slack[TW-1] & ~a_never_late;
    a_gate_blocked_past <= a_gate & blocked[a_onu[0]];
  end

  // PROPERTIES
  wire [TW-1:0] b_less_a = b_deadline - a_deadline;
  wire both_kept = a_kept & b_kept;

  always @(*) begin
    if (rst_n && started) begin
      // nothing duplicated: a record leaves once, and only after it was taken
      if (a_leaves) assert (a_state == W_QUEUED);
      if (b_leaves) assert (b_state == W_QUEUED);
      if (a_fire) assert (a_state == W_SHOWN || a_shown);
      if (b_fire) assert (b_state == W_SHOWN || b_shown);
      assert (!(cx_valid && shown));
      if (irq_deadline) assert (cx_valid);

      // nothing lost: a queued record stays in the queue until its pulse is seen
      assert (a_count + {2'd0, a_leaves} == {2'd0, a_state == W_QUEUED});
      assert (b_count + {2'd0, b_leaves} == {2'd0, b_state == W_QUEUED});
      if (a_state == W_SHOWN) assert (m_gate_tvalid && out_serial == SERIAL_A);
      if (b_state == W_SHOWN) assert (m_gate_tvalid && out_serial == SERIAL_B);

      // a presented record is held until it is taken
      if (past_stall) assert (m_gate_tvalid && m_gate_tdata == past_tdata);

      // presentation is reported for GATE records only
      assert (pr_valid == (shown && m_gate_tdata[`KD_G_TYPE] == `KD_GT_GATE));
      if (pr_valid) assert (pr_data[`KD_PR_SERIAL] == out_serial);

      // cancelled exactly when late by the deadline rule, or of a blocked ONU
      if (a_cx) assert (a_late_past || a_gate_blocked_past);
      if (a_cx) assert (irq_deadline == a_late_past);
      if (a_shown) assert (!a_late_past && !a_gate_blocked_past);

      // deadline order, equal deadlines in arrival order, A having arrived first
      if (a_leaves && b_waiting_past) assert (!b_less_a[TW-1] || both_kept);
      if (b_leaves && a_waiting_past)
        assert ((b_less_a[TW-1]) || (both_kept && b_less_a == {TW{1'b0}}));
    end
  end

  // REACHABILITY
  always @(*) begin
    if (rst_n && started) begin
      cover (dut.count_reg == DEPTH && a_state == W_QUEUED && b_state == W_QUEUED);
      cover (a_leaves && b_waiting_past);
      cover (b_leaves && a_waiting_past && !both_kept);
      cover (a_kept && b_kept && b_leaves && a_waiting_past);
      cover (a_cx && b_state == W_GONE);
      cover (a_shown && a_follower && a_queue_late_past);
      cover (a_cx && a_follower && w_out && !a_queue_late_past);
      cover (a_shown && a_follower && w_out && a_queue_late_past && x_used);
    end
  end

  // QUEUE INVARIANTS
  // These hold in every reachable state. They are asserted so that the induction
  // starts only from states the queue can reach.
  reg rst_past;
  always @(posedge clk) rst_past <= rst_n;

  wire [DEPTH-1:0] packed_valid = (({{(DEPTH) {1'b0}}, 1'b1} << dut.count_reg) - 1'b1);
  wire out_leader = m_gate_tvalid & (m_gate_tdata[`KD_G_TYPE] == `KD_GT_GATE) &
      ~m_gate_tdata[`KD_G_BUNDLE];
  wire a_open = a_joins & ~a_used & ~w_out;  // A can still join W's bundle unpresented
  wire w_dropped = w_cx | w_cancel;

  always @(*) begin
    if (rst_n && started) begin
      assert (dut.count_reg <= DEPTH && dut.valid_reg == packed_valid);
      if (rst_past) assert (dut.run_reg);
      if (b_used) assert (a_used);
      if (dut.out_valid_reg) assert (out_serial <= SERIAL_X);
      if (m_gate_tvalid && out_serial == SERIAL_A) assert (a_state == W_SHOWN || a_shown);
      if (m_gate_tvalid && out_serial == SERIAL_B) assert (b_state == W_SHOWN || b_shown);
      if (cx_valid && cx_serial == SERIAL_A) assert (a_state == W_QUEUED);
      if (cx_valid && cx_serial == SERIAL_B) assert (b_state == W_QUEUED);

      // W and X
      assert (w_count <= 1 && x_count <= 1);
      if (w_open) assert (w_used);
      if (!w_used) assert (!w_out_reg && !w_dropped && !w_open);
      if (w_cx) assert (!w_out && w_count == 0);
      if (w_out_reg) assert (w_count == 0);
      if (w_count != 0 || (m_gate_tvalid && out_serial == SERIAL_W) || w_cancel) assert (w_used);
      if (m_gate_tvalid && out_serial == SERIAL_W) assert (w_count == 0 && !w_cancel);
      if (w_cancel) assert (w_count == 0);
      if (m_gate_tvalid && out_serial == SERIAL_W) assert (w_out);
      if (cx_valid && cx_serial == SERIAL_W) assert (!w_out);
      if (w_open && !x_pending) assert (x_count == 0 && !(m_gate_tvalid && out_serial == SERIAL_X));
      if (w_open && m_gate_tvalid && out_serial == SERIAL_X) assert (x_shown);
      if (w_open && x_pending) assert (x_count == 1 || x_cx || x_shown);
      if (w_open && x_cx) assert (x_pending);
      if (x_count != 0 || (m_gate_tvalid && out_serial == SERIAL_X) || x_cx) assert (x_used);
      if (x_used) assert (w_used);
      if (w_used) assert (w_margin < 32'h10000);
      if (a_used && a_follower && a_after_cx) assert (w_cx && !w_out);
      if (w_open && x_pending && x_count == 1) assert (!x_cx);
      if (x_pending) assert (w_open && x_used);

      // The margin of W's bundle, and the leader a cancelled one hands it back to
      if (w_open && !x_pending && !w_dropped) assert (dut.lead_margin_reg == w_margin[15:0]);
      if (w_open && x_pending && !x_leader && !w_dropped)
        assert (dut.lead_margin_reg == w_margin[15:0]);
      if (w_open && x_pending && x_leader && !w_dropped)
        assert (dut.prior_margin_reg == w_margin[15:0]);
      if (w_open && x_pending && x_leader)
        assert (dut.newest_link_reg == x_link && dut.newest_serial_reg == SERIAL_X);
      if (w_open && !(x_pending && x_leader))
        assert ((dut.newest_link_reg == w_link && dut.newest_serial_reg == SERIAL_W) ||
                dut.newest_serial_reg == SERIAL_X);

      // The leader that entered the output register in the previous clock
      assert (dut.lead_new_reg == (pr_valid && !m_gate_tdata[`KD_G_BUNDLE]));
      if (pr_valid) assert (m_gate_tvalid);
      if (dut.lead_new_reg && out_serial == SERIAL_W) assert (dut.lead_deadline_reg == w_deadline);
      if (a_open && dut.lead_new_reg && dut.lead_deadline_reg == w_deadline) assert (w_count == 1);
      if (w_open && !w_out && !w_dropped) assert (w_count == 1);
      if (a_state == W_QUEUED && a_follower && !w_out && !w_dropped) assert (w_count == 1);
    end
  end

  genvar e;
  generate
    for (e = 0; e < DEPTH; e = e + 1) begin : entry
      wire [SW-1:0] stored = dut.entry_reg[e];
      wire [`KD_QG_W-1:0] record = stored[`KD_QG_W-1:0];
      wire [`KD_GT_W-1:0] kind = record[`KD_QG_TYPE];
      wire message = (kind == `KD_GT_REGISTER) | (kind == `KD_GT_DEREGISTER);
      wire [TW-1:0] deadline = record[`KD_QG_DEADLINE];
      wire [`KD_SERIAL_W-1:0] serial = record[`KD_QG_SERIAL];
      wire [TW-1:0] own = stored[SW-1:OWN_LO];
      wire follower = (kind == `KD_GT_GATE) & record[`KD_QG_BUNDLE];
      wire leader = (kind == `KD_GT_GATE) & ~record[`KD_QG_BUNDLE];
      wire live = dut.valid_reg[e] & ~stored[STALE];
      wire is_a = live & (serial == SERIAL_A);
      wire is_w = live & (serial == SERIAL_W);
      wire a_waits = is_a & a_follower & ~w_out;  // A queued, its leader not presented

      always @(*) begin
        if (rst_n && started && dut.valid_reg[e]) begin
          assert (kind >= `KD_GT_GATE && kind <= `KD_GT_DEREGISTER);
          assert (record[`KD_QG_LINK] < NLINK && record[`KD_QG_ONU] < NONU);
          assert (!record[`KD_QG_BUNDLE] || kind == `KD_GT_GATE);
          if (!follower || stored[STALE]) assert (own == deadline);
          assert (serial <= SERIAL_X);
          if (is_a && !(a_follower && a_after_cx)) assert (own == a_own);
          if (stored[STALE]) assert (!message);
          if (is_a) assert (deadline == a_deadline && message == a_message);
          if (is_a) assert (follower == a_follower && record[`KD_QG_ONU] == a_onu);
          if (is_a) assert (a_gate == (kind == `KD_GT_GATE));
          if (is_a) assert (a_never_late == (message || kind == `KD_GT_DISC));
          if (live && serial == SERIAL_B) assert (deadline == b_deadline && message == b_message);
          if (is_w) assert (leader && deadline == w_deadline && record[`KD_QG_LINK] == w_link);
          if (is_w) assert (record[`KD_QG_START] == w_start && record[`KD_QG_ONU] == w_onu);
          if (live && serial == SERIAL_X) assert (record[`KD_QG_LINK] == x_link);
          if (live && serial == SERIAL_X) assert (leader == x_leader && !follower && !message);

          // A follower A is marked exactly when W has been presented.
          if (is_a && a_follower) assert (record[`KD_QG_SHOWN] == w_out);
          if (a_waits) assert (deadline == w_deadline);
          if (!follower) assert (!record[`KD_QG_SHOWN]);
        end
      end

      // A new record lies within 2^29 TQ of every record queued, stale ones included.
      wire [TW-1:0] from_new = in_deadline - deadline;
      always @(*) begin
        if (s_gq_valid && dut.valid_reg[e])
          assume ($signed(from_new) > -32'sd536870912 && $signed(from_new) < 32'sd536870912);
      end

      // While W's bundle is open and W not presented, every other live leader with W's
      // deadline but X is queued ahead of W.
      reg w_above;
      integer k;
      always @(*) begin
        w_above = 1'b0;
        for (k = e + 1; k < DEPTH; k = k + 1) begin
          if (dut.valid_reg[k] && !dut.entry_reg[k][STALE] &&
              dut.entry_reg[k][`KD_QG_SERIAL] == SERIAL_W)
            w_above = 1'b1;
        end
        if (rst_n && started && live && leader && deadline == w_deadline &&
            serial != SERIAL_W && serial != SERIAL_X && w_open && !w_out)
          assert (w_above);
      end

      // sorted, and spanning less than 2^29 TQ
      genvar h;
      for (h = e + 1; h < DEPTH; h = h + 1) begin : later
        wire [SW-1:0] upper = dut.entry_reg[h];
        wire upper_live = dut.valid_reg[h] & ~upper[STALE];
        wire [TW-1:0] step = upper[`KD_QG_DEADLINE] - deadline;
        wire upper_waits = upper_live & (upper[`KD_QG_SERIAL] == SERIAL_A) & a_follower & ~w_out;
        always @(*) begin
          if (rst_n && started && dut.valid_reg[h]) begin
            assert (step < 32'd536870912);
            if (h == e + 1) assert (upper[TIE] == (step == 0));

            // B queued ahead of A only with an earlier deadline, or both kept over a flush
            if (live && serial == SERIAL_B && upper_live && upper[`KD_QG_SERIAL] == SERIAL_A)
              assert (b_less_a[TW-1] || both_kept);

            // W ahead of its waiting follower A, and every other live leader with A's
            // deadline ahead of A is ahead of W too
            if (a_waits && upper_live) assert (upper[`KD_QG_SERIAL] != SERIAL_W);
            if (upper_waits && live && leader && deadline == a_deadline && serial != SERIAL_W)
              assert (w_above);
          end
        end
      end
    end
  endgenerate

endmodule
