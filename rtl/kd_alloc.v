// Grant sizing per allocation mode with the per-cycle budget ledger and ONU bundling.
`include "kd_defs.vh"

module kd_alloc #(
    // Per-link remainder state arrives with the shares from kd_fair.
    /* verilator lint_off UNUSEDPARAM */
    parameter NLINK = `KD_NLINK
    /* verilator lint_on UNUSEDPARAM */
) (
    input wire clk,
    input wire rst_n,

    // Only the allocation parameters are used out of the two banks.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`KD_GP_VW-1:0] gp_bank0,
    input wire [`KD_GP_VW-1:0] gp_bank1,
    /* verilator lint_on UNUSEDSIGNAL */

    // REQUESTS IN
    input  wire                s_req_valid,
    output wire                s_req_ready,
    // Weight, reciprocal, peak and kind are for kd_fair.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`KD_RQ_W-1:0] s_req_data,
    /* verilator lint_on UNUSEDSIGNAL */

    // GRANTS OUT
    output wire                m_grant_valid,
    input  wire                m_grant_ready,
    output wire [`KD_GR_W-1:0] m_grant_data,

    // CANCELLED GATES
    input wire                cx_valid,
    // The serial is not needed for the ledger credit.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`KD_CX_W-1:0] cx_data
    /* verilator lint_on UNUSEDSIGNAL */
);

  // Reserve product, split at one 16-bit multiply half per part
  localparam UNSERVED_W = $clog2(`KD_NLINK + 1);
  localparam MUL_W = 16;
  localparam MUL_HIGH_W = `KD_Q_W - MUL_W;
  localparam RESERVE_W = `KD_Q_W + UNSERVED_W;

  // The whole pipeline moves together and holds while the output waits.
  wire advance = ~m_grant_valid | m_grant_ready;

  assign s_req_ready = advance;

  // STAGE 1, REQUEST AND PARAMETERS OF ITS EPOCH
  reg                s1_valid_reg;
  reg [`KD_RQ_W-1:0] s1_req_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
    end else if (advance) begin
      s1_valid_reg <= s_req_valid;
    end
  end

  always @(posedge clk) begin
    if (advance & s_req_valid) begin
      s1_req_reg <= s_req_data;
    end
  end

  // Bit 0 of the epoch picks the bank, and only the allocation fields are read.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [          `KD_EPOCH_W-1:0] s1_epoch = s1_req_reg[`KD_RQ_EPOCH];
  wire [            `KD_GP_VW-1:0] s1_bank = s1_epoch[0] ? gp_bank1 : gp_bank0;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [           `KD_MODE_W-1:0] s1_mode = `KD_GP(s1_bank, `KD_GP_MODE, `KD_MODE_W);
  wire [              `KD_Q_W-1:0] s1_gmax = `KD_GP(s1_bank, `KD_GP_GMAX, `KD_Q_W);
  wire [              `KD_Q_W-1:0] s1_budget = `KD_GP(s1_bank, `KD_GP_BUDGET, `KD_Q_W);
  wire [              `KD_Q_W-1:0] s1_min_grant = `KD_GP(s1_bank, `KD_GP_MIN_GRANT, `KD_Q_W);
  wire [              `KD_Q_W-1:0] s1_demand = s1_req_reg[`KD_RQ_DEMAND];
  wire [              `KD_Q_W-1:0] s1_fixed = s1_req_reg[`KD_RQ_F];
  wire [           UNSERVED_W-1:0] s1_unserved = s1_req_reg[`KD_RQ_UNSERVED];

  // STAGE 2, CAP, EXCESS OVER F, RESERVE PRODUCTS
  reg                              s2_valid_reg;
  reg  [             `KD_RQ_W-1:0] s2_req_reg;
  reg  [           `KD_MODE_W-1:0] s2_mode_reg;
  reg  [              `KD_Q_W-1:0] s2_budget_reg;
  reg  [              `KD_Q_W-1:0] s2_min_grant_reg;
  reg  [              `KD_Q_W-1:0] s2_capped_reg;  // min(R, GMAX)
  reg  [                `KD_Q_W:0] s2_over_fixed_reg;  // R - F, signed
  reg  [     MUL_W+UNSERVED_W-1:0] s2_reserve_low_reg;
  reg  [MUL_HIGH_W+UNSERVED_W-1:0] s2_reserve_high_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s2_valid_reg <= 1'b0;
    end else if (advance) begin
      s2_valid_reg <= s1_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (advance & s1_valid_reg) begin
      s2_req_reg          <= s1_req_reg;
      s2_mode_reg         <= s1_mode;
      s2_budget_reg       <= s1_budget;
      s2_min_grant_reg    <= s1_min_grant;
      s2_capped_reg       <= (s1_demand < s1_gmax) ? s1_demand : s1_gmax;
      s2_over_fixed_reg   <= {1'b0, s1_demand} - {1'b0, s1_fixed};
      s2_reserve_low_reg  <= s1_min_grant[MUL_W-1:0] * s1_unserved;
      s2_reserve_high_reg <= s1_min_grant[`KD_Q_W-1:MUL_W] * s1_unserved;
    end
  end

  // STAGE 3, LIMITED GRANT, ASSURED PART, RESERVE
  reg                   s3_valid_reg;
  reg  [  `KD_RQ_W-1:0] s3_req_reg;
  reg  [`KD_MODE_W-1:0] s3_mode_reg;
  reg  [   `KD_Q_W-1:0] s3_budget_reg;
  reg  [   `KD_Q_W-1:0] s3_min_grant_reg;
  reg  [   `KD_Q_W-1:0] s3_limited_reg;
  reg  [   `KD_Q_W-1:0] s3_assured_reg;
  reg  [ RESERVE_W-1:0] s3_reserve_reg;

  wire [   `KD_Q_W-1:0] s2_assured_cap = s2_req_reg[`KD_RQ_A];

  always @(posedge clk) begin
    if (!rst_n) begin
      s3_valid_reg <= 1'b0;
    end else if (advance) begin
      s3_valid_reg <= s2_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (advance & s2_valid_reg) begin
      s3_req_reg       <= s2_req_reg;
      s3_mode_reg      <= s2_mode_reg;
      s3_budget_reg    <= s2_budget_reg;
      s3_min_grant_reg <= s2_min_grant_reg;
      s3_limited_reg   <= (s2_capped_reg > s2_min_grant_reg) ? s2_capped_reg : s2_min_grant_reg;
      if (s2_over_fixed_reg[`KD_Q_W]) begin
        s3_assured_reg <= {`KD_Q_W{1'b0}};
      end else if (s2_over_fixed_reg[`KD_Q_W-1:0] < s2_assured_cap) begin
        s3_assured_reg <= s2_over_fixed_reg[`KD_Q_W-1:0];
      end else begin
        s3_assured_reg <= s2_assured_cap;
      end
      s3_reserve_reg <= {{MUL_HIGH_W{1'b0}}, s2_reserve_low_reg} +
          {s2_reserve_high_reg, {MUL_W{1'b0}}};
    end
  end

  // STAGE 4, BASE AMOUNT
  reg s4_valid_reg;
  reg [`KD_RQ_W-1:0] s4_req_reg;
  reg [`KD_MODE_W-1:0] s4_mode_reg;
  reg [`KD_Q_W-1:0] s4_budget_reg;
  reg [`KD_Q_W-1:0] s4_base_reg;
  reg [RESERVE_W-1:0] s4_reserve_reg;

  wire [`KD_Q_W:0] s3_tier_sum = {1'b0, s3_req_reg[`KD_RQ_F]} + {1'b0, s3_assured_reg};
  wire [   `KD_Q_W-1:0] s3_tier_sat = s3_tier_sum[`KD_Q_W] ? {`KD_Q_W{1'b1}} :
      s3_tier_sum[`KD_Q_W-1:0];
  wire [   `KD_Q_W-1:0] s3_tier_base = (s3_tier_sat > s3_min_grant_reg) ? s3_tier_sat :
      s3_min_grant_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s4_valid_reg <= 1'b0;
    end else if (advance) begin
      s4_valid_reg <= s3_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (advance & s3_valid_reg) begin
      s4_req_reg     <= s3_req_reg;
      s4_mode_reg    <= s3_mode_reg;
      s4_budget_reg  <= s3_budget_reg;
      s4_reserve_reg <= s3_reserve_reg;
      case (s3_mode_reg)
        `KD_MODE_LIMITED: s4_base_reg <= s3_limited_reg;
        `KD_MODE_TIERED:  s4_base_reg <= s3_tier_base;
        default:          s4_base_reg <= s3_min_grant_reg;
      endcase
    end
  end

  // STAGE 5, SHARE
  // The weighted max-min share from kd_fair joins here. Until kd_fair is in
  // place the share is zero, so weighted and tiered modes grant the base.
  reg s5_valid_reg;
  reg [`KD_RQ_W-1:0] s5_req_reg;
  reg [`KD_Q_W-1:0] s5_budget_reg;
  reg [`KD_Q_W-1:0] s5_grant_reg;
  reg [RESERVE_W-1:0] s5_reserve_reg;

  wire [`KD_Q_W-1:0] share = {`KD_Q_W{1'b0}};
  wire [    `KD_Q_W:0] s4_with_share = {1'b0, s4_base_reg} +
      {1'b0, (s4_mode_reg == `KD_MODE_LIMITED) ? {`KD_Q_W{1'b0}} : share};

  always @(posedge clk) begin
    if (!rst_n) begin
      s5_valid_reg <= 1'b0;
    end else if (advance) begin
      s5_valid_reg <= s4_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (advance & s4_valid_reg) begin
      s5_req_reg     <= s4_req_reg;
      s5_budget_reg  <= s4_budget_reg;
      s5_reserve_reg <= s4_reserve_reg;
      s5_grant_reg   <= s4_with_share[`KD_Q_W] ? {`KD_Q_W{1'b1}} : s4_with_share[`KD_Q_W-1:0];
    end
  end

  // STAGE 6, RESERVE PLUS GRANT
  reg                 s6_valid_reg;
  // The request word rides along whole, and the last stage uses part of it.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [ `KD_RQ_W-1:0] s6_req_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [  `KD_Q_W-1:0] s6_budget_reg;
  reg [  `KD_Q_W-1:0] s6_grant_reg;
  reg [RESERVE_W-1:0] s6_reserve_reg;
  reg [  RESERVE_W:0] s6_need_reg;  // reserve + grant

  always @(posedge clk) begin
    if (!rst_n) begin
      s6_valid_reg <= 1'b0;
    end else if (advance) begin
      s6_valid_reg <= s5_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (advance & s5_valid_reg) begin
      s6_req_reg     <= s5_req_reg;
      s6_budget_reg  <= s5_budget_reg;
      s6_grant_reg   <= s5_grant_reg;
      s6_reserve_reg <= s5_reserve_reg;
      s6_need_reg    <= {1'b0, s5_reserve_reg} + {{(RESERVE_W + 1 - `KD_Q_W) {1'b0}}, s5_grant_reg};
    end
  end

  // LEDGER
  // The ledger keeps the budget left in the cycle (B - U) rather than U, so
  // that one subtract and compare per grant closes the loop in one clock.
  reg ledger_valid_reg;  // a cycle has been opened
  reg [`KD_CYCLE_W-1:0] ledger_cycle_reg;
  reg [`KD_Q_W-1:0] ledger_budget_reg;
  reg [`KD_Q_W-1:0] left_reg;
  reg [`KD_Q_W:0] credit_reg;  // cancelled quanta not yet returned
  reg last_valid_reg;
  reg [`KD_ONU_W-1:0] last_onu_reg;

  wire ledger_step = advance & s6_valid_reg;
  wire [`KD_CYCLE_W-1:0] s6_cycle = s6_req_reg[`KD_RQ_CYCLE];
  wire s6_opens = s6_req_reg[`KD_RQ_NEWCYC] | ~ledger_valid_reg | (s6_cycle != ledger_cycle_reg);
  wire [`KD_Q_W-1:0] left_now = s6_opens ? s6_budget_reg : left_reg;

  // Only the signs and the low bits of the differences are used.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [RESERVE_W+1:0] after_need = {{(RESERVE_W + 2 - `KD_Q_W) {1'b0}}, left_now} -
      {1'b0, s6_need_reg};
  wire [RESERVE_W:0] after_reserve = {{(RESERVE_W + 1 - `KD_Q_W) {1'b0}}, left_now} -
      {1'b0, s6_reserve_reg};
  /* verilator lint_on UNUSEDSIGNAL */
  wire fits = ~after_need[RESERVE_W+1];
  wire reserve_fits = ~after_reserve[RESERVE_W];

  reg [`KD_Q_W-1:0] grant;
  reg [`KD_Q_W-1:0] left_next;

  always @(*) begin
    if (fits) begin
      grant     = s6_grant_reg;
      left_next = left_now - s6_grant_reg;
    end else if (reserve_fits) begin
      grant     = after_reserve[`KD_Q_W-1:0];
      left_next = s6_reserve_reg[`KD_Q_W-1:0];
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
      last_valid_reg   <= 1'b0;
    end else if (ledger_step) begin
      ledger_valid_reg <= 1'b1;
      last_valid_reg   <= 1'b1;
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
      last_onu_reg     <= s6_req_reg[`KD_RQ_ONU];
      if (s6_opens) begin
        ledger_budget_reg <= s6_budget_reg;
      end
    end else if (ledger_valid_reg) begin
      left_reg <= refill_over ? ledger_budget_reg : refilled[`KD_Q_W-1:0];
    end
  end

  // OUTPUT
  reg                 out_valid_reg;
  reg  [`KD_GR_W-1:0] out_data_reg;

  wire [`KD_GR_W-1:0] grant_word;

  assign grant_word[`KD_GR_TYPE]   = `KD_GT_GATE;
  assign grant_word[`KD_GR_LINK]   = s6_req_reg[`KD_RQ_LINK];
  assign grant_word[`KD_GR_ONU]    = s6_req_reg[`KD_RQ_ONU];
  assign grant_word[`KD_GR_LLID]   = s6_req_reg[`KD_RQ_LLID];
  assign grant_word[`KD_GR_SERIAL] = s6_req_reg[`KD_RQ_SERIAL];
  assign grant_word[`KD_GR_EPOCH]  = s6_req_reg[`KD_RQ_EPOCH];
  assign grant_word[`KD_GR_CYCLE]  = s6_cycle;
  assign grant_word[`KD_GR_GRANT]  = grant;
  assign grant_word[`KD_GR_RTT]    = s6_req_reg[`KD_RQ_RTT];
  assign grant_word[`KD_GR_BUNDLE] = last_valid_reg & (last_onu_reg == s6_req_reg[`KD_RQ_ONU]);
  assign grant_word[`KD_GR_OP]     = s6_req_reg[`KD_RQ_OP];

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
