// Weighted share of one request from the water level, with the per-link carry store.
`include "kd_defs.vh"

module kd_alloc_share #(
    parameter NLINK  = `KD_NLINK,
    parameter PASS_W = 1
) (
    input wire clk,
    input wire rst_n,

    // The whole pipeline moves together with the stages after it.
    input wire advance,

    // REQUEST IN
    input wire                    s_valid,
    input wire [  `KD_LINK_W-1:0] s_link,
    input wire [`KD_WEIGHT_W-1:0] s_weight,
    input wire [ `KD_LEVEL_W-1:0] s_level,
    input wire [     `KD_Q_W-1:0] s_base,
    input wire [     `KD_Q_W-1:0] s_excess,
    input wire [      PASS_W-1:0] s_pass,

    // GRANT OUT
    output wire                            m_valid,
    output wire [             `KD_Q_W-1:0] m_grant,
    output wire                            m_below,      // share below D, the carry is kept
    output wire [`KD_CARRY_W-`KD_FRAC_W:0] m_share,      // saturated at 2^8
    output wire [          `KD_FRAC_W-1:0] m_remainder,
    output wire [              PASS_W-1:0] m_pass,

    // CARRY WRITE AFTER THE LEDGER
    input wire                   carry_wr_valid,
    input wire [ `KD_LINK_W-1:0] carry_wr_link,
    input wire [`KD_CARRY_W-1:0] carry_wr_data,

    output wire busy
);

  // The level splits into two 16-bit pieces and an 8-bit top piece.
  localparam TOP_W = `KD_LEVEL_W - 2 * `KD_FRAC_W;
  localparam PART_W = `KD_WEIGHT_W + `KD_FRAC_W;
  localparam TOP_PART_W = `KD_WEIGHT_W + TOP_W;
  localparam QUOT_W = 32;  // floor((w * L + c) / 2^16) stays below 2^32
  localparam CARRY_W = `KD_CARRY_W;
  localparam CARRY_INT_W = CARRY_W - `KD_FRAC_W;
  localparam OWED_W = CARRY_INT_W + 1;
  localparam [OWED_W-1:0] OWED_FULL = {1'b1, {CARRY_INT_W{1'b0}}};  // 2^8 TQ or more fills the carry

  // CARRY STORAGE
  // The carry is read on entry and written by kd_alloc after the ledger, without a bypass.
  // That is safe only because a link's next granting request is accepted after its window
  // is placed, which is long after the write.
  reg [CARRY_W-1:0] carry_mem[0:NLINK-1];  // contents are never reset
  reg [NLINK-1:0] carry_kept_reg;  // zero carry until first written

  wire [CARRY_W-1:0] carry_read = carry_kept_reg[s_link] ? carry_mem[s_link] : {CARRY_W{1'b0}};

  // STAGE 1, PARTIAL PRODUCTS
  reg m1_valid_reg;
  reg m1_unbounded_reg;
  reg [PART_W-1:0] m1_low_reg;  // w * L[15:0]
  reg [PART_W-1:0] m1_mid_reg;  // w * L[31:16]
  reg [TOP_PART_W-1:0] m1_top_reg;  // w * L[39:32]
  reg [CARRY_W-1:0] m1_carry_reg;
  reg [`KD_Q_W-1:0] m1_base_reg;
  reg [`KD_Q_W-1:0] m1_excess_reg;
  reg [PASS_W-1:0] m1_pass_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      m1_valid_reg <= 1'b0;
    end else if (advance) begin
      m1_valid_reg <= s_valid;
    end
  end

  always @(posedge clk) begin
    if (advance & s_valid) begin
      m1_unbounded_reg <= (s_level == `KD_LEVEL_INF);
      m1_low_reg       <= s_weight * s_level[`KD_FRAC_W-1:0];
      m1_mid_reg       <= s_weight * s_level[2*`KD_FRAC_W-1:`KD_FRAC_W];
      m1_top_reg       <= s_weight * s_level[`KD_LEVEL_W-1:2*`KD_FRAC_W];
      m1_carry_reg     <= carry_read;
      m1_base_reg      <= s_base;
      m1_excess_reg    <= s_excess;
      m1_pass_reg      <= s_pass;
    end
  end

  // STAGE 2, LOW SUM WITH THE CARRY, HIGH SUM, FULL GRANT
  reg               m2_valid_reg;
  reg               m2_unbounded_reg;
  reg [   PART_W:0] m2_low_reg;  // w * L[15:0] + c
  reg [ QUOT_W-1:0] m2_high_reg;  // w * L[39:16]
  reg [`KD_Q_W-1:0] m2_base_reg;
  reg [`KD_Q_W-1:0] m2_excess_reg;
  reg [`KD_Q_W-1:0] m2_full_reg;  // base + D
  reg [ PASS_W-1:0] m2_pass_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      m2_valid_reg <= 1'b0;
    end else if (advance) begin
      m2_valid_reg <= m1_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (advance & m1_valid_reg) begin
      m2_unbounded_reg <= m1_unbounded_reg;
      m2_low_reg <= {1'b0, m1_low_reg} + {{(PART_W + 1 - CARRY_W) {1'b0}}, m1_carry_reg};
      m2_high_reg <= {{(QUOT_W - PART_W) {1'b0}}, m1_mid_reg} + {m1_top_reg, {`KD_FRAC_W{1'b0}}};
      m2_base_reg <= m1_base_reg;
      m2_excess_reg <= m1_excess_reg;
      m2_full_reg <= m1_base_reg + m1_excess_reg;
      m2_pass_reg <= m1_pass_reg;
    end
  end

  // STAGE 3, QUOTIENT
  reg                  m3_valid_reg;
  reg                  m3_unbounded_reg;
  reg [    QUOT_W-1:0] m3_quotient_reg;
  reg [`KD_FRAC_W-1:0] m3_remainder_reg;
  reg [   `KD_Q_W-1:0] m3_base_reg;
  reg [   `KD_Q_W-1:0] m3_excess_reg;
  reg [   `KD_Q_W-1:0] m3_full_reg;
  reg [    PASS_W-1:0] m3_pass_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      m3_valid_reg <= 1'b0;
    end else if (advance) begin
      m3_valid_reg <= m2_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (advance & m2_valid_reg) begin
      m3_unbounded_reg <= m2_unbounded_reg;
      m3_quotient_reg  <= m2_high_reg +
          {{(QUOT_W - (PART_W + 1 - `KD_FRAC_W)) {1'b0}}, m2_low_reg[PART_W:`KD_FRAC_W]};
      m3_remainder_reg <= m2_low_reg[`KD_FRAC_W-1:0];
      m3_base_reg <= m2_base_reg;
      m3_excess_reg <= m2_excess_reg;
      m3_full_reg <= m2_full_reg;
      m3_pass_reg <= m2_pass_reg;
    end
  end

  // STAGE 4, SHARE AND GRANT
  // Neither base + share nor base + D exceeds max(min(R, P), base), so the
  // grant needs no saturation.
  reg m4_valid_reg;
  reg [`KD_Q_W-1:0] m4_grant_reg;
  reg m4_below_reg;
  reg [OWED_W-1:0] m4_share_reg;
  reg [`KD_FRAC_W-1:0] m4_remainder_reg;
  reg [PASS_W-1:0] m4_pass_reg;

  wire below_demand = ~m3_unbounded_reg &
      (m3_quotient_reg < {{(QUOT_W - `KD_Q_W) {1'b0}}, m3_excess_reg});
  wire [`KD_Q_W-1:0] partial_grant = m3_base_reg + m3_quotient_reg[`KD_Q_W-1:0];
  wire share_over = |m3_quotient_reg[QUOT_W-1:CARRY_INT_W];
  wire [OWED_W-1:0] share_saturated = share_over ? OWED_FULL :
      {1'b0, m3_quotient_reg[CARRY_INT_W-1:0]};

  always @(posedge clk) begin
    if (!rst_n) begin
      m4_valid_reg <= 1'b0;
    end else if (advance) begin
      m4_valid_reg <= m3_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (advance & m3_valid_reg) begin
      m4_grant_reg     <= below_demand ? partial_grant : m3_full_reg;
      m4_below_reg     <= below_demand;
      m4_share_reg     <= share_saturated;
      m4_remainder_reg <= m3_remainder_reg;
      m4_pass_reg      <= m3_pass_reg;
    end
  end

  // CARRY WRITE
  always @(posedge clk) begin
    if (carry_wr_valid) begin
      carry_mem[carry_wr_link] <= carry_wr_data;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      carry_kept_reg <= {NLINK{1'b0}};
    end else if (carry_wr_valid) begin
      carry_kept_reg[carry_wr_link] <= 1'b1;
    end
  end

  assign m_valid     = m4_valid_reg;
  assign m_grant     = m4_grant_reg;
  assign m_below     = m4_below_reg;
  assign m_share     = m4_share_reg;
  assign m_remainder = m4_remainder_reg;
  assign m_pass      = m4_pass_reg;
  assign busy        = m1_valid_reg | m2_valid_reg | m3_valid_reg | m4_valid_reg;

endmodule
