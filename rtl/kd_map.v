// Map builder of the framed build: window store, message queue and the m_map stream.
`include "kd_defs.vh"

module kd_map #(
    parameter STORE     = `KD_MAP_STORE,
    parameter MSG_DEPTH = `KD_MAP_MSG_DEPTH,
    parameter CLOSE_Q   = `KD_MAP_CLOSE_Q
) (
    input wire                  clk,
    input wire                  rst_n,
    input wire [`KD_TIME_W-1:0] now,
    input wire                  flush,

    // PARAMETERS
    // Only the bank bit of the epoch and RTT_MAX and MAC_MARGIN are read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`KD_EPOCH_W-1:0] epoch,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [  `KD_GP_VW-1:0] gp_bank0,
    input wire [  `KD_GP_VW-1:0] gp_bank1,

    // FRAME CLOSE
    // Only the number, start and length of the closing frame are read.
    input wire close_valid,
    output wire close_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`KD_FT_W-1:0] close_data,
    /* verilator lint_on UNUSEDSIGNAL */

    // WINDOW PARTS AND MESSAGES
    input  wire                s_mq_valid,
    output wire                s_mq_ready,
    input  wire [`KD_MQ_W-1:0] s_mq_data,
    output wire                msg_room,

    // MAP STREAM
    output wire                 m_map_tvalid,
    input  wire                 m_map_tready,
    output wire [`KD_REC_W-1:0] m_map_tdata,
    output wire                 m_map_tlast,

    // PRESENTED ENTRIES AND STATUS
    output wire                pr_valid,
    output wire [`KD_PR_W-1:0] pr_data,
    output wire                irq_deadline,
    output wire [`KD_NCNT-1:0] cnt_inc
);

  localparam TW = `KD_TIME_W;
  localparam RW = `KD_REC_W;
  localparam ADDR_W = $clog2(STORE);
  localparam COUNT_W = $clog2(STORE + 1);
  localparam MSG_COUNT_W = $clog2(MSG_DEPTH + 1);
  localparam Q_W = $clog2(CLOSE_Q + 1);
  localparam WORD_W = RW + `KD_Q_W;  // map entry and its data quanta
  localparam RUN_W = TW + COUNT_W;  // frame number and part count
  localparam MSG_W = `KD_GT_W + `KD_LINK_W + `KD_LLID_W + `KD_ONU_W + `KD_SERIAL_W;
  localparam OUT_DEPTH = 3;  // output register and two skid slots
  localparam OUT_W = 2;

  localparam [COUNT_W-1:0] STORE_FULL = STORE[COUNT_W-1:0];
  localparam [Q_W-1:0] Q_FULL = CLOSE_Q[Q_W-1:0];
  localparam [COUNT_W-1:0] ONE = {{(COUNT_W - 1) {1'b0}}, 1'b1};

  reg run_reg;

  // LATE MARGIN
  // Only RTT_MAX and MAC_MARGIN are read from the bank.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`KD_GP_VW-1:0] params = epoch[0] ? gp_bank1 : gp_bank0;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [15:0] rtt_max = `KD_GP(params, `KD_GP_RTT_MAX, 16);
  wire [15:0] mac_margin = `KD_GP(params, `KD_GP_MAC_MARGIN, 16);
  wire [16:0] margin = {1'b0, rtt_max} + {1'b0, mac_margin};

  // STORE STATE
  // Parts sit in one circular store in arrival order. The windows of closed maps are at its
  // head, in close order, and the parts of open frames follow them.
  reg [ADDR_W-1:0] store_wr_reg;
  reg [ADDR_W-1:0] store_rd_reg;
  reg [COUNT_W-1:0] store_count_reg;

  // RUNS
  // A run counts the consecutive parts of one frame. The run being written is held in the
  // tail registers, older runs wait in the run RAM and the oldest is read ahead into the head.
  reg tail_valid_reg;
  reg [TW-1:0] tail_frame_reg;
  reg [COUNT_W-1:0] tail_count_reg;
  reg [ADDR_W-1:0] run_wr_reg;
  reg [ADDR_W-1:0] run_rd_reg;
  reg [COUNT_W-1:0] run_count_reg;  // runs in the RAM not yet read
  reg run_pending_reg;  // head read in flight
  reg head_valid_reg;
  reg [TW-1:0] head_frame_reg;
  reg [COUNT_W-1:0] head_count_reg;

  // MAP QUEUE
  reg [TW-1:0] q_number_reg[0:CLOSE_Q-1];
  reg [TW-1:0] q_start_reg[0:CLOSE_Q-1];
  reg [TW-1:0] q_len_reg[0:CLOSE_Q-1];
  reg [16:0] q_margin_reg[0:CLOSE_Q-1];  // RTT_MAX + MAC_MARGIN at the close
  reg [COUNT_W-1:0] q_wins_reg[0:CLOSE_Q-1];
  reg [Q_W-1:0] q_count_reg;

  // EMITTER STATE
  reg map_active_reg;  // header presented, last record not yet left
  reg header_shown_reg;  // first clock of the header on m_map
  reg [TW-1:0] map_deadline_reg;
  reg issuing_reg;  // the active map still has entries to read
  reg [COUNT_W-1:0] win_left_reg;
  reg [MSG_COUNT_W-1:0] msg_left_reg;

  reg stage_valid_reg;
  reg stage_window_reg;
  reg stage_last_reg;
  reg [MSG_W-1:0] stage_msg_reg;

  reg [RW-1:0] out_rec_reg[0:OUT_DEPTH-1];
  reg [`KD_Q_W-1:0] out_grant_reg[0:OUT_DEPTH-1];
  reg out_last_reg[0:OUT_DEPTH-1];
  reg out_gate_reg[0:OUT_DEPTH-1];
  reg out_entry_reg[0:OUT_DEPTH-1];
  reg [OUT_W-1:0] out_count_reg;

  // INTAKE
  wire [MSG_COUNT_W-1:0] msg_count;
  wire msg_full;
  wire [`KD_GT_W-1:0] in_type = s_mq_data[`KD_MQ_TYPE];
  wire in_message = (in_type == `KD_GT_REGISTER) | (in_type == `KD_GT_DEREGISTER);
  wire store_full = store_count_reg == STORE_FULL;

  assign s_mq_ready = run_reg & (in_message ? ~msg_full : ~store_full);
  assign msg_room   = run_reg & ~msg_full;

  wire take = s_mq_valid & s_mq_ready;
  wire take_message = take & in_message;
  wire take_part = take & ~in_message & ~flush;  // parts offered in a flush clock are dropped
  wire [TW-1:0] part_frame = s_mq_data[`KD_MQ_FRAME];

  reg [RW-1:0] part_record;
  always @(*) begin
    part_record = {RW{1'b0}};
    part_record[`KD_M_TYPE] = in_type;
    part_record[`KD_M_BUNDLE] = s_mq_data[`KD_MQ_BUNDLE] & (in_type == `KD_GT_GATE);
    part_record[`KD_M_MORE] = s_mq_data[`KD_MQ_MORE];
    part_record[`KD_M_CONT] = s_mq_data[`KD_MQ_CONT];
    part_record[`KD_M_LINK] = s_mq_data[`KD_MQ_LINK];
    part_record[`KD_M_LLID] = s_mq_data[`KD_MQ_LLID];
    part_record[`KD_M_ONU] = s_mq_data[`KD_MQ_ONU];
    part_record[`KD_M_SERIAL] = s_mq_data[`KD_MQ_SERIAL];
    part_record[`KD_M_RTT] = s_mq_data[`KD_MQ_RTT];
    part_record[`KD_M_START] = s_mq_data[`KD_MQ_START];
    part_record[`KD_M_STOP] = s_mq_data[`KD_MQ_STOP];
  end

  wire [WORD_W-1:0] part_word = {s_mq_data[`KD_MQ_GRANT], part_record};

  // RUN UPDATE
  wire new_run = ~tail_valid_reg | (part_frame != tail_frame_reg);
  wire run_push = take_part & new_run & tail_valid_reg;
  wire run_empty = run_count_reg == {COUNT_W{1'b0}};
  wire run_read = ~flush & ~head_valid_reg & ~run_pending_reg & ~run_empty;
  wire [RUN_W-1:0] run_rdata;

  // CLOSE
  // The closing frame's windows are the oldest run when its number matches, and none
  // otherwise. The tail is the oldest run only when nothing older waits in the RAM.
  // No part arrives in a close clock, because kd_tl holds the close (close_hold) while it
  // hands parts over, so the count taken by a close is final.
  wire front_ready = head_valid_reg | (run_empty & ~run_pending_reg);
  wire front_valid = head_valid_reg | tail_valid_reg;
  wire [TW-1:0] front_frame = head_valid_reg ? head_frame_reg : tail_frame_reg;
  wire [COUNT_W-1:0] front_count = head_valid_reg ? head_count_reg : tail_count_reg;

  assign close_ready = run_reg & (q_count_reg != Q_FULL) & front_ready;

  wire close = close_valid & close_ready & ~flush;  // a close in a flush clock is dropped
  wire [TW-1:0] close_number = close_data[`KD_FT_NUMBER];
  wire [TW-1:0] close_start = close_data[`KD_FT_START];
  wire close_match = front_valid & (front_frame == close_number);
  wire close_head = close & close_match & head_valid_reg;
  wire close_tail = close & close_match & ~head_valid_reg;
  wire [COUNT_W-1:0] close_wins = close_match ? front_count : {COUNT_W{1'b0}};

  // HEADER AND ISSUE
  // The next map starts only after the previous one has left, so its header always goes
  // straight into the output register.
  wire [COUNT_W-1:0] head_wins = q_wins_reg[0];
  wire [MSG_COUNT_W-1:0] head_msgs = msg_count + {{(MSG_COUNT_W - 1) {1'b0}}, take_message};
  wire head_empty = (head_wins == {COUNT_W{1'b0}}) & (head_msgs == {MSG_COUNT_W{1'b0}});

  wire start_map = run_reg & ~flush & ~map_active_reg & (q_count_reg != {Q_W{1'b0}});
  wire out_room = ({1'b0, out_count_reg} + {2'b00, stage_valid_reg}) < OUT_DEPTH;
  wire issue_window = issuing_reg & (win_left_reg != {COUNT_W{1'b0}}) & out_room;
  wire issue_message = issuing_reg & (win_left_reg == {COUNT_W{1'b0}}) &
      (msg_left_reg != {MSG_COUNT_W{1'b0}}) & out_room;
  wire issue = issue_window | issue_message;
  wire issue_last = issue_window ?
      (win_left_reg == ONE) & (msg_left_reg == {MSG_COUNT_W{1'b0}}) :
      (msg_left_reg == {{(MSG_COUNT_W - 1) {1'b0}}, 1'b1});
  wire issuing_after = issuing_reg & ~(issue & issue_last);
  wire [COUNT_W-1:0] win_left_after = win_left_reg - {{(COUNT_W - 1) {1'b0}}, issue_window};
  wire [Q_W-1:0] q_used = q_count_reg - {{(Q_W - 1) {1'b0}}, start_map};

  // OUTPUT HANDSHAKE
  wire out_valid = out_count_reg != {OUT_W{1'b0}};
  wire out_fire = out_valid & m_map_tready;
  wire last_fire = out_fire & out_last_reg[0];

  // STORE
  // A time load keeps only the unread windows of the map in progress, which lie at the head.
  wire [ADDR_W-1:0] store_rd_after = store_rd_reg + {{(ADDR_W - 1) {1'b0}}, issue_window};
  wire [WORD_W-1:0] store_rdata;

  kd_ram_1r1w #(
      .DEPTH(STORE),
      .WIDTH(WORD_W)
  ) u_store (
      .clk  (clk),
      .we   (take_part),
      .waddr(store_wr_reg),
      .wdata(part_word),
      .re   (issue_window),
      .raddr(store_rd_reg),
      .rdata(store_rdata)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      store_wr_reg <= {ADDR_W{1'b0}};
      store_rd_reg <= {ADDR_W{1'b0}};
      store_count_reg <= {COUNT_W{1'b0}};
    end else if (flush) begin
      store_rd_reg <= store_rd_after;
      store_wr_reg <= store_rd_after + win_left_after[ADDR_W-1:0];
      store_count_reg <= win_left_after;
    end else begin
      if (take_part) store_wr_reg <= store_wr_reg + 1'b1;
      store_rd_reg <= store_rd_after;
      store_count_reg <= store_count_reg + {{(COUNT_W - 1) {1'b0}}, take_part} -
          {{(COUNT_W - 1) {1'b0}}, issue_window};
    end
  end

  // RUN RAM
  kd_ram_1r1w #(
      .DEPTH(STORE),
      .WIDTH(RUN_W)
  ) u_runs (
      .clk  (clk),
      .we   (run_push),
      .waddr(run_wr_reg),
      .wdata({tail_count_reg, tail_frame_reg}),
      .re   (run_read),
      .raddr(run_rd_reg),
      .rdata(run_rdata)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      tail_valid_reg <= 1'b0;
      run_wr_reg <= {ADDR_W{1'b0}};
      run_rd_reg <= {ADDR_W{1'b0}};
      run_count_reg <= {COUNT_W{1'b0}};
      run_pending_reg <= 1'b0;
      head_valid_reg <= 1'b0;
    end else if (flush) begin
      tail_valid_reg <= 1'b0;
      run_rd_reg <= run_wr_reg;
      run_count_reg <= {COUNT_W{1'b0}};
      run_pending_reg <= 1'b0;
      head_valid_reg <= 1'b0;
    end else begin
      if (take_part) tail_valid_reg <= 1'b1;
      else if (close_tail) tail_valid_reg <= 1'b0;

      if (run_push) run_wr_reg <= run_wr_reg + 1'b1;
      if (run_read) run_rd_reg <= run_rd_reg + 1'b1;
      run_count_reg <= run_count_reg + {{(COUNT_W - 1) {1'b0}}, run_push} -
          {{(COUNT_W - 1) {1'b0}}, run_read};
      run_pending_reg <= run_read;

      if (run_pending_reg) head_valid_reg <= 1'b1;
      else if (close_head) head_valid_reg <= 1'b0;
    end

    if (take_part) begin
      tail_frame_reg <= part_frame;
      tail_count_reg <= new_run ? ONE : tail_count_reg + 1'b1;
    end

    if (run_pending_reg) begin
      {head_count_reg, head_frame_reg} <= run_rdata;
    end
  end

  // MAP QUEUE UPDATE
  genvar m;
  generate
    for (m = 0; m < CLOSE_Q; m = m + 1) begin : g_map
      localparam [Q_W-1:0] SLOT = m;
      localparam ABOVE = m + 1 < CLOSE_Q ? m + 1 : m;

      always @(posedge clk) begin
        if (close & (q_used == SLOT)) begin
          q_number_reg[m] <= close_number;
          q_start_reg[m] <= close_start;
          q_len_reg[m] <= close_data[`KD_FT_LEN];
          q_margin_reg[m] <= margin;
          q_wins_reg[m] <= close_wins;
        end else if (start_map) begin
          q_number_reg[m] <= q_number_reg[ABOVE];
          q_start_reg[m] <= q_start_reg[ABOVE];
          q_len_reg[m] <= q_len_reg[ABOVE];
          q_margin_reg[m] <= q_margin_reg[ABOVE];
          q_wins_reg[m] <= q_wins_reg[ABOVE];
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      run_reg <= 1'b0;
      q_count_reg <= {Q_W{1'b0}};
    end else begin
      run_reg <= 1'b1;
      if (flush) q_count_reg <= {Q_W{1'b0}};
      else q_count_reg <= q_used + {{(Q_W - 1) {1'b0}}, close};
    end
  end

  // MESSAGE QUEUE
  // A map takes every message that arrived before its header is presented, including one
  // taken in the clock the map starts.
  wire [MSG_W-1:0] msg_in = {
    s_mq_data[`KD_MQ_SERIAL],
    s_mq_data[`KD_MQ_ONU],
    s_mq_data[`KD_MQ_LLID],
    s_mq_data[`KD_MQ_LINK],
    in_type
  };
  wire [MSG_W-1:0] msg_head;
  /* verilator lint_off UNUSEDSIGNAL */
  wire msg_empty;  // read through msg_count
  /* verilator lint_on UNUSEDSIGNAL */

  kd_fifo #(
      .DEPTH(MSG_DEPTH),
      .WIDTH(MSG_W)
  ) u_msg (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (take_message),
      .push_data(msg_in),
      .pop      (issue_message),
      .head_data(msg_head),
      .count    (msg_count),
      .full     (msg_full),
      .empty    (msg_empty)
  );

  // ISSUE
  always @(posedge clk) begin
    if (!rst_n) begin
      map_active_reg <= 1'b0;
      issuing_reg <= 1'b0;
      win_left_reg <= {COUNT_W{1'b0}};
      msg_left_reg <= {MSG_COUNT_W{1'b0}};
      stage_valid_reg <= 1'b0;
    end else begin
      if (start_map) map_active_reg <= 1'b1;
      else if (last_fire) map_active_reg <= 1'b0;

      if (start_map) begin
        issuing_reg  <= ~head_empty;
        win_left_reg <= head_wins;
        msg_left_reg <= head_msgs;
      end else begin
        issuing_reg  <= issuing_after;
        win_left_reg <= win_left_after;
        if (issue_message) msg_left_reg <= msg_left_reg - 1'b1;
      end

      stage_valid_reg <= issue;
    end

    if (issue) begin
      stage_window_reg <= issue_window;
      stage_last_reg <= issue_last;
      stage_msg_reg <= msg_head;
    end
  end

  // RECORDS
  reg [RW-1:0] header_record;
  always @(*) begin
    header_record = {RW{1'b0}};
    header_record[`KD_M_TYPE] = `KD_MT_HEADER;
    header_record[`KD_M_COUNT] = {{(16 - COUNT_W) {1'b0}}, head_wins} +
        {{(16 - MSG_COUNT_W) {1'b0}}, head_msgs};
    header_record[`KD_M_FRAME] = q_number_reg[0];
    header_record[`KD_M_FSTART] = q_start_reg[0];
    header_record[`KD_M_FLEN] = q_len_reg[0];
  end

  reg [RW-1:0] message_record;
  always @(*) begin
    message_record = {RW{1'b0}};
    {message_record[`KD_M_SERIAL], message_record[`KD_M_ONU], message_record[`KD_M_LLID],
     message_record[`KD_M_LINK], message_record[`KD_M_TYPE]} = stage_msg_reg;
  end

  wire [RW-1:0] window_record = store_rdata[RW-1:0];

  wire push = start_map | stage_valid_reg;
  wire [RW-1:0] push_record = start_map ? header_record :
      stage_window_reg ? window_record : message_record;
  wire [`KD_Q_W-1:0] push_grant = store_rdata[WORD_W-1:RW];
  wire push_last = start_map ? head_empty : stage_last_reg;
  wire push_gate = ~start_map & stage_window_reg & (window_record[`KD_M_TYPE] == `KD_GT_GATE);
  wire push_entry = ~start_map;

  // OUTPUT QUEUE
  // Slot 0 is the presented record. A record is presented when it enters slot 0, either
  // from the skid slot behind it or straight from the issue stage.
  wire [OUT_W-1:0] out_used = out_count_reg - {{(OUT_W - 1) {1'b0}}, out_fire};
  wire shift_in = out_fire & (out_count_reg >= 2'd2);
  wire present = shift_in | (push & (out_used == {OUT_W{1'b0}}));
  wire present_gate = shift_in ? out_gate_reg[1] : push_gate;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [RW-1:0] shift_record = out_rec_reg[1];  // link and serial only
  /* verilator lint_on UNUSEDSIGNAL */
  wire [`KD_LINK_W-1:0] present_link = shift_in ? shift_record[`KD_M_LINK] :
      push_record[`KD_M_LINK];
  wire [`KD_SERIAL_W-1:0] present_serial = shift_in ? shift_record[`KD_M_SERIAL] :
      push_record[`KD_M_SERIAL];
  wire [`KD_Q_W-1:0] present_grant = shift_in ? out_grant_reg[1] : push_grant;

  genvar k;
  generate
    for (k = 0; k < OUT_DEPTH; k = k + 1) begin : g_out
      localparam [OUT_W-1:0] SLOT = k;
      localparam ABOVE = k + 1 < OUT_DEPTH ? k + 1 : k;

      always @(posedge clk) begin
        if (push & (out_used == SLOT)) begin
          out_rec_reg[k]   <= push_record;
          out_grant_reg[k] <= push_grant;
          out_last_reg[k]  <= push_last;
          out_gate_reg[k]  <= push_gate;
          out_entry_reg[k] <= push_entry;
        end else if (out_fire) begin
          out_rec_reg[k]   <= out_rec_reg[ABOVE];
          out_grant_reg[k] <= out_grant_reg[ABOVE];
          out_last_reg[k]  <= out_last_reg[ABOVE];
          out_gate_reg[k]  <= out_gate_reg[ABOVE];
          out_entry_reg[k] <= out_entry_reg[ABOVE];
        end
      end
    end
  endgenerate

  // LATENESS
  // Judged in the first clock in which the header is presented, so the pulse comes a clock later.
  wire [TW-1:0] map_slack = now - map_deadline_reg;
  wire map_late = ~map_slack[TW-1] & (map_slack != {TW{1'b0}});

  // STATUS
  reg pr_valid_reg;
  reg [`KD_PR_W-1:0] pr_reg;
  reg late_reg;
  reg sent_reg;
  reg map_sent_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_count_reg <= {OUT_W{1'b0}};
      pr_valid_reg <= 1'b0;
      header_shown_reg <= 1'b0;
      late_reg <= 1'b0;
      sent_reg <= 1'b0;
      map_sent_reg <= 1'b0;
    end else begin
      out_count_reg <= out_used + {{(OUT_W - 1) {1'b0}}, push};
      pr_valid_reg <= present & present_gate;
      header_shown_reg <= start_map;
      late_reg <= header_shown_reg & map_late;
      sent_reg <= out_fire & out_entry_reg[0];
      map_sent_reg <= last_fire;
    end

    if (start_map) map_deadline_reg <= q_start_reg[0] - {15'd0, q_margin_reg[0]};

    if (present) begin
      pr_reg[`KD_PR_LINK]   <= present_link;
      pr_reg[`KD_PR_SERIAL] <= present_serial;
      pr_reg[`KD_PR_GRANT]  <= present_grant;
    end
  end

  // The output is gated with rst_n so that it drops in the first clock of a reset.
  assign m_map_tvalid = rst_n & out_valid;
  assign m_map_tdata = out_rec_reg[0];
  assign m_map_tlast = out_last_reg[0];
  assign pr_valid = pr_valid_reg;
  assign pr_data = pr_reg;
  assign irq_deadline = late_reg;

  reg [`KD_NCNT-1:0] cnt_inc_w;
  always @(*) begin
    cnt_inc_w = {`KD_NCNT{1'b0}};
    cnt_inc_w[`KD_C_GATE_SENT] = sent_reg;
    cnt_inc_w[`KD_C_MAP_SENT] = map_sent_reg;
    cnt_inc_w[`KD_C_MAP_LATE] = late_reg;
  end
  assign cnt_inc = cnt_inc_w;

endmodule
