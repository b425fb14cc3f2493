// Grant sizing per allocation mode with the level table, the per-cycle budget ledger and ONU bundling.
`include "kd_defs.vh"

module kd_alloc #(
    parameter NLINK = `KD_NLINK,
    parameter WAIT_DEPTH = 8,  // granting requests between the level operation and the ledger
    parameter OP_DEPTH = 4
) (
    input wire clk,
    input wire rst_n,

    input wire [`KD_GP_VW-1:0] gp_bank0,
    input wire [`KD_GP_VW-1:0] gp_bank1,

    // REQUESTS IN
    input  wire                s_req_valid,
    output wire                s_req_ready,
    input  wire [`KD_RQ_W-1:0] s_req_data,

    // LEVEL OPERATIONS AND RESULTS
    output wire                m_op_valid,
    input  wire                m_op_ready,
    output wire [`KD_FO_W-1:0] m_op_data,
    input  wire                s_lv_valid,
    output wire                s_lv_ready,
    input  wire [`KD_FL_W-1:0] s_lv_data,

    // GRANTS OUT
    output wire                m_grant_valid,
    input  wire                m_grant_ready,
    output wire [`KD_GR_W-1:0] m_grant_data,

    // TABLE REQUESTS DONE
    output wire                   m_sync_end_valid,
    output wire [`KD_EPOCH_W-1:0] m_sync_end_epoch,

    // CANCELLED GATES
    input wire                cx_valid,
    // The link and serial are not needed for the ledger credit.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`KD_CX_W-1:0] cx_data
    /* verilator lint_on UNUSEDSIGNAL */
);

  // Reserve product, split at one 16-bit multiply half per part
  localparam UNSERVED_W = $clog2(`KD_NLINK + 1);
  localparam MUL_W = 16;
  localparam MUL_HIGH_W = `KD_Q_W - MUL_W;
  localparam RESERVE_W = `KD_Q_W + UNSERVED_W;
  localparam FL_RESERVE_W = 32;

  // Carry update, with amounts of quanta saturated at 2^8
  localparam CARRY_INT_W = `KD_CARRY_W - `KD_FRAC_W;
  localparam OWED_W = CARRY_INT_W + 1;

  // GRANT TICKET, the request fields that reach the ledger and the grant record
  localparam TK_LINK = 0;
  localparam TK_ONU = TK_LINK + `KD_LINK_W;
  localparam TK_LLID = TK_ONU + `KD_ONU_W;
  localparam TK_SERIAL = TK_LLID + `KD_LLID_W;
  localparam TK_EPOCH = TK_SERIAL + `KD_SERIAL_W;
  localparam TK_CYCLE = TK_EPOCH + `KD_EPOCH_W;
  localparam TK_NEWCYC = TK_CYCLE + `KD_CYCLE_W;
  localparam TK_RTT = TK_NEWCYC + 1;
  localparam TK_OP = TK_RTT + `KD_RTT_W;
  localparam TK_BUDGET = TK_OP + `KD_OP_W;
  localparam TK_RESERVE = TK_BUDGET + `KD_Q_W;
  localparam TK_W = TK_RESERVE + RESERVE_W;

  // WAITING REQUEST, a ticket with the inputs of the share
  localparam WT_TICKET = 0;
  localparam WT_LEVEL = WT_TICKET + TK_W;  // waits for its level
  localparam WT_TIERED = WT_LEVEL + 1;
  localparam WT_WEIGHT = WT_TIERED + 1;
  localparam WT_BASE = WT_WEIGHT + `KD_WEIGHT_W;  // limited grant in limited mode
  localparam WT_EXCESS = WT_BASE + `KD_Q_W;
  localparam WT_W = WT_EXCESS + `KD_Q_W;

  // FRONT END
  // The front stages move together and hold while the request cannot be issued.
  wire front_advance;

  assign s_req_ready = front_advance;

  // STAGE 1, REQUEST AND PARAMETERS OF ITS EPOCH
  reg                s1_valid_reg;
  reg [`KD_RQ_W-1:0] s1_req_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
    end else if (front_advance) begin
      s1_valid_reg <= s_req_valid;
    end
  end

  always @(posedge clk) begin
    if (front_advance & s_req_valid) begin
      s1_req_reg <= s_req_data;
    end
  end

  // Bit 0 of the epoch picks the bank, and only the allocation fields are read.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`KD_EPOCH_W-1:0] s1_epoch = s1_req_reg[`KD_RQ_EPOCH];
  wire [`KD_GP_VW-1:0] s1_bank = s1_epoch[0] ? gp_bank1 : gp_bank0;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [`KD_MODE_W-1:0] s1_mode = `KD_GP(s1_bank, `KD_GP_MODE, `KD_MODE_W);
  wire [`KD_Q_W-1:0] s1_gmax = `KD_GP(s1_bank, `KD_GP_GMAX, `KD_Q_W);
  wire [`KD_Q_W-1:0] s1_budget = `KD_GP(s1_bank, `KD_GP_BUDGET, `KD_Q_W);
  wire [`KD_Q_W-1:0] s1_min_grant = `KD_GP(s1_bank, `KD_GP_MIN_GRANT, `KD_Q_W);
  wire [`KD_Q_W-1:0] s1_demand = s1_req_reg[`KD_RQ_DEMAND];
  wire [`KD_Q_W-1:0] s1_fixed = s1_req_reg[`KD_RQ_F];
  wire [`KD_Q_W-1:0] s1_assured = s1_req_reg[`KD_RQ_A];
  wire [`KD_Q_W-1:0] s1_peak = s1_req_reg[`KD_RQ_P];
  wire [UNSERVED_W-1:0] s1_unserved = s1_req_reg[`KD_RQ_UNSERVED];
  wire s1_tiered = (s1_mode == `KD_MODE_TIERED);

  // STAGE 2, CAPS, TIER BOUNDS, RESERVE PRODUCTS
  // The tiered base F + min(max(R - F, 0), A) equals min(max(R, F), F + A).
  reg s2_valid_reg;
  reg [`KD_RQ_W-1:0] s2_req_reg;
  reg [`KD_MODE_W-1:0] s2_mode_reg;
  reg [`KD_Q_W-1:0] s2_budget_reg;
  reg [`KD_Q_W-1:0] s2_min_grant_reg;
  reg [`KD_Q_W-1:0] s2_capped_reg;  // min(R, GMAX)
  reg [`KD_Q_W-1:0] s2_peaked_reg;  // min(R, P), or R without a peak
  reg [`KD_Q_W-1:0] s2_tier_low_reg;  // max(R, F)
  reg [`KD_Q_W:0] s2_tier_high_reg;  // F + A
  reg [MUL_W+UNSERVED_W-1:0] s2_reserve_low_reg;
  reg [MUL_HIGH_W+UNSERVED_W-1:0] s2_reserve_high_reg;

  wire s1_peak_caps = s1_tiered & (s1_peak != {`KD_Q_W{1'b0}}) & (s1_peak < s1_demand);

  always @(posedge clk) begin
    if (!rst_n) begin
      s2_valid_reg <= 1'b0;
    end else if (front_advance) begin
      s2_valid_reg <= s1_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (front_advance & s1_valid_reg) begin
      s2_req_reg          <= s1_req_reg;
      s2_mode_reg         <= s1_mode;
      s2_budget_reg       <= s1_budget;
      s2_min_grant_reg    <= s1_min_grant;
      s2_capped_reg       <= (s1_demand < s1_gmax) ? s1_demand : s1_gmax;
      s2_peaked_reg       <= s1_peak_caps ? s1_peak : s1_demand;
      s2_tier_low_reg     <= (s1_demand > s1_fixed) ? s1_demand : s1_fixed;
      s2_tier_high_reg    <= {1'b0, s1_fixed} + {1'b0, s1_assured};
      s2_reserve_low_reg  <= s1_min_grant[MUL_W-1:0] * s1_unserved;
      s2_reserve_high_reg <= s1_min_grant[`KD_Q_W-1:MUL_W] * s1_unserved;
    end
  end

  // STAGE 3, LIMITED GRANT, F + a, RESERVE
  reg                   s3_valid_reg;
  reg  [  `KD_RQ_W-1:0] s3_req_reg;
  reg  [`KD_MODE_W-1:0] s3_mode_reg;
  reg  [   `KD_Q_W-1:0] s3_budget_reg;
  reg  [   `KD_Q_W-1:0] s3_min_grant_reg;
  reg  [   `KD_Q_W-1:0] s3_limited_reg;
  reg  [   `KD_Q_W-1:0] s3_peaked_reg;
  reg  [   `KD_Q_W-1:0] s3_tier_reg;  // F + a, zero outside tiered mode
  reg  [ RESERVE_W-1:0] s3_reserve_reg;

  wire                  s2_tiered = (s2_mode_reg == `KD_MODE_TIERED);
  wire                  s2_tier_high_first = ({1'b0, s2_tier_low_reg} > s2_tier_high_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      s3_valid_reg <= 1'b0;
    end else if (front_advance) begin
      s3_valid_reg <= s2_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (front_advance & s2_valid_reg) begin
      s3_req_reg       <= s2_req_reg;
      s3_mode_reg      <= s2_mode_reg;
      s3_budget_reg    <= s2_budget_reg;
      s3_min_grant_reg <= s2_min_grant_reg;
      s3_limited_reg   <= (s2_capped_reg > s2_min_grant_reg) ? s2_capped_reg : s2_min_grant_reg;
      s3_peaked_reg    <= s2_peaked_reg;
      if (!s2_tiered) begin
        s3_tier_reg <= {`KD_Q_W{1'b0}};
      end else if (s2_tier_high_first) begin
        s3_tier_reg <= s2_tier_high_reg[`KD_Q_W-1:0];
      end else begin
        s3_tier_reg <= s2_tier_low_reg;
      end
      s3_reserve_reg <= {{MUL_HIGH_W{1'b0}}, s2_reserve_low_reg} +
          {s2_reserve_high_reg, {MUL_W{1'b0}}};
    end
  end

  // STAGE 4, BASE AMOUNT AND EXCESS DEMAND
  // Both differences are formed before the base is known, and the base
  // comparison picks one, to keep a single carry chain in the stage.
  reg                   s4_valid_reg;
  // Only the fields of the level operation and the ticket are read from the request here.
  /* verilator lint_off UNUSEDSIGNAL */
  reg  [  `KD_RQ_W-1:0] s4_req_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [`KD_MODE_W-1:0] s4_mode_reg;
  reg  [   `KD_Q_W-1:0] s4_budget_reg;
  reg  [   `KD_Q_W-1:0] s4_grant_base_reg;  // limited grant, or base
  reg  [   `KD_Q_W-1:0] s4_base_reg;
  reg  [   `KD_Q_W-1:0] s4_excess_reg;
  reg  [ RESERVE_W-1:0] s4_reserve_reg;

  wire                  s3_tier_first = (s3_tier_reg > s3_min_grant_reg);
  wire [   `KD_Q_W-1:0] s3_base = s3_tier_first ? s3_tier_reg : s3_min_grant_reg;
  wire [     `KD_Q_W:0] s3_over_tier = {1'b0, s3_peaked_reg} - {1'b0, s3_tier_reg};
  wire [     `KD_Q_W:0] s3_over_min = {1'b0, s3_peaked_reg} - {1'b0, s3_min_grant_reg};
  wire [     `KD_Q_W:0] s3_over = s3_tier_first ? s3_over_tier : s3_over_min;

  always @(posedge clk) begin
    if (!rst_n) begin
      s4_valid_reg <= 1'b0;
    end else if (front_advance) begin
      s4_valid_reg <= s3_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (front_advance & s3_valid_reg) begin
      s4_req_reg        <= s3_req_reg;
      s4_mode_reg       <= s3_mode_reg;
      s4_budget_reg     <= s3_budget_reg;
      s4_grant_base_reg <= (s3_mode_reg == `KD_MODE_LIMITED) ? s3_limited_reg : s3_base;
      s4_base_reg       <= s3_base;
      s4_excess_reg     <= s3_over[`KD_Q_W] ? {`KD_Q_W{1'b0}} : s3_over[`KD_Q_W-1:0];
      s4_reserve_reg    <= s3_reserve_reg;
    end
  end

  // ISSUE
  // Every request sends one level operation. A granting request also waits
  // in order for its level, and a table request ends here.
  wire s4_sync = s4_req_reg[`KD_RQ_SYNC];
  wire s4_live = ~s4_sync | s4_req_reg[`KD_RQ_LIVE];
  wire s4_search = ~s4_sync & (s4_mode_reg != `KD_MODE_LIMITED);

  wire op_full;
  wire op_empty;
  wire wait_full;
  wire wait_empty;

  wire issue = s4_valid_reg & ~op_full & (s4_sync | ~wait_full);
  wire wait_push = issue & ~s4_sync;

  assign front_advance = ~s4_valid_reg | issue;

  wire [`KD_FO_W-1:0] op_word;

  assign op_word[`KD_FO_LINK]   = s4_req_reg[`KD_RQ_LINK];
  assign op_word[`KD_FO_DEMAND] = s4_live ? s4_excess_reg : {`KD_Q_W{1'b0}};
  assign op_word[`KD_FO_WEIGHT] = s4_live ? s4_req_reg[`KD_RQ_WEIGHT] : {`KD_WEIGHT_W{1'b0}};
  assign op_word[`KD_FO_BASE]   = s4_live ? s4_base_reg : {`KD_Q_W{1'b0}};
  assign op_word[`KD_FO_BUDGET] = s4_budget_reg;
  assign op_word[`KD_FO_SEARCH] = s4_search;
  assign op_word[`KD_FO_SERVE]  = ~s4_sync;
  assign op_word[`KD_FO_NEWCYC] = ~s4_sync & s4_req_reg[`KD_RQ_NEWCYC];

  wire [TK_W-1:0] s4_ticket = {
    s4_reserve_reg,
    s4_budget_reg,
    s4_req_reg[`KD_RQ_OP],
    s4_req_reg[`KD_RQ_RTT],
    s4_req_reg[`KD_RQ_NEWCYC],
    s4_req_reg[`KD_RQ_CYCLE],
    s4_req_reg[`KD_RQ_EPOCH],
    s4_req_reg[`KD_RQ_SERIAL],
    s4_req_reg[`KD_RQ_LLID],
    s4_req_reg[`KD_RQ_ONU],
    s4_req_reg[`KD_RQ_LINK]
  };

  wire [WT_W-1:0] s4_waiting = {
    s4_excess_reg,
    s4_grant_base_reg,
    s4_req_reg[`KD_RQ_WEIGHT],
    s4_mode_reg == `KD_MODE_TIERED,
    s4_search,
    s4_ticket
  };

  // Operations wait here for kd_fair. Only the full and empty flags of the queue are used.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [$clog2(OP_DEPTH+1)-1:0] op_count;
  /* verilator lint_on UNUSEDSIGNAL */

  kd_fifo #(
      .DEPTH(OP_DEPTH),
      .WIDTH(`KD_FO_W)
  ) u_op_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (issue),
      .push_data(op_word),
      .pop      (m_op_valid & m_op_ready),
      .head_data(m_op_data),
      .count    (op_count),
      .full     (op_full),
      .empty    (op_empty)
  );

  assign m_op_valid = ~op_empty;

  // TABLE REQUEST END
  reg                   sync_end_valid_reg;
  reg [`KD_EPOCH_W-1:0] sync_end_epoch_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      sync_end_valid_reg <= 1'b0;
    end else begin
      sync_end_valid_reg <= issue & s4_sync;
    end
  end

  always @(posedge clk) begin
    if (issue & s4_sync) begin
      sync_end_epoch_reg <= s4_req_reg[`KD_RQ_EPOCH];
    end
  end

  assign m_sync_end_valid = sync_end_valid_reg;
  assign m_sync_end_epoch = sync_end_epoch_reg;

  // BACK END
  // The stages after the wait queue move together and hold while the output waits.
  wire advance = ~m_grant_valid | m_grant_ready;

  // WAIT QUEUE AND LEVEL RESULTS
  // The result queue is as deep as the wait queue, and every result belongs
  // to a waiting request, so it is never full when a result arrives.
  wire [WT_W-1:0] head;
  wire [`KD_FL_W-1:0] level_head;
  wire level_full;
  wire level_empty;
  wire share_busy;

  // Only the full and empty flags of the two queues are used.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [$clog2(WAIT_DEPTH+1)-1:0] wait_count;
  wire [$clog2(WAIT_DEPTH+1)-1:0] level_count;
  /* verilator lint_on UNUSEDSIGNAL */

  wire head_level = head[WT_LEVEL];
  wire head_tiered = head[WT_TIERED];
  wire [TK_W-1:0] head_ticket = head[WT_TICKET+:TK_W];

  // A request that needs no level passes the share stages only when they are
  // empty, which keeps the limited path as short as before and the order intact.
  wire take_share = advance & ~wait_empty & head_level & ~level_empty;
  wire take_direct = advance & ~wait_empty & ~head_level & ~share_busy;

  kd_fifo #(
      .DEPTH(WAIT_DEPTH),
      .WIDTH(WT_W)
  ) u_wait_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (wait_push),
      .push_data(s4_waiting),
      .pop      (take_share | take_direct),
      .head_data(head),
      .count    (wait_count),
      .full     (wait_full),
      .empty    (wait_empty)
  );

  kd_fifo #(
      .DEPTH(WAIT_DEPTH),
      .WIDTH(`KD_FL_W)
  ) u_level_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (s_lv_valid),
      .push_data(s_lv_data),
      .pop      (take_share),
      .head_data(level_head),
      .count    (level_count),
      .full     (level_full),
      .empty    (level_empty)
  );

  assign s_lv_ready = ~level_full;

  // SHARE STAGES
  // In tiered mode the reserve comes with the level.
  wire [TK_W-1:0] share_ticket_in = {
    head_tiered ? {{(RESERVE_W - FL_RESERVE_W) {1'b0}}, level_head[`KD_FL_RESERVE]} :
        head_ticket[TK_RESERVE+:RESERVE_W],
    head_ticket[TK_RESERVE-1:0]
  };
  wire share_valid;
  wire [`KD_Q_W-1:0] share_grant;
  wire share_below;
  wire [OWED_W-1:0] share_quanta;
  wire [`KD_FRAC_W-1:0] share_remainder;
  wire [TK_W-1:0] share_ticket;
  wire carry_valid;
  wire [`KD_LINK_W-1:0] carry_link;
  wire [`KD_CARRY_W-1:0] carry_data;

  kd_alloc_share #(
      .NLINK (NLINK),
      .PASS_W(TK_W)
  ) u_share (
      .clk           (clk),
      .rst_n         (rst_n),
      .advance       (advance),
      .s_valid       (take_share),
      .s_link        (head_ticket[TK_LINK+:`KD_LINK_W]),
      .s_weight      (head[WT_WEIGHT+:`KD_WEIGHT_W]),
      .s_level       (level_head[`KD_FL_LEVEL]),
      .s_base        (head[WT_BASE+:`KD_Q_W]),
      .s_excess      (head[WT_EXCESS+:`KD_Q_W]),
      .s_pass        (share_ticket_in),
      .m_valid       (share_valid),
      .m_grant       (share_grant),
      .m_below       (share_below),
      .m_share       (share_quanta),
      .m_remainder   (share_remainder),
      .m_pass        (share_ticket),
      .carry_wr_valid(carry_valid),
      .carry_wr_link (carry_link),
      .carry_wr_data (carry_data),
      .busy          (share_busy)
  );

  // STAGE 6, RESERVE PLUS GRANT
  reg                   s6_valid_reg;
  reg  [      TK_W-1:0] s6_ticket_reg;
  reg  [   `KD_Q_W-1:0] s6_grant_reg;
  reg  [   RESERVE_W:0] s6_need_reg;  // reserve + grant
  reg                   s6_shared_reg;  // passed the share stages and writes its carry
  reg                   s6_below_reg;
  reg  [    OWED_W-1:0] s6_share_reg;
  reg  [`KD_FRAC_W-1:0] s6_remainder_reg;

  wire [      TK_W-1:0] s5_ticket = share_valid ? share_ticket : head_ticket;
  wire [   `KD_Q_W-1:0] s5_grant = share_valid ? share_grant : head[WT_BASE+:`KD_Q_W];
  wire [ RESERVE_W-1:0] s5_reserve = s5_ticket[TK_RESERVE+:RESERVE_W];

  always @(posedge clk) begin
    if (!rst_n) begin
      s6_valid_reg  <= 1'b0;
      s6_shared_reg <= 1'b0;
    end else if (advance) begin
      s6_valid_reg  <= share_valid | take_direct;
      s6_shared_reg <= share_valid;
    end
  end

  always @(posedge clk) begin
    if (advance & (share_valid | take_direct)) begin
      s6_ticket_reg <= s5_ticket;
      s6_grant_reg <= s5_grant;
      s6_need_reg <= {1'b0, s5_reserve} + {{(RESERVE_W + 1 - `KD_Q_W) {1'b0}}, s5_grant};
      s6_below_reg <= share_below;
      s6_share_reg <= share_quanta;
      s6_remainder_reg <= share_remainder;
    end
  end

  wire [`KD_Q_W-1:0] s6_budget = s6_ticket_reg[TK_BUDGET+:`KD_Q_W];
  wire [RESERVE_W-1:0] s6_reserve = s6_ticket_reg[TK_RESERVE+:RESERVE_W];
  wire [`KD_ONU_W-1:0] s6_onu = s6_ticket_reg[TK_ONU+:`KD_ONU_W];

  // LEDGER
  // The ledger keeps the budget left in the cycle (B - U) rather than U, so
  // that one subtract and compare per grant closes the loop in one clock.
  reg ledger_valid_reg;  // a cycle has been opened
  reg [`KD_CYCLE_W-1:0] ledger_cycle_reg;
  reg [`KD_Q_W-1:0] ledger_budget_reg;
  reg [`KD_Q_W-1:0] left_reg;
  reg [`KD_Q_W:0] credit_reg;  // cancelled quanta not yet returned
  reg [`KD_ONU_W-1:0] last_onu_reg;

  wire ledger_step = advance & s6_valid_reg;
  wire [`KD_CYCLE_W-1:0] s6_cycle = s6_ticket_reg[TK_CYCLE+:`KD_CYCLE_W];
  wire s6_opens = s6_ticket_reg[TK_NEWCYC] | ~ledger_valid_reg | (s6_cycle != ledger_cycle_reg);
  wire [`KD_Q_W-1:0] left_now = s6_opens ? s6_budget : left_reg;

  wire [RESERVE_W+1:0] after_need = {{(RESERVE_W + 2 - `KD_Q_W) {1'b0}}, left_now} -
      {1'b0, s6_need_reg};
  wire [RESERVE_W:0] after_reserve = {{(RESERVE_W + 1 - `KD_Q_W) {1'b0}}, left_now} -
      {1'b0, s6_reserve};
  wire fits = ~after_need[RESERVE_W+1];
  wire reserve_fits = ~after_reserve[RESERVE_W];

  // A grant that does not fit but keeps its reserve loses need - left_now,
  // which is ~after_need + 1. The increment waits for the carry stage.
  wire [RESERVE_W+1:0] cut_less_one = ~after_need;
  wire [CARRY_INT_W-1:0] cut_less_one_saturated = (|cut_less_one[RESERVE_W+1:CARRY_INT_W]) ?
      {CARRY_INT_W{1'b1}} : cut_less_one[CARRY_INT_W-1:0];

  reg [`KD_Q_W-1:0] grant;
  reg [`KD_Q_W-1:0] left_next;

  always @(*) begin
    if (fits) begin
      grant     = s6_grant_reg;
      left_next = left_now - s6_grant_reg;
    end else if (reserve_fits) begin
      grant     = after_reserve[`KD_Q_W-1:0];
      left_next = s6_reserve[`KD_Q_W-1:0];
    end else begin
      grant     = {`KD_Q_W{1'b0}};
      left_next = left_now;
    end
  end

  // Credits gather here and are returned in the next clock without a grant.
  // A credit that meets the opening of a new cycle belongs to the old one and
  // is dropped.
  wire                   cx_current = cx_valid & (cx_data[`KD_CX_TYPE] == `KD_GT_GATE) &
      ledger_valid_reg & (cx_data[`KD_CX_CYCLE] == ledger_cycle_reg);
  wire [`KD_Q_W:0] cx_amount = cx_current ? {1'b0, cx_data[`KD_CX_GRANT]} : {(`KD_Q_W + 1) {1'b0}};
  wire [`KD_Q_W+1:0] credit_sum = {1'b0, credit_reg} + {1'b0, cx_amount};
  wire [`KD_Q_W+1:0] refilled = {2'd0, left_reg} + {1'b0, credit_reg};
  wire refill_over = (refilled > {2'd0, ledger_budget_reg});

  always @(posedge clk) begin
    if (!rst_n) begin
      ledger_valid_reg <= 1'b0;
      credit_reg       <= {(`KD_Q_W + 1) {1'b0}};
    end else if (ledger_step) begin
      ledger_valid_reg <= 1'b1;
      if (s6_opens) begin
        credit_reg <= {(`KD_Q_W + 1) {1'b0}};
      end else begin
        credit_reg <= credit_sum[`KD_Q_W+1] ? {(`KD_Q_W + 1) {1'b1}} : credit_sum[`KD_Q_W:0];
      end
    end else begin
      credit_reg <= cx_amount;
    end
  end

  always @(posedge clk) begin
    if (ledger_step) begin
      ledger_cycle_reg <= s6_cycle;
      left_reg         <= left_next;
      last_onu_reg     <= s6_onu;
      if (s6_opens) begin
        ledger_budget_reg <= s6_budget;
      end
    end else if (ledger_valid_reg) begin
      left_reg <= refill_over ? ledger_budget_reg : refilled[`KD_Q_W-1:0];
    end
  end

  // CARRY UPDATE
  // The new carry is the share's fraction plus the quanta of the share that
  // the ledger took, so the link is paid them in its next shares.
  reg carry_valid_reg;
  reg [`KD_LINK_W-1:0] carry_link_reg;
  reg carry_below_reg;
  reg [OWED_W-1:0] carry_share_reg;  // saturated at 2^8
  reg [`KD_FRAC_W-1:0] carry_remainder_reg;
  reg carry_cut_reg;  // the ledger cut the grant
  reg carry_partial_reg;  // and kept the reserve whole
  reg [CARRY_INT_W-1:0] carry_cut_less_one_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      carry_valid_reg <= 1'b0;
    end else begin
      carry_valid_reg <= ledger_step & s6_shared_reg;
    end
  end

  always @(posedge clk) begin
    if (ledger_step & s6_shared_reg) begin
      carry_link_reg         <= s6_ticket_reg[TK_LINK+:`KD_LINK_W];
      carry_below_reg        <= s6_below_reg;
      carry_share_reg        <= s6_share_reg;
      carry_remainder_reg    <= s6_remainder_reg;
      carry_cut_reg          <= ~fits;
      carry_partial_reg      <= reserve_fits;
      carry_cut_less_one_reg <= cut_less_one_saturated;
    end
  end

  wire [OWED_W-1:0] cut_amount = {1'b0, carry_cut_less_one_reg} + {{(OWED_W - 1) {1'b0}}, 1'b1};
  wire share_whole_cut = ~carry_partial_reg | (carry_share_reg < cut_amount);
  reg [OWED_W-1:0] owed;

  always @(*) begin
    if (!carry_cut_reg) begin
      owed = {OWED_W{1'b0}};
    end else if (share_whole_cut) begin
      owed = carry_share_reg;
    end else begin
      owed = cut_amount;
    end
  end

  assign carry_valid = carry_valid_reg;
  assign carry_link = carry_link_reg;
  assign carry_data  = !carry_below_reg ? {`KD_CARRY_W{1'b0}} :
      owed[CARRY_INT_W] ? {`KD_CARRY_W{1'b1}} : {owed[CARRY_INT_W-1:0], carry_remainder_reg};

  // OUTPUT
  reg                 out_valid_reg;
  reg  [`KD_GR_W-1:0] out_data_reg;

  wire [`KD_GR_W-1:0] grant_word;

  assign grant_word[`KD_GR_TYPE]   = `KD_GT_GATE;
  assign grant_word[`KD_GR_LINK]   = s6_ticket_reg[TK_LINK+:`KD_LINK_W];
  assign grant_word[`KD_GR_ONU]    = s6_onu;
  assign grant_word[`KD_GR_LLID]   = s6_ticket_reg[TK_LLID+:`KD_LLID_W];
  assign grant_word[`KD_GR_SERIAL] = s6_ticket_reg[TK_SERIAL+:`KD_SERIAL_W];
  assign grant_word[`KD_GR_EPOCH]  = s6_ticket_reg[TK_EPOCH+:`KD_EPOCH_W];
  assign grant_word[`KD_GR_CYCLE]  = s6_cycle;
  assign grant_word[`KD_GR_GRANT]  = grant;
  assign grant_word[`KD_GR_RTT]    = s6_ticket_reg[TK_RTT+:`KD_RTT_W];
  assign grant_word[`KD_GR_BUNDLE] = ledger_valid_reg & (last_onu_reg == s6_onu);
  assign grant_word[`KD_GR_OP]     = s6_ticket_reg[TK_OP+:`KD_OP_W];

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg <= 1'b0;
    end else if (advance) begin
      out_valid_reg <= s6_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (ledger_step) begin
      out_data_reg <= grant_word;
    end
  end

  assign m_grant_valid = out_valid_reg;
  assign m_grant_data  = out_data_reg;

endmodule
