// Formal harness of kd_gq: deadline order, nothing lost and nothing duplicated.
`include "kd_defs.vh"

module kd_gq_fv (
    input wire                clk,
    input wire                rst_n,
    input wire                tick,
    input wire                flush,
    input wire                blocked,        // ONU 0, the only ONU the records name
    input wire                s_gq_valid,
    input wire [`KD_QG_W-1:0] s_gq_data,
    input wire                m_gate_tready
);

  localparam DEPTH = 4;
  localparam TAGS = 8;
  localparam TW = `KD_TIME_W;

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
  initial started = 1'b0;
  always @(posedge clk) begin
    started <= 1'b1;
    if (!rst_n) now_reg <= {TW{1'b0}};
    else if (tick) now_reg <= now_reg + 1'b1;
  end

  always @(*) begin
    if (!started)
      assume (!rst_n);
      else assume (rst_n);
  end

  // RECORD TAGS
  // Every record carries the next tag in its serial, and its deadline lies near now.
  reg [2:0] tag_next;
  reg [1:0] state[0:TAGS-1];  // 0 absent, 1 queued, 2 presented
  reg [TW-1:0] deadline[0:TAGS-1];
  reg [7:0] arrival[0:TAGS-1];
  reg [7:0] arrival_next;
  reg [7:0] arrival_seen;  // arrivals the previous clock could pop
  reg [2:0] out_tag;
  wire [`KD_GT_W-1:0] in_type = s_gq_data[`KD_QG_TYPE];
  wire in_message = (in_type == `KD_GT_REGISTER) | (in_type == `KD_GT_DEREGISTER);
  wire push = s_gq_valid & s_gq_ready & (~flush | in_message);
  reg message[0:TAGS-1];
  reg kept[0:TAGS-1];  // kept over a flush, in the queue order of before it
  wire [`KD_SERIAL_W-1:0] in_serial = s_gq_data[`KD_QG_SERIAL];
  wire [TW-1:0] in_deadline = s_gq_data[`KD_QG_DEADLINE];
  wire [TW-1:0] in_slack = in_deadline - now_reg;
  wire [`KD_SERIAL_W-1:0] cx_serial = cx_data[`KD_CX_SERIAL];
  wire [`KD_SERIAL_W-1:0] pr_serial = pr_data[`KD_PR_SERIAL];
  wire [`KD_SERIAL_W-1:0] out_serial = m_gate_tdata[`KD_G_SERIAL];

  always @(*) begin
    if (s_gq_valid) begin
      // fields that only pass through are held at zero to keep the search small
      assume (s_gq_data[`KD_QG_LINK] == 0 && s_gq_data[`KD_QG_ONU] == 0);
      assume (s_gq_data[`KD_QG_LLID] == 0 && s_gq_data[`KD_QG_CYCLE] == 0);
      assume (s_gq_data[`KD_QG_GRANT] == 0 && s_gq_data[`KD_QG_BUNDLE] == 0);
      assume (s_gq_data[`KD_QG_START] == 0 && s_gq_data[`KD_QG_LENGTH] == 0);
      assume (in_serial == {5'd0, tag_next});
      assume ($signed(in_slack) > -32'sd64 && $signed(in_slack) < 32'sd64);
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

  // A record was presented in the previous clock exactly when the output register
  // was free then and holds a record now. Only GATE records report it on pr.
  reg past_free;
  wire shown = past_free & m_gate_tvalid;

  // SHADOW STATE
  integer i;
  always @(posedge clk) begin
    if (!rst_n) begin
      tag_next <= 3'd0;
      arrival_next <= 8'd0;
      arrival_seen <= 8'd0;
      for (i = 0; i < TAGS; i = i + 1) state[i] <= 2'd0;
    end else begin
      arrival_seen <= arrival_next;
      // A flush keeps the queued messages with the current time as deadline.
      if (flush) begin
        for (i = 0; i < TAGS; i = i + 1) begin
          if (state[i] == 2'd1 && !message[i]) state[i] <= 2'd0;
          deadline[i] <= now_reg;
          kept[i] <= 1'b1;
        end
      end
      if (cx_valid) state[cx_serial[2:0]] <= 2'd0;
      if (shown) begin
        state[out_serial[2:0]] <= 2'd2;
        out_tag <= out_serial[2:0];
      end
      if (m_gate_tvalid && m_gate_tready) state[out_serial[2:0]] <= 2'd0;
      if (push) begin
        state[tag_next] <= 2'd1;
        deadline[tag_next] <= flush ? now_reg : in_deadline;
        message[tag_next] <= in_message;
        kept[tag_next] <= 1'b0;
        arrival[tag_next] <= arrival_next;
        tag_next <= tag_next + 1'b1;
        arrival_next <= arrival_next + 1'b1;
      end
    end
  end

  // A pushed record always finds its tag free.
  always @(*) if (s_gq_valid) assume (state[tag_next] == 2'd0);

  // PROPERTIES
  // A record whose pulse is seen now left the DUT queue one clock earlier.
  wire [2:0] left_tag = cx_valid ? cx_serial[2:0] : out_serial[2:0];
  wire [TAGS-1:0] leaving = (cx_valid | shown) ? ({{(TAGS - 1) {1'b0}}, 1'b1} << left_tag) :
      {TAGS{1'b0}};
  reg past_waiting;
  reg past_flush;  // or a stale head, which leaves without a record

  wire head_stale = dut.valid_reg[0] & dut.entry_reg[0][`KD_QG_W];
  reg [TAGS-1:0] waiting;
  always @(*) begin
    for (i = 0; i < TAGS; i = i + 1) waiting[i] = (state[i] == 2'd1);
  end
  always @(posedge clk) begin
    past_free <= rst_n & (~m_gate_tvalid | m_gate_tready);
    past_waiting <= rst_n & ((waiting & ~leaving) != {TAGS{1'b0}});
    past_flush <= flush | head_stale;
  end


  always @(posedge clk) begin
    if (rst_n && started) begin
      // nothing duplicated: a record leaves the queue once, and only a queued one
      if (cx_valid) assert (state[cx_serial[2:0]] == 2'd1);
      if (shown) assert (state[out_serial[2:0]] == 2'd1);
      if (m_gate_tvalid && m_gate_tready) assert (state[out_serial[2:0]] == 2'd2 || shown);
      assert (!(cx_valid && shown));
      if (irq_deadline) assert (cx_valid);

      // presentation is reported for GATE records only
      assert (pr_valid == (shown && m_gate_tdata[`KD_G_TYPE] == `KD_GT_GATE));
      if (pr_valid) assert (pr_serial == out_serial);

      // nothing lost: a free output always takes a waiting record
      if (past_free && past_waiting && !past_flush) assert (cx_valid || shown);

      // deadline order, equal deadlines in arrival order
      if (cx_valid || shown) begin
        for (i = 0; i < TAGS; i = i + 1) begin
          if (state[i] == 2'd1 && i != left_tag && arrival[i] - arrival_seen >= 8'h80) begin
            assert ($signed(deadline[i] - deadline[left_tag]) >= 0);
            if (deadline[i] == deadline[left_tag] && !(kept[i] && kept[left_tag]))
              assert (arrival[i] - arrival[left_tag] < 8'h80);
          end
        end
      end
    end
  end

endmodule
