// Bound checker of the framed-build top.
`include "kd_defs.vh"

module kd_top_frame_chk (
    input wire                clk,
    input wire                rst_n,
    input wire                qg_valid,
    input wire                rc_valid,
    input wire [`KD_NCNT-1:0] cnt_inc_rpt,
    input wire [`KD_NCNT-1:0] cnt_inc_tl,
    input wire [`KD_NCNT-1:0] cnt_inc_map,
    input wire [`KD_NCNT-1:0] cnt_inc_cfg,
    input wire [`KD_NCNT-1:0] cnt_inc_disc,
    input wire [`KD_NCNT-1:0] cnt_inc_bmon
);

  // verilog_format: off
  // TIED-OFF PATHS
  // The top leaves the GATE queue output open and ties the reclaim input of the burst monitor
  // low, which is only right while the timeline never drives either.
  a_no_gate_queue :
  assert property (@(posedge clk) disable iff (!rst_n) !qg_valid);

  a_no_reclaim :
  assert property (@(posedge clk) disable iff (!rst_n) !rc_valid);

  // COUNTER STROBES
  // The strobes are OR-ed into one vector, so two units that count the same counter in one
  // clock would lose an increment.
  wire [`KD_NCNT-1:0] overlap =
      (cnt_inc_rpt & (cnt_inc_tl | cnt_inc_map | cnt_inc_cfg | cnt_inc_disc | cnt_inc_bmon)) |
      (cnt_inc_tl & (cnt_inc_map | cnt_inc_cfg | cnt_inc_disc | cnt_inc_bmon)) |
      (cnt_inc_map & (cnt_inc_cfg | cnt_inc_disc | cnt_inc_bmon)) |
      (cnt_inc_cfg & (cnt_inc_disc | cnt_inc_bmon)) |
      (cnt_inc_disc & cnt_inc_bmon);

  a_counter_sources_apart :
  assert property (@(posedge clk) disable iff (!rst_n) overlap == '0);
  // verilog_format: on

endmodule

bind kd_top_frame kd_top_frame_chk u_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .qg_valid    (qg_valid),
    .rc_valid    (rc_valid),
    .cnt_inc_rpt (cnt_inc_rpt),
    .cnt_inc_tl  (cnt_inc_tl),
    .cnt_inc_map (cnt_inc_map),
    .cnt_inc_cfg (cnt_inc_cfg),
    .cnt_inc_disc(cnt_inc_disc),
    .cnt_inc_bmon(cnt_inc_bmon)
);
