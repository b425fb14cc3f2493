// Bound checker of the units shared by both builds.
`include "kd_defs.vh"

module kd_core_chk #(
    parameter FRAMED = 0
) (
    input wire                clk,
    input wire                rst_n,
    input wire                rc_valid,
    input wire [`KD_NCNT-1:0] cnt_inc_rpt,
    input wire [`KD_NCNT-1:0] cnt_inc_tl,
    input wire [`KD_NCNT-1:0] cnt_inc_last,
    input wire [`KD_NCNT-1:0] cnt_inc_cfg,
    input wire [`KD_NCNT-1:0] cnt_inc_disc,
    input wire [`KD_NCNT-1:0] cnt_inc_bmon
);

  // verilog_format: off
  // TIED-OFF PATHS
  // The framed build ties the reclaim input of the burst monitor low, which is only right
  // while the timeline never drives it.
  a_no_reclaim :
  assert property (@(posedge clk) disable iff (!rst_n) (FRAMED == 0) || !rc_valid);

  // COUNTER STROBES
  // The strobes are OR-ed into one vector, so two units that count the same counter in one
  // clock would lose an increment.
  wire [`KD_NCNT-1:0] overlap =
      (cnt_inc_rpt & (cnt_inc_tl | cnt_inc_last | cnt_inc_cfg | cnt_inc_disc | cnt_inc_bmon)) |
      (cnt_inc_tl & (cnt_inc_last | cnt_inc_cfg | cnt_inc_disc | cnt_inc_bmon)) |
      (cnt_inc_last & (cnt_inc_cfg | cnt_inc_disc | cnt_inc_bmon)) |
      (cnt_inc_cfg & (cnt_inc_disc | cnt_inc_bmon)) |
      (cnt_inc_disc & cnt_inc_bmon);

  a_counter_sources_apart :
  assert property (@(posedge clk) disable iff (!rst_n) overlap == '0);
  // verilog_format: on

endmodule

bind kd_core kd_core_chk #(
    .FRAMED(FRAMED)
) u_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .rc_valid    (rc_valid),
    .cnt_inc_rpt (cnt_inc_rpt),
    .cnt_inc_tl  (cnt_inc_tl),
    .cnt_inc_last(cnt_inc_last),
    .cnt_inc_cfg (cnt_inc_cfg),
    .cnt_inc_disc(cnt_inc_disc),
    .cnt_inc_bmon(cnt_inc_bmon)
);
