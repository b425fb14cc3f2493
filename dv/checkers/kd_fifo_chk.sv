// Bound checker of the flop FIFO.
module kd_fifo_chk #(
    parameter DEPTH   = 16,
    parameter COUNT_W = 5
) (
    input wire               clk,
    input wire               rst_n,
    input wire               push,
    input wire               pop,
    input wire               full,
    input wire               empty,
    input wire [COUNT_W-1:0] count
);

  // verilog_format: off
  // OVERFLOW AND UNDERFLOW
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !(push && full));

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) !(pop && empty));

  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) count <= DEPTH);

  // COUNT TRACKING
  a_count_push :
  assert property (@(posedge clk) disable iff (!rst_n)
      (push && !pop && !full) |=> count == $past(count) + 1'b1);

  a_count_pop :
  assert property (@(posedge clk) disable iff (!rst_n)
      (pop && !push && !empty) |=> count == $past(count) - 1'b1);

  a_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      (full == (count == DEPTH)) && (empty == (count == 0)));
  // verilog_format: on

endmodule

bind kd_fifo kd_fifo_chk #(
    .DEPTH  (DEPTH),
    .COUNT_W(COUNT_W)
) u_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .push (push),
    .pop  (pop),
    .full (full),
    .empty(empty),
    .count(count)
);
