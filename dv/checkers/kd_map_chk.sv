// Bound checker of the map builder: stream rules, map framing, buffers and queues.
`include "kd_defs.vh"

module kd_map_chk #(
    parameter DEPTH       = `KD_MAP_DEPTH,
    parameter MSG_DEPTH   = `KD_MAP_MSG_DEPTH,
    parameter COUNT_W     = $clog2(DEPTH + 1),
    parameter MSG_COUNT_W = $clog2(MSG_DEPTH + 1),
    parameter MAPS        = 4,
    parameter MAPS_W      = 3
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   run_reg,
    input logic                   flush,
    input logic                   close,
    input logic                   close_owns,
    input logic                   q_push,
    input logic                   s_mq_valid,
    input logic                   s_mq_ready,
    input logic [   `KD_MQ_W-1:0] s_mq_data,
    input logic                   take_part,
    input logic                   part_buf,
    input logic [            1:0] frame_full,
    input logic                   next_free,
    input logic                   m_map_tvalid,
    input logic                   m_map_tready,
    input logic [  `KD_REC_W-1:0] m_map_tdata,
    input logic                   m_map_tlast,
    input logic                   pr_valid,
    input logic                   irq_deadline,
    input logic [  COUNT_W-1:0]   count_reg   [2],
    input logic                   busy_reg    [2],
    input logic                   cur_buf_reg,
    input logic [MSG_COUNT_W-1:0] msg_count,
    input logic [MSG_COUNT_W-1:0] claimed_reg,
    input logic [     MAPS_W-1:0] q_count_reg
);

  localparam TW = `KD_TIME_W;

  wire [`KD_GT_W-1:0] in_type = s_mq_data[`KD_MQ_TYPE];
  wire in_message = in_type == `KD_GT_REGISTER || in_type == `KD_GT_DEREGISTER;
  wire [3:0] out_type = m_map_tdata[`KD_M_TYPE];
  wire out_header = out_type == `KD_MT_HEADER;
  wire out_window = out_type == `KD_GT_GATE || out_type == `KD_GT_DISC ||
      out_type == `KD_GT_RANGE;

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
  assert property (@(posedge clk) rst_n && !past_valid |-> !m_map_tvalid && !s_mq_ready);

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
        left <= left - 1'b1;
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

  a_message_no_times :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_map_tvalid && in_map && !out_window |->
      m_map_tdata[`KD_M_START] == 0 && m_map_tdata[`KD_M_STOP] == 0);

  // PRESENTATION AND LATENESS
  a_presented_is_gate :
  assert property (@(posedge clk) disable iff (!rst_n)
      pr_valid |-> m_map_tvalid && out_type == `KD_GT_GATE);

  a_gate_reported :
  assert property (@(posedge clk) disable iff (!rst_n) m_map_tvalid && !$past(
      m_map_tvalid && !m_map_tready
  ) && past_valid && out_type == `KD_GT_GATE |-> pr_valid);

  a_late_on_header :
  assert property (@(posedge clk) disable iff (!rst_n) irq_deadline |-> m_map_tvalid && out_header);

  // PARTS
  // kd_tl places no part in a full frame or in a frame whose buffer is still busy.
  wire [COUNT_W-1:0] part_count = count_reg[part_buf];

  a_part_room :
  assert property (@(posedge clk) disable iff (!rst_n) take_part |-> part_count < DEPTH);

  a_part_buffer_free :
  assert property (@(posedge clk) disable iff (!rst_n) take_part |-> !busy_reg[part_buf]);

  a_part_type :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_mq_valid |-> in_type >= `KD_GT_GATE && in_type <= `KD_GT_DEREGISTER);

  a_split_gate_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_mq_valid && in_type != `KD_GT_GATE |-> !s_mq_data[`KD_MQ_MORE] && !s_mq_data[`KD_MQ_CONT]);

  a_parts_always_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      run_reg && s_mq_valid && !in_message |-> s_mq_ready);

  a_mq_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_mq_valid && !s_mq_ready |=> s_mq_valid && $stable(
      s_mq_data
  ));

  // BUFFERS
  genvar b;
  generate
    for (b = 0; b < 2; b = b + 1) begin : g_buf
      a_count_range :
      assert property (@(posedge clk) disable iff (!rst_n) count_reg[b] <= DEPTH);

      a_busy_empty :
      assert property (@(posedge clk) disable iff (!rst_n) busy_reg[b] |-> count_reg[b] == 0);
    end
  endgenerate

  a_full_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_full[0] == (busy_reg[cur_buf_reg] || count_reg[cur_buf_reg] == DEPTH) &&
      frame_full[1] == (count_reg[!cur_buf_reg] == DEPTH) &&
      next_free == !busy_reg[!cur_buf_reg]);

  // A close whose frame owns a buffer is never dropped.
  a_owner_queued :
  assert property (@(posedge clk) disable iff (!rst_n) close && close_owns |-> q_push);

  // QUEUES
  a_map_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) q_count_reg <= MAPS);

  a_message_bound :
  assert property (@(posedge clk) disable iff (!rst_n) msg_count <= MSG_DEPTH);

  a_claims_held :
  assert property (@(posedge clk) disable iff (!rst_n) claimed_reg <= msg_count);

  a_message_refused_when_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      msg_count == MSG_DEPTH && in_message |-> !s_mq_ready);

  a_flush_clears :
  assert property (@(posedge clk) disable iff (!rst_n)
      flush |=> count_reg[0] == 0 && count_reg[1] == 0 && q_count_reg == 0);

endmodule

bind kd_map kd_map_chk #(
    .DEPTH      (DEPTH),
    .MSG_DEPTH  (MSG_DEPTH),
    .COUNT_W    (COUNT_W),
    .MSG_COUNT_W(MSG_COUNT_W),
    .MAPS       (MAPS),
    .MAPS_W     (MAPS_W)
) u_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .run_reg     (run_reg),
    .flush       (flush),
    .close       (close),
    .close_owns  (close_owns),
    .q_push      (q_push),
    .s_mq_valid  (s_mq_valid),
    .s_mq_ready  (s_mq_ready),
    .s_mq_data   (s_mq_data),
    .take_part   (take_part),
    .part_buf    (part_buf),
    .frame_full  (frame_full),
    .next_free   (next_free),
    .m_map_tvalid(m_map_tvalid),
    .m_map_tready(m_map_tready),
    .m_map_tdata (m_map_tdata),
    .m_map_tlast (m_map_tlast),
    .pr_valid    (pr_valid),
    .irq_deadline(irq_deadline),
    .count_reg   (count_reg),
    .busy_reg    (busy_reg),
    .cur_buf_reg (cur_buf_reg),
    .msg_count   (msg_count),
    .claimed_reg (claimed_reg),
    .q_count_reg (q_count_reg)
);
