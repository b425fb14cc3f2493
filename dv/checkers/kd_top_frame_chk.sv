// Bound checker of the framed-build top.
`include "kd_defs.vh"

module kd_top_frame_chk (
    input wire clk,
    input wire rst_n,
    input wire qg_valid
);

  // verilog_format: off
  // TIED-OFF PATHS
  // The top leaves the GATE queue output of the core open, which is only right while the
  // timeline never drives it.
  a_no_gate_queue :
  assert property (@(posedge clk) disable iff (!rst_n) !qg_valid);
  // verilog_format: on

endmodule

bind kd_top_frame kd_top_frame_chk u_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .qg_valid(qg_valid)
);
