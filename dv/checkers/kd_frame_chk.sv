// Bound checker of the frame timer: closes, numbering and the frame grid.
`include "kd_defs.vh"

module kd_frame_chk (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  restart,
    input logic                  close_hold,
    input logic                  close_ready,
    input logic [`KD_TIME_W-1:0] wr_frame,
    input logic                  ft_run,
    input logic [  `KD_FT_W-1:0] ft,
    input logic                  close_valid,
    input logic [  `KD_FT_W-1:0] close_data
);

  localparam TW = `KD_TIME_W;

  wire [TW-1:0] number = ft[`KD_FT_NUMBER];
  wire [TW-1:0] start = ft[`KD_FT_START];
  wire [TW-1:0] len = ft[`KD_FT_LEN];
  wire [TW-1:0] next_len = ft[`KD_FT_NEXT_LEN];
  wire [TW-1:0] change = ft[`KD_FT_CHANGE];
  wire close = close_valid && close_ready;
  wire [TW-1:0] change_ahead = change - number;
  wire [TW-1:0] change_past_write = change - wr_frame;
  wire [TW-1:0] write_behind = wr_frame - number;

  // RUN FLAG
  a_run_stays :
  assert property (@(posedge clk) disable iff (!rst_n) ft_run |=> ft_run);

  a_quiet_before_run :
  assert property (@(posedge clk) disable iff (!rst_n) !ft_run |-> ft == '0 && !close_valid);

  // CLOSES
  a_close_not_held :
  assert property (@(posedge clk) disable iff (!rst_n) close_valid |-> !close_hold && !restart);

  a_close_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      close_valid |-> close_data == {{(`KD_FT_W - 3 * TW) {1'b0}}, len, start, number});

  a_close_advance :
  assert property (@(posedge clk) disable iff (!rst_n) close |=> number == $past(
      number
  ) + 1 && start == $past(
      start
  ) + $past(
      len
  ));

  // GRID
  // Frames C to CHANGE - 1 are LEN long, so a change at or before C leaves one length.
  a_grid_settled :
  assert property (@(posedge clk) disable iff (!rst_n)
      ft_run && (change_ahead[TW-1] || change_ahead == '0) |-> len == next_len);

  a_still_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n) ft_run && close_hold && !restart |=> $stable(
      ft
  ) || $past(
      restart
  ));

  a_number_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      ft_run && !close && !restart |=> number == $past(
      number
  ) && start == $past(
      start
  ));

  // A new length never reaches a frame up to the write frame, unless that frame has closed.
  a_grid_after_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      ft_run && !restart && !close ##1 (change != $past(
      change
  ) || next_len != $past(
      next_len
  )) |-> $past(
      !change_past_write[TW-1] && change_past_write != '0
  ) || $past(
      write_behind[TW-1]
  ));

endmodule

bind kd_frame kd_frame_chk u_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .restart    (restart),
    .close_hold (close_hold),
    .close_ready(close_ready),
    .wr_frame   (wr_frame),
    .ft_run     (ft_run),
    .ft         (ft),
    .close_valid(close_valid),
    .close_data (close_data)
);
