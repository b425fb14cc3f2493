// Bound checker of the map builder: stream rules, map framing, store, runs and queues.
`include "kd_defs.vh"

module kd_map_chk #(
    parameter STORE       = `KD_MAP_STORE,
    parameter MSG_DEPTH   = `KD_MAP_MSG_DEPTH,
    parameter CLOSE_Q     = `KD_MAP_CLOSE_Q,
    parameter COUNT_W     = $clog2(STORE + 1),
    parameter MSG_COUNT_W = $clog2(MSG_DEPTH + 1),
    parameter Q_W         = $clog2(CLOSE_Q + 1)
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   run_reg,
    input logic                   flush,
    input logic                   close_valid,
    input logic                   close_ready,
    input logic                   close,
    input logic [ `KD_TIME_W-1:0] close_number,
    input logic                   front_valid,
    input logic [ `KD_TIME_W-1:0] front_frame,
    input logic                   s_mq_valid,
    input logic                   s_mq_ready,
    input logic [   `KD_MQ_W-1:0] s_mq_data,
    input logic                   msg_room,
    input logic                   take_part,
    input logic                   m_map_tvalid,
    input logic                   m_map_tready,
    input logic [  `KD_REC_W-1:0] m_map_tdata,
    input logic                   m_map_tlast,
    input logic                   pr_valid,
    input logic                   irq_deadline,
    input logic [    COUNT_W-1:0] store_count_reg,
    input logic [    COUNT_W-1:0] run_count_reg,
    input logic                   tail_valid_reg,
    input logic [    COUNT_W-1:0] tail_count_reg,
    input logic [MSG_COUNT_W-1:0] msg_count,
    input logic [        Q_W-1:0] q_count_reg
);

  localparam TW = `KD_TIME_W;

  wire [`KD_GT_W-1:0] in_type = s_mq_data[`KD_MQ_TYPE];
  wire in_message = in_type == `KD_GT_REGISTER || in_type == `KD_GT_DEREGISTER;
  wire [3:0] out_type = m_map_tdata[`KD_M_TYPE];
  wire out_header = out_type == `KD_MT_HEADER;
  wire out_window = out_type == `KD_GT_GATE || out_type == `KD_GT_DISC || out_type == `KD_GT_RANGE;

  logic past_valid;
  always_ff @(posedge clk) past_valid <= rst_n;

  // STREAM RULES
  a_map_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_map_tvalid && !m_map_tready |=> m_map_tvalid && $stable(
      m_map_tdata
  ) && $stable(
      m_map_tlast
  ));

  a_map_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !m_map_tvalid);

  a_map_quiet_after_reset :
  assert property (@(posedge clk)
      rst_n && !past_valid |-> !m_map_tvalid && !s_mq_ready && !close_ready && !msg_room);

  // MAP FRAMING
  // Every map is a header and exactly the number of entries it announces, with tlast on the
  // last record, window entries in start order first and messages after them.
  logic [15:0] left;
  logic in_map;
  logic seen_message;
  logic seen_window;
  logic [TW-1:0] last_start;
  wire [TW-1:0] start_step = m_map_tdata[`KD_M_START] - last_start;
  wire out_fire = m_map_tvalid && m_map_tready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_map <= 1'b0;
      left <= '0;
      seen_message <= 1'b0;
      seen_window <= 1'b0;
    end else if (out_fire) begin
      if (!in_map) begin
        left <= m_map_tdata[`KD_M_COUNT];
        in_map <= m_map_tdata[`KD_M_COUNT] != 0;
        seen_message <= 1'b0;
        seen_window <= 1'b0;
      end else begin
        left   <= left - 1'b1;
        in_map <= left != 1;
        if (out_window) begin
          seen_window <= 1'b1;
          last_start  <= m_map_tdata[`KD_M_START];
        end else begin
          seen_message <= 1'b1;
        end
      end
    end
  end

  a_map_starts_with_header :
  assert property (@(posedge clk) disable iff (!rst_n) m_map_tvalid && !in_map |-> out_header);

  a_header_alone :
  assert property (@(posedge clk) disable iff (!rst_n) m_map_tvalid && in_map |-> !out_header);

  a_header_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_map_tvalid && out_header |-> m_map_tdata[`KD_M_COUNT] <= `KD_MAP_DEPTH + MSG_DEPTH);

  a_entry_type :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_map_tvalid && in_map |-> out_type >= `KD_GT_GATE && out_type <= `KD_GT_DEREGISTER);

  a_last_of_header :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_map_tvalid && !in_map |-> m_map_tlast == (m_map_tdata[`KD_M_COUNT] == 0));

  a_last_of_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_map_tvalid && in_map |-> m_map_tlast == (left == 1));

  a_windows_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_map_tvalid && in_map && seen_message |-> !out_window);

  a_start_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_map_tvalid && in_map && out_window && seen_window |-> !start_step[TW-1]);

  a_message_no_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_map_tvalid && in_map && !out_window |->
      m_map_tdata[`KD_M_START] == 0 && m_map_tdata[`KD_M_STOP] == 0 &&
      m_map_tdata[`KD_M_RTT] == 0);

  // PRESENTATION AND LATENESS
  a_presented_is_gate :
  assert property (@(posedge clk) disable iff (!rst_n)
      pr_valid |-> m_map_tvalid && out_type == `KD_GT_GATE);

  a_gate_reported :
  assert property (@(posedge clk) disable iff (!rst_n) m_map_tvalid && !$past(
      m_map_tvalid && !m_map_tready
  ) && past_valid && out_type == `KD_GT_GATE |-> pr_valid);

  // The late pulse follows the first clock of the header.
  a_late_after_header :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid && irq_deadline |-> $past(
      m_map_tvalid && out_header
  ));

  // PARTS
  // Parts come in frame order, at most KD_MAP_DEPTH to a frame, and never in a close clock.
  logic [TW-1:0] last_frame;
  logic last_frame_valid;
  wire [TW-1:0] frame_step = s_mq_data[`KD_MQ_FRAME] - last_frame;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) last_frame_valid <= 1'b0;
    else if (take_part) begin
      last_frame_valid <= 1'b1;
      last_frame <= s_mq_data[`KD_MQ_FRAME];
    end
  end

  a_part_frame_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      take_part && last_frame_valid |-> !frame_step[TW-1]);

  a_frame_parts :
  assert property (@(posedge clk) disable iff (!rst_n)
      tail_valid_reg |-> tail_count_reg <= `KD_MAP_DEPTH);

  a_no_part_at_close :
  assert property (@(posedge clk) disable iff (!rst_n) !(close && take_part));

  a_part_type :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_mq_valid |-> in_type >= `KD_GT_GATE && in_type <= `KD_GT_DEREGISTER);

  a_split_gate_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_mq_valid && in_type != `KD_GT_GATE |-> !s_mq_data[`KD_MQ_MORE] && !s_mq_data[`KD_MQ_CONT]);

  a_part_taken_with_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      run_reg && s_mq_valid && !in_message && store_count_reg < STORE |-> s_mq_ready);

  a_message_with_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      run_reg && s_mq_valid && in_message |-> msg_room && s_mq_ready);

  // A time load withdraws the part on offer.
  a_mq_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_mq_valid && !s_mq_ready && !flush |=> s_mq_valid && $stable(
      s_mq_data
  ));

  // CLOSES
  // A close never leaves parts of an earlier frame behind in the store.
  wire [TW-1:0] front_step = front_frame - close_number;

  a_close_order :
  assert property (@(posedge clk) disable iff (!rst_n) close && front_valid |-> !front_step[TW-1]);

  a_close_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      close_valid && !close_ready && !flush |=> close_valid && $stable(
      close_number
  ));

  a_close_queue_full :
  assert property (@(posedge clk) disable iff (!rst_n) q_count_reg == CLOSE_Q |-> !close_ready);

  // BOUNDS
  a_store_bound :
  assert property (@(posedge clk) disable iff (!rst_n) store_count_reg <= STORE);

  a_run_bound :
  assert property (@(posedge clk) disable iff (!rst_n) run_count_reg <= STORE);

  a_map_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) q_count_reg <= CLOSE_Q);

  a_message_bound :
  assert property (@(posedge clk) disable iff (!rst_n) msg_count <= MSG_DEPTH);

  a_message_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      run_reg |-> msg_room == (msg_count < MSG_DEPTH));

  a_flush_clears :
  assert property (@(posedge clk) disable iff (!rst_n)
      flush |=> q_count_reg == 0 && run_count_reg == 0 && !tail_valid_reg);

endmodule

bind kd_map kd_map_chk #(
    .STORE      (STORE),
    .MSG_DEPTH  (MSG_DEPTH),
    .CLOSE_Q    (CLOSE_Q),
    .COUNT_W    (COUNT_W),
    .MSG_COUNT_W(MSG_COUNT_W),
    .Q_W        (Q_W)
) u_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .run_reg        (run_reg),
    .flush          (flush),
    .close_valid    (close_valid),
    .close_ready    (close_ready),
    .close          (close),
    .close_number   (close_number),
    .front_valid    (front_valid),
    .front_frame    (front_frame),
    .s_mq_valid     (s_mq_valid),
    .s_mq_ready     (s_mq_ready),
    .s_mq_data      (s_mq_data),
    .msg_room       (msg_room),
    .take_part      (take_part),
    .m_map_tvalid   (m_map_tvalid),
    .m_map_tready   (m_map_tready),
    .m_map_tdata    (m_map_tdata),
    .m_map_tlast    (m_map_tlast),
    .pr_valid       (pr_valid),
    .irq_deadline   (irq_deadline),
    .store_count_reg(store_count_reg),
    .run_count_reg  (run_count_reg),
    .tail_valid_reg (tail_valid_reg),
    .tail_count_reg (tail_count_reg),
    .msg_count      (msg_count),
    .q_count_reg    (q_count_reg)
);
