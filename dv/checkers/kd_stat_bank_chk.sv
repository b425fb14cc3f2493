// Bound checker of a statistics bank: update latency, no lost update, saturation.
`include "kd_defs.vh"

module kd_stat_bank_chk #(
    parameter NCNT = 1
) (
    input logic clk,
    input logic rst_n,

    input logic                    upd_valid,
    input logic [  `KD_LINK_W-1:0] upd_link,
    input logic [NCNT*`KD_Q_W-1:0] upd_amount,
    input logic                    snap_valid,
    input logic                    clear_all,

    input logic                           add_upd,
    input logic [         `KD_LINK_W-1:0] add_link,
    input logic [       NCNT*`KD_Q_W-1:0] add_amount,
    input logic [NCNT*`KD_STAT_CNT_W-1:0] add_old,
    input logic                           write_valid,
    input logic [NCNT*`KD_STAT_CNT_W-1:0] write_data,
    input logic                           done_valid
);

  localparam CW = `KD_STAT_CNT_W;
  localparam QW = `KD_Q_W;

  // An update arrives one clock after the event that causes it and is in its RAM word two
  // clocks later, three in all, inside KD_STAT_LAT.
  localparam int WRITE_LAT = 2;

  // CLOCKS SINCE RESET
  // The bank drops what is in flight at reset, while $past still holds it, so the slot
  // checks wait until their history lies after reset.
  int unsigned since_reset;

  always_ff @(posedge clk) begin
    if (!rst_n) since_reset <= 0;
    else if (since_reset < WRITE_LAT) since_reset <= since_reset + 1;
  end

  // verilog_format: off
  // SLOTS
  a_write_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      since_reset >= WRITE_LAT |-> write_valid == $past(upd_valid, WRITE_LAT));

  a_done_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      since_reset >= WRITE_LAT |-> done_valid == $past(snap_valid, WRITE_LAT));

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
  assert property (@(posedge clk) disable iff (!rst_n) write_valid == add_upd);

  a_saturate :
  assert property (@(posedge clk) disable iff (!rst_n) write_valid |-> write_data == expect_sum);
  // verilog_format: on

  // UPDATES IN ORDER
  // Every update that arrives is written once, in arrival order, with its own link and amount.
  typedef struct packed {
    logic [`KD_LINK_W-1:0] link;
    logic [NCNT*QW-1:0] amount;
  } update_t;

  update_t pending[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      pending.delete();
    end else begin
      if (write_valid) begin
        if (pending.size() == 0) begin
          $error("kd_stat_bank_chk: RAM write without an update");
        end else begin
          automatic update_t head = pending.pop_front();
          if (head.link != add_link || head.amount != add_amount)
            $error("kd_stat_bank_chk: update written out of order or altered");
        end
      end
      if (upd_valid) pending.push_back('{upd_link, upd_amount});
      if (pending.size() > WRITE_LAT) $error("kd_stat_bank_chk: update lost");
    end
  end

endmodule

bind kd_stat_bank kd_stat_bank_chk #(
    .NCNT(NCNT)
) u_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .upd_valid  (upd_valid),
    .upd_link   (upd_link),
    .upd_amount (upd_amount),
    .snap_valid (snap_valid),
    .clear_all  (clear_all),
    .add_upd    (add_upd_reg),
    .add_link   (add_upd_link_reg),
    .add_amount (add_amount_reg),
    .add_old    (add_old_reg),
    .write_valid(write_valid),
    .write_data (write_data),
    .done_valid (done_valid)
);
