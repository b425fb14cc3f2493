// Bound checker of a statistics bank: queue bound, update latency, no lost update, saturation.
`include "kd_defs.vh"

module kd_stat_bank_chk #(
    parameter NCNT   = 1,
    parameter QDEPTH = 8,
    parameter QCW    = 4
) (
    input logic clk,
    input logic rst_n,

    input logic                    upd_valid,
    input logic [  `KD_LINK_W-1:0] upd_link,
    input logic [NCNT*`KD_Q_W-1:0] upd_amount,
    input logic                    snap_valid,
    input logic                    clear_all,

    input logic [QCW-1:0] queue_count,
    input logic [QCW-1:0] push_count,
    input logic           pop,

    input logic                           add_valid,
    input logic [                    1:0] add_kind,
    input logic [         `KD_LINK_W-1:0] add_link,
    input logic [       NCNT*`KD_Q_W-1:0] add_amount,
    input logic [NCNT*`KD_STAT_CNT_W-1:0] add_old,
    input logic                           write_valid,
    input logic [NCNT*`KD_STAT_CNT_W-1:0] write_data
);

  localparam CW = `KD_STAT_CNT_W;
  localparam QW = `KD_Q_W;
  localparam [1:0] OP_UPDATE = 2'd0;

  // An update arrives one clock after the event that causes it, and the queue may hold at most
  // this many operations for every update to reach the RAM within KD_STAT_LAT clocks.
  localparam int QUEUE_LIMIT = `KD_STAT_LAT - 4;

  // verilog_format: off
  // QUEUE
  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(queue_count) <= QUEUE_LIMIT);

  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(queue_count) + int'(push_count) <= QDEPTH);

  a_snap_or_clear :
  assert property (@(posedge clk) disable iff (!rst_n) !(snap_valid && clear_all));

  // SATURATING ADD
  logic [NCNT*CW-1:0] expect_sum;

  always_comb begin
    for (int k = 0; k < NCNT; k++) begin
      logic [CW:0] total;
      total = {1'b0, add_old[k*CW+:CW]} + (CW + 1)'(add_amount[k*QW+:QW]);
      expect_sum[k*CW+:CW] = total[CW] ? {CW{1'b1}} : total[CW-1:0];
    end
  end

  a_write_update :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_valid == (add_valid && add_kind == OP_UPDATE));

  a_saturate :
  assert property (@(posedge clk) disable iff (!rst_n) write_valid |-> write_data == expect_sum);
  // verilog_format: on

  // UPDATES IN ORDER AND IN TIME
  // Every update that arrives is written once, in arrival order, with its own link and amount.
  typedef struct packed {
    logic [`KD_LINK_W-1:0] link;
    logic [NCNT*QW-1:0] amount;
    longint unsigned arrived;
  } update_t;

  update_t pending[$];
  longint unsigned clock_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending.delete();
      clock_count <= 0;
    end else begin
      clock_count <= clock_count + 1;
      if (write_valid) begin
        if (pending.size() == 0) begin
          $error("kd_stat_bank_chk: RAM write without an update");
        end else begin
          update_t head;
          head = pending.pop_front();
          if (head.link != add_link || head.amount != add_amount)
            $error("kd_stat_bank_chk: update written out of order or altered");
          if (clock_count - head.arrived > `KD_STAT_LAT - 2)
            $error(
                "kd_stat_bank_chk: update written %0d clocks after it arrived",
                clock_count - head.arrived
            );
        end
      end
      if (upd_valid) pending.push_back('{upd_link, upd_amount, clock_count});
      if (pending.size() > 0 && clock_count - pending[0].arrived > `KD_STAT_LAT)
        $error("kd_stat_bank_chk: update lost");
    end
  end

endmodule

bind kd_stat_bank kd_stat_bank_chk #(
    .NCNT  (NCNT),
    .QDEPTH(QDEPTH),
    .QCW   (QCW)
) u_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .upd_valid  (upd_valid),
    .upd_link   (upd_link),
    .upd_amount (upd_amount),
    .snap_valid (snap_valid),
    .clear_all  (clear_all),
    .queue_count(queue_count_reg),
    .push_count (push_count),
    .pop        (pop),
    .add_valid  (add_valid_reg),
    .add_kind   (add_kind_reg),
    .add_link   (add_link_reg),
    .add_amount (add_amount_reg),
    .add_old    (add_old_reg),
    .write_valid(write_valid),
    .write_data (write_data)
);
