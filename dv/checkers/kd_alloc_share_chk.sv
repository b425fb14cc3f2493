`include "kd_defs.vh"

module kd_alloc_share_chk (
    input wire clk,
    input wire rst_n,

    input wire                   advance,
    input wire                   s_valid,
    input wire [ `KD_LINK_W-1:0] s_link,
    input wire                   m_valid,
    input wire                   busy,
    input wire                   carry_wr_valid,
    input wire [ `KD_LINK_W-1:0] carry_wr_link,
    input wire [`KD_CARRY_W-1:0] carry_wr_data
);

  // CARRY HAZARD
  // The carry is read on entry and written after the ledger, which is safe
  // because the intake keeps one granting request per link in flight. A read
  // in the clock of its link's write would see the old carry.
  bit [(1<<`KD_LINK_W)-1:0] pending;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending <= '0;
    end else begin
      bit [(1<<`KD_LINK_W)-1:0] pending_next;
      pending_next = pending;
      if (carry_wr_valid) begin
        a_write_expected :
        assert (pending[carry_wr_link])
        else $error("carry write for link %0d without a share", carry_wr_link);
        pending_next[carry_wr_link] = 1'b0;
      end
      if (advance && s_valid) begin
        a_one_per_link :
        assert (!pending[s_link])
        else $error("share of link %0d read before its last carry was written", s_link);
        pending_next[s_link] = 1'b1;
      end
      pending <= pending_next;
    end
  end

  // A stalled stage keeps its request.
  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !advance && m_valid |=> m_valid);

  a_busy :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid |-> busy);

  // COVER
  // A carry of a whole quantum or more holds quanta that the ledger took.
  c_carry_owed :
  cover property (@(posedge clk) disable iff (!rst_n)
      carry_wr_valid && carry_wr_data[`KD_CARRY_W-1:`KD_FRAC_W] != 0);

endmodule

bind kd_alloc_share kd_alloc_share_chk u_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .advance       (advance),
    .s_valid       (s_valid),
    .s_link        (s_link),
    .m_valid       (m_valid),
    .busy          (busy),
    .carry_wr_valid(carry_wr_valid),
    .carry_wr_link (carry_wr_link),
    .carry_wr_data (carry_wr_data)
);
