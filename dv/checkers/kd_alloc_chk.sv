`include "kd_defs.vh"

module kd_alloc_chk (
    input wire clk,
    input wire rst_n,

    input wire [`KD_GP_VW-1:0] gp_bank0,
    input wire [`KD_GP_VW-1:0] gp_bank1,

    input wire                m_grant_valid,
    input wire                m_grant_ready,
    input wire [`KD_GR_W-1:0] m_grant_data,
    input wire                cx_valid,
    input wire [`KD_CX_W-1:0] cx_data
);

  // GRANT HANDSHAKE
  a_grant_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_grant_valid && !m_grant_ready |=> m_grant_valid && $stable(
      m_grant_data
  ));

  // BUDGET PER CYCLE
  // Credits are counted here as soon as they arrive. The ledger may drop a
  // credit that meets a cycle change, which only makes it stricter.
  bit seen;
  bit [`KD_CYCLE_W-1:0] cycle;
  longint net;
  longint net_after;
  longint budget;

  wire granted = m_grant_valid && m_grant_ready;
  wire [`KD_EPOCH_W-1:0] grant_epoch = m_grant_data[`KD_GR_EPOCH];
  wire [`KD_GP_VW-1:0] grant_bank = grant_epoch[0] ? gp_bank1 : gp_bank0;
  wire                   credited = cx_valid && seen && cx_data[`KD_CX_TYPE] == `KD_GT_GATE &&
      cx_data[`KD_CX_CYCLE] == cycle;

  always_comb begin
    net_after = net;
    if (credited) begin
      net_after = net_after - longint'(cx_data[`KD_CX_GRANT]);
      if (net_after < 0) begin
        net_after = 0;
      end
    end
    if (granted) begin
      if (!seen || m_grant_data[`KD_GR_CYCLE] != cycle) begin
        net_after = 0;
      end
      net_after = net_after + longint'(m_grant_data[`KD_GR_GRANT]);
    end
    budget = longint'(`KD_GP(grant_bank, `KD_GP_BUDGET, `KD_Q_W));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seen <= 1'b0;
      net  <= 0;
    end else begin
      net <= net_after;
      if (granted) begin
        seen  <= 1'b1;
        cycle <= m_grant_data[`KD_GR_CYCLE];
      end
    end
  end

  a_cycle_budget :
  assert property (@(posedge clk) disable iff (!rst_n) granted |-> net_after <= budget);

endmodule

bind kd_alloc kd_alloc_chk u_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .gp_bank0     (gp_bank0),
    .gp_bank1     (gp_bank1),
    .m_grant_valid(m_grant_valid),
    .m_grant_ready(m_grant_ready),
    .m_grant_data (m_grant_data),
    .cx_valid     (cx_valid),
    .cx_data      (cx_data)
);
