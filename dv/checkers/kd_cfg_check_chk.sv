// Bound checker of the commit validation.
`include "kd_defs.vh"

module kd_cfg_check_chk #(
    parameter FRAMED = 0
) (
    input wire                 clk,
    input wire                 rst_n,
    input wire                 start,
    input wire [`KD_GP_VW-1:0] gp_shadow,
    input wire                 done,
    input wire                 fail,
    input wire [ `KD_CE_W-1:0] cause
);

  // verilog_format: off
  // WALK FRAMING
  reg walking_reg;

  always @(posedge clk) begin
    if (!rst_n || done) walking_reg <= 1'b0;
    else if (start) walking_reg <= 1'b1;
  end

  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !walking_reg);

  a_done_after_start :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> walking_reg);

  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) done |=> !done);

  // The global checks sample the shadow set in every clock, so a write during the walk would
  // mix two configurations in one verdict.
  a_shadow_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      walking_reg && $past(walking_reg) |-> $stable(gp_shadow));

  // VERDICT
  a_cause_on_fail :
  assert property (@(posedge clk) disable iff (!rst_n)
      done |-> fail == (cause != `KD_CE_NONE));

  a_cause_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      done |-> cause <= ((FRAMED != 0) ? `KD_CE_FRAME_LEN : `KD_CE_MODE));

  // FRAMED BUILD CHECKS
  // These come last in the order, so either one alone fails the commit with its own cause.
  wire [`KD_RTT_W-1:0]  rtt_max = `KD_GP(gp_shadow, `KD_GP_RTT_MAX, `KD_RTT_W);
  wire [15:0]           mac_margin = `KD_GP(gp_shadow, `KD_GP_MAC_MARGIN, 16);
  wire [15:0]           map_lead = `KD_GP(gp_shadow, `KD_GP_MAP_LEAD, 16);
  wire [23:0]           frame_len = `KD_GP(gp_shadow, `KD_GP_FRAME_LEN, 24);
  wire                  lead_short = 32'(map_lead) < 32'(rtt_max) + 32'(mac_margin) + 32'd16;
  wire                  frame_short = 32'(frame_len) < 32'(`KD_FRAME_LEN_MIN);

  a_map_lead_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
      done && cause == `KD_CE_MAP_LEAD |-> lead_short);

  a_frame_len_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
      done && cause == `KD_CE_FRAME_LEN |-> frame_short && !lead_short);

  a_framed_fail :
  assert property (@(posedge clk) disable iff (!rst_n)
      done && (FRAMED != 0) && (lead_short || frame_short) |-> fail);

  c_map_lead :
  cover property (@(posedge clk) disable iff (!rst_n) done && cause == `KD_CE_MAP_LEAD);

  c_frame_len :
  cover property (@(posedge clk) disable iff (!rst_n) done && cause == `KD_CE_FRAME_LEN);
  // verilog_format: on

endmodule

bind kd_cfg_check kd_cfg_check_chk #(
    .FRAMED(FRAMED)
) u_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .start    (start),
    .gp_shadow(gp_shadow),
    .done     (done),
    .fail     (fail),
    .cause    (cause)
);
