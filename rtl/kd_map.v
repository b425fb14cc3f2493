// Map builder of the framed build: frame buffers, message queue and the m_map stream.
`include "kd_defs.vh"

module kd_map #(
    parameter DEPTH     = `KD_MAP_DEPTH,
    parameter MSG_DEPTH = `KD_MAP_MSG_DEPTH
) (
    input wire                  clk,
    input wire                  rst_n,
    input wire [`KD_TIME_W-1:0] now,
    input wire                  flush,

    // PARAMETERS
    // Only the bank bit of the epoch and RTT_MAX and MAC_MARGIN are read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`KD_EPOCH_W-1:0] epoch,
    input wire [  `KD_GP_VW-1:0] gp_bank0,
    input wire [  `KD_GP_VW-1:0] gp_bank1,
    /* verilator lint_on UNUSEDSIGNAL */

    // FRAME CLOSE
    // The length of the frame after the closing one is not used.
    input wire close_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`KD_FT_W-1:0] close_data,
    /* verilator lint_on UNUSEDSIGNAL */

    // WINDOW PARTS AND MESSAGES
    input  wire                s_mq_valid,
    output wire                s_mq_ready,
    input  wire [`KD_MQ_W-1:0] s_mq_data,
    output wire [         1:0] frame_full,
    output wire                next_free,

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
  localparam ADDR_W = $clog2(DEPTH);
  localparam COUNT_W = $clog2(DEPTH + 1);
  localparam MSG_COUNT_W = $clog2(MSG_DEPTH + 1);
  localparam WORD_W = RW + `KD_Q_W;  // map entry and its data quanta
  localparam MSG_W = `KD_GT_W + `KD_LINK_W + `KD_LLID_W + `KD_ONU_W + `KD_SERIAL_W;
  localparam MAPS = 4;  // closed maps waiting for the stream
  localparam MAPS_W = 3;
  localparam [MAPS_W-1:0] MAPS_SPARE = MAPS - 2;  // the last two slots are kept for owners
  localparam OUT_DEPTH = 3;  // output register and two skid slots
  localparam OUT_W = 2;

  localparam [COUNT_W-1:0] FULL_COUNT = DEPTH[COUNT_W-1:0];
  localparam [MSG_COUNT_W-1:0] MSG_FULL_COUNT = MSG_DEPTH[MSG_COUNT_W-1:0];

  reg run_reg;

  // LATE MARGIN
  // The sum is registered, so a close judges its map with the bank active one clock earlier.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`KD_GP_VW-1:0] params = epoch[0] ? gp_bank1 : gp_bank0;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [16:0] margin_reg;

  always @(posedge clk) begin
    margin_reg <= {1'b0,
    `KD_GP(params, `KD_GP_RTT_MAX, 16)
    } + {1'b0,
    `KD_GP(params, `KD_GP_MAC_MARGIN, 16)
    };
  end

  // BUFFER STATE
  // Frame C is written into buffer cur_buf_reg and frame C + 1 into the other one. A busy
  // buffer holds a closed map that has not left yet, and its count is zero.
  reg cur_buf_reg;
  reg busy_reg[0:1];
  reg [COUNT_W-1:0] count_reg[0:1];

  wire busy_cur = busy_reg[cur_buf_reg];
  wire busy_next = busy_reg[~cur_buf_reg];
  wire [COUNT_W-1:0] count_cur = count_reg[cur_buf_reg];
  wire [COUNT_W-1:0] count_next = count_reg[~cur_buf_reg];

  // A frame C without a buffer of its own counts as full, so kd_tl moves its windows on.
  assign frame_full[0] = busy_cur | (count_cur == FULL_COUNT);
  assign frame_full[1] = count_next == FULL_COUNT;
  assign next_free = ~busy_next;

  // INTAKE
  wire [MSG_COUNT_W-1:0] msg_count;
  wire msg_full = msg_count == MSG_FULL_COUNT;
  wire [`KD_GT_W-1:0] in_type = s_mq_data[`KD_MQ_TYPE];
  wire in_message = (in_type == `KD_GT_REGISTER) | (in_type == `KD_GT_DEREGISTER);

  assign s_mq_ready = run_reg & (~in_message | ~msg_full);

  wire take = s_mq_valid & s_mq_ready;
  wire take_message = take & in_message;
  wire take_part = take & ~in_message & ~flush;  // parts offered in a flush clock are dropped
  wire part_buf = cur_buf_reg ^ s_mq_data[`KD_MQ_NEXT];
  /* verilator lint_off UNUSEDSIGNAL */
  wire [COUNT_W-1:0] part_count = count_reg[part_buf];  // a full buffer takes no part
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ADDR_W-1:0] part_addr = part_count[ADDR_W-1:0];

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
    part_record[`KD_M_START] = s_mq_data[`KD_MQ_START];
    part_record[`KD_M_STOP] = s_mq_data[`KD_MQ_STOP];
  end

  wire [WORD_W-1:0] part_word = {s_mq_data[`KD_MQ_GRANT], part_record};

  // MAP QUEUE
  // Closed maps wait here in close order until their header is presented.
  reg [TW-1:0] q_number_reg[0:MAPS-1];
  reg [TW-1:0] q_start_reg[0:MAPS-1];
  reg [TW-1:0] q_len_reg[0:MAPS-1];
  reg [TW-1:0] q_deadline_reg[0:MAPS-1];
  reg [COUNT_W-1:0] q_wins_reg[0:MAPS-1];
  reg [MSG_COUNT_W-1:0] q_msgs_reg[0:MAPS-1];
  reg q_owns_reg[0:MAPS-1];  // the map has a buffer with its windows
  reg q_buf_reg[0:MAPS-1];
  reg [MAPS_W-1:0] q_count_reg;
  reg [MSG_COUNT_W-1:0] claimed_reg;  // messages promised to waiting maps

  // EMITTER STATE
  reg map_active_reg;  // header presented, last record not yet left
  reg issuing_reg;  // the head map still has entries to read
  reg map_buf_reg;
  reg map_owns_reg;
  reg [COUNT_W-1:0] win_left_reg;
  reg [MSG_COUNT_W-1:0] msg_left_reg;
  reg [ADDR_W-1:0] read_addr_reg;

  reg stage_valid_reg;
  reg stage_window_reg;
  reg stage_buf_reg;
  reg stage_last_reg;
  reg [MSG_W-1:0] stage_msg_reg;

  reg [RW-1:0] out_rec_reg[0:OUT_DEPTH-1];
  reg [`KD_Q_W-1:0] out_grant_reg[0:OUT_DEPTH-1];
  reg out_last_reg[0:OUT_DEPTH-1];
  reg out_gate_reg[0:OUT_DEPTH-1];
  reg out_entry_reg[0:OUT_DEPTH-1];
  reg [OUT_W-1:0] out_count_reg;

  // CLOSE
  // A part taken in the close clock was decided before the close and belongs to the
  // numbering before it. A close in a flush clock is dropped with the flush.
  wire close = close_valid & run_reg & ~flush;
  wire close_owns = ~busy_cur;
  wire [COUNT_W-1:0] close_wins = close_owns ?
      count_cur + {{(COUNT_W - 1) {1'b0}}, take_part & ~s_mq_data[`KD_MQ_NEXT]} : {COUNT_W{1'b0}};
  wire [MSG_COUNT_W-1:0] close_msgs = msg_count + {{(MSG_COUNT_W - 1) {1'b0}}, take_message} -
      claimed_reg;
  wire [TW-1:0] close_start = close_data[`KD_FT_START];

  // HEADER AND ISSUE
  wire [COUNT_W-1:0] head_wins = q_wins_reg[0];
  wire [MSG_COUNT_W-1:0] head_msgs = q_msgs_reg[0];
  wire head_empty = (head_wins == {COUNT_W{1'b0}}) & (head_msgs == {MSG_COUNT_W{1'b0}});
  wire [TW-1:0] head_slack = now - q_deadline_reg[0];
  wire head_late = ~head_slack[TW-1] & (head_slack != {TW{1'b0}});

  // The next map starts only after the previous one has left, so its header always goes
  // straight into the output register.
  wire start_map = run_reg & ~flush & ~map_active_reg & (q_count_reg != {MAPS_W{1'b0}});
  wire out_room = ({1'b0, out_count_reg} + {2'b00, stage_valid_reg}) < OUT_DEPTH;
  wire issue_window = issuing_reg & (win_left_reg != {COUNT_W{1'b0}}) & out_room;
  wire issue_message = issuing_reg & (win_left_reg == {COUNT_W{1'b0}}) &
      (msg_left_reg != {MSG_COUNT_W{1'b0}}) & out_room;
  wire issue = issue_window | issue_message;
  wire issue_last = issue_window ?
      (win_left_reg == {{(COUNT_W - 1) {1'b0}}, 1'b1}) & (msg_left_reg == {MSG_COUNT_W{1'b0}}) :
      (msg_left_reg == {{(MSG_COUNT_W - 1) {1'b0}}, 1'b1});
  wire q_pop = start_map;
  wire issuing_after = issuing_reg & ~(issue & issue_last);
  wire [MAPS_W-1:0] q_used = q_count_reg - {{(MAPS_W - 1) {1'b0}}, q_pop};
  wire q_push = close & (close_owns ? q_used != MAPS[MAPS_W-1:0] : q_used < MAPS_SPARE);
  wire close_claim = q_push & close_owns;

  // OUTPUT HANDSHAKE
  wire out_valid = out_count_reg != {OUT_W{1'b0}};
  wire out_fire = out_valid & m_map_tready;
  wire last_fire = out_fire & out_last_reg[0];
  wire keep_buf = map_active_reg & map_owns_reg & ~last_fire;  // kept over a flush

  // FRAME BUFFERS
  wire [2*WORD_W-1:0] buf_rdata;

  genvar b;
  generate
    for (b = 0; b < 2; b = b + 1) begin : g_buf
      localparam [0:0] ID = b;
      wire write = take_part & (part_buf == ID);
      wire read = issue_window & (map_buf_reg == ID);
      wire claim = close_claim & (cur_buf_reg == ID);

      kd_ram_sp #(
          .DEPTH(DEPTH),
          .WIDTH(WORD_W)
      ) u_ram (
          .clk  (clk),
          .ce   (write | read),
          .we   (write),
          .addr (write ? part_addr : read_addr_reg),
          .wdata(part_word),
          .rdata(buf_rdata[b*WORD_W+:WORD_W])
      );

      always @(posedge clk) begin
        if (!rst_n) begin
          count_reg[b] <= {COUNT_W{1'b0}};
          busy_reg[b]  <= 1'b0;
        end else if (flush) begin
          count_reg[b] <= {COUNT_W{1'b0}};
          busy_reg[b]  <= keep_buf & (map_buf_reg == ID);
        end else begin
          if (claim) count_reg[b] <= {COUNT_W{1'b0}};
          else if (write) count_reg[b] <= count_reg[b] + 1'b1;
          if (claim) busy_reg[b] <= 1'b1;
          else if (last_fire & map_owns_reg & (map_buf_reg == ID)) busy_reg[b] <= 1'b0;
        end
      end

    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      run_reg <= 1'b0;
      cur_buf_reg <= 1'b0;
    end else begin
      run_reg <= 1'b1;
      if (flush) begin
        if (keep_buf) cur_buf_reg <= ~map_buf_reg;
      end else if (close) begin
        cur_buf_reg <= ~cur_buf_reg;
      end
    end
  end

  // MESSAGE QUEUE
  wire [MSG_W-1:0] msg_in = {
    s_mq_data[`KD_MQ_SERIAL],
    s_mq_data[`KD_MQ_ONU],
    s_mq_data[`KD_MQ_LLID],
    s_mq_data[`KD_MQ_LINK],
    in_type
  };
  wire [MSG_W-1:0] msg_head;
  /* verilator lint_off UNUSEDSIGNAL */
  wire msg_queue_full;  // read through msg_count
  wire msg_queue_empty;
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
      .full     (msg_queue_full),
      .empty    (msg_queue_empty)
  );

  // MAP QUEUE UPDATE
  // At most two waiting maps own a buffer, so a close without one is dropped while two or more
  // maps wait, and a close that owns a buffer always finds a slot. The dropped frame holds no
  // window, and its messages wait for the next map.
  genvar m;
  generate
    for (m = 0; m < MAPS; m = m + 1) begin : g_map
      localparam [MAPS_W-1:0] SLOT = m;
      localparam ABOVE = m + 1 < MAPS ? m + 1 : m;

      always @(posedge clk) begin
        if (q_push & (q_used == SLOT)) begin
          q_number_reg[m] <= close_data[`KD_FT_NUMBER];
          q_start_reg[m] <= close_start;
          q_len_reg[m] <= close_data[`KD_FT_LEN];
          q_deadline_reg[m] <= close_start - {15'd0, margin_reg};
          q_wins_reg[m] <= close_wins;
          q_msgs_reg[m] <= close_msgs;
          q_owns_reg[m] <= close_owns;
          q_buf_reg[m] <= cur_buf_reg;
        end else if (q_pop) begin
          q_number_reg[m] <= q_number_reg[ABOVE];
          q_start_reg[m] <= q_start_reg[ABOVE];
          q_len_reg[m] <= q_len_reg[ABOVE];
          q_deadline_reg[m] <= q_deadline_reg[ABOVE];
          q_wins_reg[m] <= q_wins_reg[ABOVE];
          q_msgs_reg[m] <= q_msgs_reg[ABOVE];
          q_owns_reg[m] <= q_owns_reg[ABOVE];
          q_buf_reg[m] <= q_buf_reg[ABOVE];
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      q_count_reg <= {MAPS_W{1'b0}};
      claimed_reg <= {MSG_COUNT_W{1'b0}};
    end else if (flush) begin
      q_count_reg <= {MAPS_W{1'b0}};
      claimed_reg <= issuing_after ? msg_left_reg - {{(MSG_COUNT_W - 1) {1'b0}}, issue_message} :
          {MSG_COUNT_W{1'b0}};
    end else begin
      q_count_reg <= q_used + {{(MAPS_W - 1) {1'b0}}, q_push};
      claimed_reg <= claimed_reg + (q_push ? close_msgs : {MSG_COUNT_W{1'b0}}) -
          {{(MSG_COUNT_W - 1) {1'b0}}, issue_message};
    end
  end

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
        issuing_reg <= issuing_after;
        if (issue_window) win_left_reg <= win_left_reg - 1'b1;
        if (issue_message) msg_left_reg <= msg_left_reg - 1'b1;
      end

      stage_valid_reg <= issue;
    end

    if (start_map) begin
      map_buf_reg   <= q_buf_reg[0];
      map_owns_reg  <= q_owns_reg[0];
      read_addr_reg <= {ADDR_W{1'b0}};
    end else if (issue_window) begin
      read_addr_reg <= read_addr_reg + 1'b1;
    end

    if (issue) begin
      stage_window_reg <= issue_window;
      stage_buf_reg <= map_buf_reg;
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

  wire [WORD_W-1:0] window_word = buf_rdata[stage_buf_reg*WORD_W+:WORD_W];
  wire [RW-1:0] window_record = window_word[RW-1:0];

  wire push = start_map | stage_valid_reg;
  wire [RW-1:0] push_record = start_map ? header_record :
      stage_window_reg ? window_record : message_record;
  wire [`KD_Q_W-1:0] push_grant = window_word[WORD_W-1:RW];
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
  wire [`KD_LINK_W-1:0] present_link = shift_in ? shift_record[`KD_M_LINK] : push_record[`KD_M_LINK];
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
      late_reg <= 1'b0;
      sent_reg <= 1'b0;
      map_sent_reg <= 1'b0;
    end else begin
      out_count_reg <= out_used + {{(OUT_W - 1) {1'b0}}, push};
      pr_valid_reg <= present & present_gate;
      late_reg <= start_map & head_late;
      sent_reg <= out_fire & out_entry_reg[0];
      map_sent_reg <= last_fire;
    end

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
