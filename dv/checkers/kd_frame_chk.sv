// Bound checker of the frame timer: closes, numbering and frame order.
`include "kd_defs.vh"

module kd_frame_chk (
    input logic                clk,
    input logic                rst_n,
    input logic                restart,
    input logic                close_hold,
    input logic                ft_run,
    input logic [`KD_FT_W-1:0] ft,
    input logic                close_valid,
    input logic [`KD_FT_W-1:0] close_data
);

  localparam TW = `KD_TIME_W;

  wire [TW-1:0] number = ft[`KD_FT_NUMBER];
  wire [TW-1:0] start = ft[`KD_FT_START];
  wire [TW-1:0] len = ft[`KD_FT_LEN];
  wire [TW-1:0] next_len = ft[`KD_FT_NEXT_LEN];

  // RUN FLAG
  a_run_stays :
  assert property (@(posedge clk) disable iff (!rst_n) ft_run |=> ft_run);

  a_quiet_before_run :
  assert property (@(posedge clk) disable iff (!rst_n) !ft_run |-> ft == '0 && !close_valid);

  // CLOSES
  // The close is decided in the clock before its notice, which is where the hold counts.
  a_close_not_held :
  assert property (@(posedge clk) disable iff (!rst_n) close_valid |-> !$past(close_hold));

  a_close_data :
  assert property (@(posedge clk) disable iff (!rst_n) close_valid && !$past(
      restart
  ) |-> close_data == $past(
      ft
  ));

  a_close_advance :
  assert property (@(posedge clk) disable iff (!rst_n) close_valid && !$past(
      restart
  ) |-> number == $past(
      number
  ) + 1 && start == $past(
      start
  ) + $past(
      len
  ) && len == $past(
      next_len
  ));

  // Between closes and restarts the frames stay put, except that the first start
  // writes them from zero.
  a_frames_stable :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      ft_run
  ) && !close_valid && !$past(
      restart
  ) |-> number == $past(
      number
  ) && start == $past(
      start
  ) && len == $past(
      len
  ) && next_len == $past(
      next_len
  ));

endmodule

bind kd_frame kd_frame_chk u_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .restart    (restart),
    .close_hold (close_hold),
    .ft_run     (ft_run),
    .ft         (ft),
    .close_valid(close_valid),
    .close_data (close_data)
);
