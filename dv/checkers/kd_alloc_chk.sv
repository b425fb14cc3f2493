`include "kd_defs.vh"

module kd_alloc_chk (
    input wire clk,
    input wire rst_n,

    input wire [`KD_GP_VW-1:0] gp_bank0,
    input wire [`KD_GP_VW-1:0] gp_bank1,

    input wire                s_req_valid,
    input wire                s_req_ready,
    input wire [`KD_RQ_W-1:0] s_req_data,

    input wire                m_op_valid,
    input wire                m_op_ready,
    input wire [`KD_FO_W-1:0] m_op_data,
    input wire                s_lv_valid,
    input wire                s_lv_ready,

    input wire                m_grant_valid,
    input wire                m_grant_ready,
    input wire [`KD_GR_W-1:0] m_grant_data,

    input wire                   m_sync_end_valid,
    input wire [`KD_EPOCH_W-1:0] m_sync_end_epoch,

    input wire                cx_valid,
    input wire [`KD_CX_W-1:0] cx_data,

    input wire ledger_step,
    input wire ledger_cut,
    input wire credit_taken,

    input wire                   carry_valid,
    input wire [`KD_CARRY_W-1:0] carry_data
);

  // HANDSHAKES
  a_grant_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_grant_valid && !m_grant_ready |=> m_grant_valid && $stable(
      m_grant_data
  ));

  a_op_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_op_valid && !m_op_ready |=> m_op_valid && $stable(
      m_op_data
  ));

  // Every result has a waiting request with room for it.
  a_level_taken :
  assert property (@(posedge clk) disable iff (!rst_n) s_lv_valid |-> s_lv_ready);

  // REQUESTS IN FLIGHT
  // Each accepted request is expected once on the operation port, and a
  // granting one once more on the grant port, both in arrival order.
  typedef struct {
    bit [`KD_LINK_W-1:0]   link;
    bit [`KD_SERIAL_W-1:0] serial;
    bit [`KD_EPOCH_W-1:0]  epoch;
    bit [`KD_CYCLE_W-1:0]  cycle;
    bit                    sync;
    bit                    live;
    bit                    newcyc;
    bit [`KD_WEIGHT_W-1:0] weight;
    bit                    search;
    longint                level_index;  // results that must arrive before the grant
    bit                    tiered;
    bit [`KD_Q_W-1:0]      floor;        // max(F, MIN_GRANT), F as zero outside tiered mode
    bit                    reserve_assured;
  } request_t;

  // Entries whose base holds an assured part above max(F, MIN_GRANT), and the
  // links served in the cycle, as the level table sees them.
  bit [`KD_NLINK-1:0] assured_entry;
  bit [`KD_NLINK-1:0] served;
  bit cut_due[$];
  bit assured_bind;

  request_t op_due[$];
  request_t grant_due[$];
  bit [`KD_EPOCH_W-1:0] sync_due[$];
  longint searches;
  longint levels;

  wire accepted = s_req_valid && s_req_ready;
  wire op_sent = m_op_valid && m_op_ready;
  wire granted = m_grant_valid && m_grant_ready;
  wire [`KD_EPOCH_W-1:0] req_epoch = s_req_data[`KD_RQ_EPOCH];
  wire [`KD_GP_VW-1:0] req_bank = req_epoch[0] ? gp_bank1 : gp_bank0;
  wire [`KD_MODE_W-1:0] req_mode = `KD_GP(req_bank, `KD_GP_MODE, `KD_MODE_W);
  wire [`KD_Q_W-1:0] req_min_grant = `KD_GP(req_bank, `KD_GP_MIN_GRANT, `KD_Q_W);
  wire [`KD_Q_W-1:0] req_fixed = (req_mode == `KD_MODE_TIERED) ? s_req_data[`KD_RQ_F] : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      op_due.delete();
      grant_due.delete();
      sync_due.delete();
      cut_due.delete();
      searches <= 0;
      levels   <= 0;
      assured_entry <= '0;
      served <= '0;
      assured_bind <= 1'b0;
    end else begin
      assured_bind <= 1'b0;
      if (accepted) begin
        request_t r;
        r.link = s_req_data[`KD_RQ_LINK];
        r.serial = s_req_data[`KD_RQ_SERIAL];
        r.epoch = req_epoch;
        r.cycle = s_req_data[`KD_RQ_CYCLE];
        r.sync = s_req_data[`KD_RQ_SYNC];
        r.live = !s_req_data[`KD_RQ_SYNC] || s_req_data[`KD_RQ_LIVE];
        r.newcyc = s_req_data[`KD_RQ_NEWCYC];
        r.weight = s_req_data[`KD_RQ_WEIGHT];
        r.search = !r.sync && req_mode != `KD_MODE_LIMITED;
        r.level_index = 0;
        r.tiered = req_mode == `KD_MODE_TIERED;
        r.floor = (req_fixed > req_min_grant) ? req_fixed : req_min_grant;
        r.reserve_assured = 0;
        op_due.push_back(r);
        // A table request ends when its operation enters the queue towards
        // kd_fair, which can be before the operation is sent.
        if (r.sync) sync_due.push_back(r.epoch);
      end

      if (op_sent) begin
        request_t r;
        a_op_expected :
        assert (op_due.size() > 0)
        else $error("level operation without a request");
        if (op_due.size() > 0) begin
          r = op_due.pop_front();
          a_op_link :
          assert (m_op_data[`KD_FO_LINK] == r.link)
          else $error("operation for link %0d, request of link %0d", m_op_data[`KD_FO_LINK], r.link);
          a_op_flags :
          assert (m_op_data[`KD_FO_SEARCH] == r.search && m_op_data[`KD_FO_SERVE] == !r.sync &&
                  m_op_data[`KD_FO_NEWCYC] == (!r.sync && r.newcyc))
          else $error("operation flags of link %0d", r.link);
          a_op_entry :
          assert (r.live ? m_op_data[`KD_FO_WEIGHT] == r.weight :
                  m_op_data[`KD_FO_WEIGHT] == 0 && m_op_data[`KD_FO_DEMAND] == 0 &&
                  m_op_data[`KD_FO_BASE] == 0)
          else $error("table entry of link %0d, live %0d", r.link, r.live);
          if (r.search) begin
            searches <= searches + 1;
            r.level_index = searches + 1;
          end
          begin
            bit [`KD_NLINK-1:0] own;
            bit [`KD_NLINK-1:0] entries;
            bit [`KD_NLINK-1:0] served_after;
            own = `KD_NLINK'(1) << r.link;
            entries = assured_entry & ~own;
            served_after = served;
            if (m_op_data[`KD_FO_BASE] > r.floor) entries |= own;
            if (!r.sync) served_after = r.newcyc ? own : (served | own);
            assured_entry <= entries;
            served <= served_after;
            r.reserve_assured = |(entries & ~served_after & ~own);
          end
          if (!r.sync) grant_due.push_back(r);
        end
      end

      if (s_lv_valid && s_lv_ready) begin
        a_level_expected :
        assert (levels < searches)
        else $error("level result without a search");
        levels <= levels + 1;
      end

      // No grant for a table request, and grants in request order.
      if (granted) begin
        request_t r;
        a_grant_expected :
        assert (grant_due.size() > 0)
        else $error("grant without a granting request");
        if (grant_due.size() > 0) begin
          r = grant_due.pop_front();
          a_grant_order :
          assert (m_grant_data[`KD_GR_LINK] == r.link && m_grant_data[`KD_GR_SERIAL] == r.serial &&
                  m_grant_data[`KD_GR_EPOCH] == r.epoch && m_grant_data[`KD_GR_CYCLE] == r.cycle)
          else $error("grant for link %0d, next request of link %0d", m_grant_data[`KD_GR_LINK], r.link);
          a_grant_after_level :
          assert (levels >= r.level_index)
          else $error("grant of link %0d before its level", r.link);
          if (cut_due.size() > 0) assured_bind <= cut_due[0] && r.tiered && r.reserve_assured;
        end
        if (cut_due.size() > 0) void'(cut_due.pop_front());
      end

      if (ledger_step) cut_due.push_back(ledger_cut);

      if (m_sync_end_valid) begin
        a_sync_end_expected :
        assert (sync_due.size() > 0 && sync_due[0] == m_sync_end_epoch)
        else $error("table request end of epoch %0d not expected", m_sync_end_epoch);
        if (sync_due.size() > 0) void'(sync_due.pop_front());
      end
    end
  end

  // BUDGET PER CYCLE
  // Credits are counted here as soon as they arrive. The ledger may drop a
  // credit that meets a cycle change, which only makes it stricter.
  bit seen;
  bit [`KD_CYCLE_W-1:0] cycle;
  longint net;
  longint net_after;
  longint budget;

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

  // CARRY UPDATE
  // A carry holds whole quanta only when the ledger took them from the share
  // in the clock before.
  a_carry_owed_after_cut :
  assert property (@(posedge clk) disable iff (!rst_n)
      carry_valid && carry_data[`KD_CARRY_W-1:`KD_FRAC_W] != 0 |-> $past(ledger_cut));

  // COVER
  c_ledger_binds :
  cover property (@(posedge clk) disable iff (!rst_n) ledger_cut);
  c_ledger_binds_tiered_assured :
  cover property (@(posedge clk) disable iff (!rst_n) assured_bind);
  c_gate_credit :
  cover property (@(posedge clk) disable iff (!rst_n) credit_taken);
  c_repoll_opens_cycle :
  cover property (@(posedge clk) disable iff (!rst_n)
      s_req_valid && s_req_ready && s_req_data[`KD_RQ_NEWCYC] && !s_req_data[`KD_RQ_SYNC] &&
      s_req_data[`KD_RQ_KIND] != `KD_KIND_REPORT);

endmodule

bind kd_alloc kd_alloc_chk u_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .gp_bank0        (gp_bank0),
    .gp_bank1        (gp_bank1),
    .s_req_valid     (s_req_valid),
    .s_req_ready     (s_req_ready),
    .s_req_data      (s_req_data),
    .m_op_valid      (m_op_valid),
    .m_op_ready      (m_op_ready),
    .m_op_data       (m_op_data),
    .s_lv_valid      (s_lv_valid),
    .s_lv_ready      (s_lv_ready),
    .m_grant_valid   (m_grant_valid),
    .m_grant_ready   (m_grant_ready),
    .m_grant_data    (m_grant_data),
    .m_sync_end_valid(m_sync_end_valid),
    .m_sync_end_epoch(m_sync_end_epoch),
    .cx_valid        (cx_valid),
    .cx_data         (cx_data),
    .ledger_step     (ledger_step),
    .ledger_cut      (ledger_step & ~fits),
    .credit_taken    (cx_current),
    .carry_valid     (carry_valid),
    .carry_data      (carry_data)
);
