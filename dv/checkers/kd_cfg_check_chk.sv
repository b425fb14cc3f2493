// Bound checker of the commit validation.
`include "kd_defs.vh"

module kd_cfg_check_chk #(
    parameter NLINK  = `KD_NLINK,
    parameter FRAMED = 0
) (
    input wire                      clk,
    input wire                      rst_n,
    input wire                      start,
    input wire [     `KD_GP_VW-1:0] gp_shadow,
    input wire [NLINK*`KD_ST_W-1:0] st_vec,
    input wire [         NLINK-1:0] en_shadow_vec,
    input wire                      done,
    input wire                      fail,
    input wire [      `KD_CE_W-1:0] cause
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
      done |-> cause <= `KD_CE_DRAINING);

  a_framed_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
      done && (FRAMED == 0) |-> cause != `KD_CE_MAP_LEAD && cause != `KD_CE_FRAME_LEN);

  // DRAINING LINKS
  // A walk that started with an enabled DRAINING link fails with DRAINING or with a cause that
  // comes before it in the order.
  reg enabled_draining_reg;

  always @(posedge clk) begin
    if (!rst_n) enabled_draining_reg <= 1'b0;
    else if (start) begin
      enabled_draining_reg <= 1'b0;
      for (int l = 0; l < NLINK; l++)
        if (st_vec[l*`KD_ST_W+:`KD_ST_W] == `KD_ST_DRAINING && en_shadow_vec[l])
          enabled_draining_reg <= 1'b1;
    end
  end

  a_draining_fails :
  assert property (@(posedge clk) disable iff (!rst_n)
      done && enabled_draining_reg |-> fail && cause inside {`KD_CE_MODE, `KD_CE_RTT_RANGE,
      `KD_CE_GMAX, `KD_CE_MARGIN, `KD_CE_WEIGHT, `KD_CE_FA_PEAK, `KD_CE_REBIND, `KD_CE_DRAINING});

  a_draining_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
      done && cause == `KD_CE_DRAINING |-> enabled_draining_reg);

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
    .NLINK (NLINK),
    .FRAMED(FRAMED)
) u_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .start        (start),
    .gp_shadow    (gp_shadow),
    .st_vec       (st_vec),
    .en_shadow_vec(en_shadow_vec),
    .done         (done),
    .fail         (fail),
    .cause        (cause)
);
