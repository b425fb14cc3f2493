// Formal harness of kd_gq: deadline order, and every record taken leaves once.
`include "kd_defs.vh"

module kd_gq_fv (
    input wire                clk,
    input wire                rst_n,
    input wire                tick,
    input wire                flush,
    input wire                blocked,       // ONU 0, the only ONU the records name
    input wire                s_gq_valid,
    input wire [`KD_QG_W-1:0] s_gq_data,
    input wire                m_gate_tready
);

  localparam DEPTH = 4;
  localparam TW = `KD_TIME_W;
  localparam STALE = `KD_QG_W;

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
      .DEPTH(DEPTH)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .now          (now_reg),
      .flush        (flush),
      .blocked_vec  ({{(`KD_NONU - 1) {1'b0}}, blocked}),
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
  // Two records are watched, A and then B, picked by the source giving them serial 1
  // and 2. Every other record carries serial 0.
  reg [1:0] a_state;
  reg [1:0] b_state;
  wire a_used = (a_state != W_FREE);
  wire b_used = (b_state != W_FREE);

  wire [`KD_GT_W-1:0] in_type = s_gq_data[`KD_QG_TYPE];
  wire in_message = (in_type == `KD_GT_REGISTER) | (in_type == `KD_GT_DEREGISTER);
  wire [`KD_SERIAL_W-1:0] in_serial = s_gq_data[`KD_QG_SERIAL];
  wire [TW-1:0] in_deadline = s_gq_data[`KD_QG_DEADLINE];
  wire [TW-1:0] in_slack = in_deadline - now_reg;

  always @(*) begin
    if (s_gq_valid) begin
      // fields that only pass through are held at zero to keep the search small
      assume (s_gq_data[`KD_QG_LINK] == 0 && s_gq_data[`KD_QG_ONU] == 0);
      assume (s_gq_data[`KD_QG_LLID] == 0 && s_gq_data[`KD_QG_CYCLE] == 0);
      assume (s_gq_data[`KD_QG_GRANT] == 0 && s_gq_data[`KD_QG_BUNDLE] == 0);
      assume (s_gq_data[`KD_QG_START] == 0 && s_gq_data[`KD_QG_LENGTH] == 0);
      assume (in_type >= `KD_GT_GATE && in_type <= `KD_GT_DEREGISTER);
      assume ($signed(in_slack) > -32'sd64 && $signed(in_slack) < 32'sd64);
      assume (in_serial == 8'd0 || (in_serial == 8'd1 && !a_used) ||
              (in_serial == 8'd2 && a_used && !b_used));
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

  // WATCHED RECORDS
  reg [TW-1:0] a_deadline;
  reg [TW-1:0] b_deadline;
  reg a_message;
  reg b_message;
  reg a_kept;  // kept over a flush, which gave it the time of the flush as deadline
  reg b_kept;

  wire a_cx = cx_valid & (cx_serial == 8'd1);
  wire b_cx = cx_valid & (cx_serial == 8'd2);
  wire a_shown = shown & (out_serial == 8'd1);
  wire b_shown = shown & (out_serial == 8'd2);
  wire a_fire = out_fire & (out_serial == 8'd1);
  wire b_fire = out_fire & (out_serial == 8'd2);
  wire a_leaves = a_cx | a_shown;
  wire b_leaves = b_cx | b_shown;

  always @(posedge clk) begin
    if (!rst_n) begin
      a_state <= W_FREE;
      b_state <= W_FREE;
    end else begin
      if (take && in_serial == 8'd1) begin
        a_state <= push ? W_QUEUED : W_GONE;
        a_deadline <= flush ? now_reg : in_deadline;
        a_message <= in_message;
        a_kept <= 1'b0;
      end else if (a_cx || (a_fire && (a_state == W_SHOWN || a_shown))) begin
        a_state <= W_GONE;
      end else if (a_shown) begin
        a_state <= W_SHOWN;
      end else if (flush && a_state == W_QUEUED) begin
        a_state <= a_message ? W_QUEUED : W_GONE;
        a_deadline <= now_reg;
        a_kept <= 1'b1;
      end

      if (take && in_serial == 8'd2) begin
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

  // QUEUE CONTENTS
  // Live entries of each watched record, stale ones left out.
  reg [2:0] a_count;
  reg [2:0] b_count;
  integer g;

  always @(*) begin
    a_count = 3'd0;
    b_count = 3'd0;
    for (g = 0; g < DEPTH; g = g + 1) begin
      if (dut.valid_reg[g] && !dut.entry_reg[g][STALE]) begin
        if (dut.entry_reg[g][`KD_QG_SERIAL] == 8'd1) a_count = a_count + 3'd1;
        if (dut.entry_reg[g][`KD_QG_SERIAL] == 8'd2) b_count = b_count + 3'd1;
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
      if (a_state == W_SHOWN) assert (m_gate_tvalid && out_serial == 8'd1);
      if (b_state == W_SHOWN) assert (m_gate_tvalid && out_serial == 8'd2);

      // a presented record is held until it is taken
      if (past_stall) assert (m_gate_tvalid && m_gate_tdata == past_tdata);

      // presentation is reported for GATE records only
      assert (pr_valid == (shown && m_gate_tdata[`KD_G_TYPE] == `KD_GT_GATE));
      if (pr_valid) assert (pr_data[`KD_PR_SERIAL] == out_serial);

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
    end
  end

  // QUEUE INVARIANTS
  // These hold in every reachable state. They are asserted so that the induction
  // starts only from states the queue can reach.
  reg rst_past;
  always @(posedge clk) rst_past <= rst_n;

  wire [DEPTH-1:0] packed_valid = (({{(DEPTH) {1'b0}}, 1'b1} << dut.count_reg) - 1'b1);

  always @(*) begin
    if (rst_n && started) begin
      assert (dut.count_reg <= DEPTH && dut.valid_reg == packed_valid);
      if (rst_past) assert (dut.run_reg);
      if (b_used) assert (a_used);
      if (dut.out_valid_reg) assert (out_serial <= 8'd2);
      if (m_gate_tvalid && out_serial == 8'd1) assert (a_state == W_SHOWN || a_shown);
      if (m_gate_tvalid && out_serial == 8'd2) assert (b_state == W_SHOWN || b_shown);
      if (cx_valid && cx_serial == 8'd1) assert (a_state == W_QUEUED);
      if (cx_valid && cx_serial == 8'd2) assert (b_state == W_QUEUED);
    end
  end

  genvar e;
  generate
    for (e = 0; e < DEPTH; e = e + 1) begin : entry
      wire [`KD_QG_W+TW:0] stored = dut.entry_reg[e];
      wire [`KD_QG_W-1:0] record = stored[`KD_QG_W-1:0];
      wire [`KD_GT_W-1:0] kind = record[`KD_QG_TYPE];
      wire message = (kind == `KD_GT_REGISTER) | (kind == `KD_GT_DEREGISTER);
      wire [TW-1:0] deadline = record[`KD_QG_DEADLINE];
      wire [`KD_SERIAL_W-1:0] serial = record[`KD_QG_SERIAL];
      wire live = dut.valid_reg[e] & ~stored[STALE];

      always @(*) begin
        if (rst_n && started && dut.valid_reg[e]) begin
          assert (kind >= `KD_GT_GATE && kind <= `KD_GT_DEREGISTER);
          assert (!record[`KD_QG_BUNDLE] && record[`KD_QG_ONU] == 0);
          assert (stored[`KD_QG_W+TW:`KD_QG_W+1] == deadline);
          assert (serial <= 8'd2);
          if (stored[STALE]) assert (!message);
          if (live && serial == 8'd1) assert (deadline == a_deadline && message == a_message);
          if (live && serial == 8'd2) assert (deadline == b_deadline && message == b_message);
        end
      end

      // A new record lies within 2^29 TQ of every record queued, stale ones included.
      wire [TW-1:0] from_new = in_deadline - deadline;
      always @(*) begin
        if (s_gq_valid && dut.valid_reg[e])
          assume ($signed(from_new) > -32'sd536870912 && $signed(from_new) < 32'sd536870912);
      end

      // sorted, and spanning less than 2^29 TQ
      genvar h;
      for (h = e + 1; h < DEPTH; h = h + 1) begin : later
        wire [TW-1:0] step = dut.entry_reg[h][`KD_QG_DEADLINE] - deadline;
        always @(*) begin
          if (rst_n && started && dut.valid_reg[h]) begin
            assert (step < 32'd536870912);

            // B queued ahead of A only with an earlier deadline, or both kept over a flush
            if (live && serial == 8'd2 && !dut.entry_reg[h][STALE] &&
                dut.entry_reg[h][`KD_QG_SERIAL] == 8'd1)
              assert (b_less_a[TW-1] || both_kept);
          end
        end
      end
    end
  endgenerate

endmodule
