`include "kd_defs.vh"

module kd_alloc_share_chk (
    input wire clk,
    input wire rst_n,

    input wire                  advance,
    input wire                  s_valid,
    input wire [`KD_LINK_W-1:0] s_link,
    input wire                  m1_valid,
    input wire [`KD_LINK_W-1:0] m1_link,
    input wire                  m2_valid,
    input wire [`KD_LINK_W-1:0] m2_link,
    input wire                  m3_valid,
    input wire [`KD_LINK_W-1:0] m3_link,
    input wire                  m_valid,
    input wire                  busy
);

  // CARRY HAZARD
  // The carry is read on entry and written three stages later, which is safe
  // because the intake keeps one granting request per link in flight.
  a_one_per_link :
  assert property (@(posedge clk) disable iff (!rst_n)
      advance && s_valid |-> !(m1_valid && m1_link == s_link) && !(m2_valid && m2_link == s_link) &&
      !(m3_valid && m3_link == s_link));

  // A stalled stage keeps its request.
  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !advance && m_valid |=> m_valid);

  a_busy :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid |-> busy);

endmodule

bind kd_alloc_share kd_alloc_share_chk u_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .advance (advance),
    .s_valid (s_valid),
    .s_link  (s_link),
    .m1_valid(m1_valid_reg),
    .m1_link (m1_link_reg),
    .m2_valid(m2_valid_reg),
    .m2_link (m2_link_reg),
    .m3_valid(m3_valid_reg),
    .m3_link (m3_link_reg),
    .m_valid (m_valid),
    .busy    (busy)
);
