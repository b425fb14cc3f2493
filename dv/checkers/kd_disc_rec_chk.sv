`include "kd_defs.vh"

module kd_disc_rec_chk (
    input wire clk,
    input wire rst_n,

    input wire       drop_window,
    input wire       drop_malf,
    input wire [2:0] owed_window_reg,
    input wire [2:0] owed_malf_reg,

    input wire [         1:0] cnt_shared,
    input wire [`KD_NCNT-1:0] cnt_inc
);

  // OWED DROPS
  a_window_owed_room :
  assert property (@(posedge clk) disable iff (!rst_n) drop_window |-> owed_window_reg != 3'd7);
  a_malf_owed_room :
  assert property (@(posedge clk) disable iff (!rst_n) drop_malf |-> owed_malf_reg != 3'd7);

  // The intake's own strobe and this one never meet, or the ORed count loses one
  a_window_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(cnt_shared[1] && cnt_inc[`KD_C_DROP_WINDOW]));
  a_malf_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(cnt_shared[0] && cnt_inc[`KD_C_DROP_MALF]));

  // COVER
  c_drop_window :
  cover property (@(posedge clk) disable iff (!rst_n) drop_window);
  c_drop_malf :
  cover property (@(posedge clk) disable iff (!rst_n) drop_malf);
  c_window_deferred :
  cover property (@(posedge clk) disable iff (!rst_n) owed_window_reg != 3'd0 && cnt_shared[1]);

endmodule

bind kd_disc_rec kd_disc_rec_chk u_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .drop_window    (drop_window),
    .drop_malf      (drop_malf),
    .owed_window_reg(owed_window_reg),
    .owed_malf_reg  (owed_malf_reg),
    .cnt_shared     (cnt_shared),
    .cnt_inc        (cnt_inc)
);
