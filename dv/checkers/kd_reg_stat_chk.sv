// Bound checker of the statistics registers: STAT_CMD handshake and BUSY bound.
`include "kd_defs.vh"

module kd_reg_stat_chk (
    input logic clk,
    input logic rst_n,
    input logic wr_ok,
    input logic cmd_write,
    input logic refused,
    input logic busy,
    input logic snap_valid,
    input logic snap_done
);

  logic past_valid;
  always_ff @(posedge clk) past_valid <= rst_n;

  // BUSY LENGTH
  int busy_clocks;

  always_ff @(posedge clk) begin
    if (!rst_n || !busy) busy_clocks <= 0;
    else busy_clocks <= busy_clocks + 1;
  end

  // verilog_format: off
  a_busy_bound :
  assert property (@(posedge clk) disable iff (!rst_n) busy_clocks < 16);

  // COMMAND HANDSHAKE
  // A write while BUSY is refused and starts nothing.
  a_refused_busy :
  assert property (@(posedge clk) disable iff (!rst_n) wr_ok && cmd_write |-> !busy && !refused);

  a_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      snap_valid && past_valid |-> $past(wr_ok && cmd_write && !busy) && busy);

  a_done_busy :
  assert property (@(posedge clk) disable iff (!rst_n) snap_done |-> busy && !snap_valid);

  a_busy_falls :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_valid && $past(busy) && !busy |-> $past(snap_done));
  // verilog_format: on

endmodule

bind kd_reg_stat kd_reg_stat_chk u_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .wr_ok     (wr_ok),
    .cmd_write (w_is_cmd),
    .refused   (w_refused),
    .busy      (busy_reg),
    .snap_valid(snap_valid),
    .snap_done (snap_done)
);
