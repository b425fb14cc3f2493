// Level search: four-way search of the sorted table for the last line under the budget.
`include "kd_defs.vh"

module kd_fair_search #(
    parameter NLINK = `KD_NLINK
) (
    input wire clk,
    input wire rst_n,

    // START, IN THE CLOCK OF THE TABLE WRITE
    input  wire                 start,
    input  wire [  `KD_Q_W-1:0] start_excess,   // X
    input  wire [`KD_SUM_W-1:0] start_reserve,
    output wire                 start_ready,
    output wire                 write_ready,    // no read of the table is left
    output wire                 ending,         // ready for a new operation

    // TABLE
    // The key of the top entry is not read, because the line through it is the total demand.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [NLINK*`KD_LEVEL_W-1:0] key_vec,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [  NLINK*`KD_SUM_W-1:0] demand_sum_vec,
    input wire [ NLINK*`KD_WSUM_W-1:0] weight_sum_vec,

    // RESULT
    output wire                  m_res_valid,
    input  wire                  m_res_ready,
    output wire [   `KD_Q_W-1:0] m_res_demand_sum,   // demand below the last line
    output wire [`KD_WSUM_W-1:0] m_res_weight_rest,  // weight at and above it
    output wire                  m_res_inf,
    output wire [   `KD_Q_W-1:0] m_res_excess,
    output wire [ `KD_SUM_W-1:0] m_res_reserve
);

  localparam KW = `KD_LEVEL_W;
  localparam DW = `KD_SUM_W;
  localparam WW = `KD_WSUM_W;
  localparam QW = `KD_Q_W;
  localparam FW = `KD_FRAC_W;
  localparam STEPS = ($clog2(NLINK) + 1) / 2;
  localparam BASE_W = 2 * STEPS;
  localparam STEP_W = $clog2(STEPS);
  localparam EW = 1 + KW + DW + WW;  // probe: outside flag, key, demand sum, weight sum
  localparam [STEP_W-1:0] LAST_STEP = STEPS[STEP_W-1:0] - 1'b1;
  localparam PROD_HIGH_W = WW + KW - 2 * 16;  // key bits above 32 times the weight rest
  localparam HIGH_W = PROD_HIGH_W + 2;  // signed X[23:16] less that product
  localparam LOW_W = DW + 2;

  // CONTROL
  reg               active_reg;
  reg  [STEP_W-1:0] step_reg;
  reg  [       1:0] sub_reg;
  reg               res_valid_reg;

  wire              last = active_reg & (step_reg == LAST_STEP) & (sub_reg == 2'd3);
  wire              advance = ~(last & res_valid_reg & ~m_res_ready);

  // An operation taken at the port in an ending clock reaches its table write no earlier
  // than the last clock of this search. A held result also stops new operations, because with
  // 16 links the search is shorter than the divide.
  localparam PHASE_W = STEP_W + 2;
  localparam integer ENDING = 4 * STEPS - 7;
  wire [PHASE_W-1:0] phase = {step_reg, sub_reg};

  assign start_ready = ~active_reg | (last & advance);
  assign ending = (~active_reg | (phase >= ENDING[PHASE_W-1:0])) & ~res_valid_reg;
  assign write_ready = ~active_reg | (step_reg == LAST_STEP);

  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg <= 1'b0;
      step_reg <= {STEP_W{1'b0}};
      sub_reg <= 2'd0;
    end else if (start & start_ready) begin
      active_reg <= 1'b1;
      step_reg <= {STEP_W{1'b0}};
      sub_reg <= 2'd0;
    end else if (active_reg & advance) begin
      sub_reg <= sub_reg + 2'd1;
      if (sub_reg == 2'd3) begin
        step_reg <= step_reg + 1'b1;
        if (step_reg == LAST_STEP) active_reg <= 1'b0;
      end
    end
  end

  // PER-SEARCH VALUES
  reg  [    QW-1:0] excess_reg;
  reg  [    DW-1:0] reserve_reg;
  reg               inf_reg;
  reg  [    WW-1:0] total_weight_reg;
  reg  [BASE_W-1:0] base_reg;
  reg  [    QW-1:0] cap_demand_reg;
  reg  [    WW-1:0] cap_rest_reg;

  wire [    DW-1:0] total_demand = demand_sum_vec[(NLINK-1)*DW+:DW];
  wire [    WW-1:0] total_weight = weight_sum_vec[(NLINK-1)*WW+:WW];

  always @(posedge clk) begin
    if (start & start_ready) begin
      excess_reg  <= start_excess;
      reserve_reg <= start_reserve;
    end
    if (active_reg & (step_reg == {STEP_W{1'b0}}) & (sub_reg == 2'd0)) begin
      inf_reg <= total_demand <= {{(DW - QW) {1'b0}}, excess_reg};
      total_weight_reg <= total_weight;
    end
  end

  // PROBE CANDIDATES
  // Step s splits the block left by step s - 1 into four and probes the last entry of each of
  // the lower three quarters, so the candidates of one probe are 4^s table positions.
  wire [EW-1:0] probe_at[0:STEPS-1][0:2];

  genvar s;
  genvar j;
  genvar b;
  generate
    for (s = 0; s < STEPS; s = s + 1) begin : step
      localparam QUARTER = 1 << (2 * (STEPS - 1 - s));
      localparam NBLOCK = 1 << (2 * s);
      for (j = 0; j < 3; j = j + 1) begin : probe
        wire [NBLOCK*EW-1:0] candidates;
        for (b = 0; b < NBLOCK; b = b + 1) begin : block
          localparam POS = b * 4 * QUARTER + (j + 1) * QUARTER - 1;
          if (POS < NLINK) begin : in_table
            assign candidates[b*EW+:EW] = {
              1'b0, key_vec[POS*KW+:KW], demand_sum_vec[POS*DW+:DW], weight_sum_vec[POS*WW+:WW]
            };
          end else begin : past_table
            assign candidates[b*EW+:EW] = {1'b1, {(EW - 1) {1'b0}}};
          end
        end
        if (s == 0) begin : fixed
          assign probe_at[s][j] = candidates;
        end else begin : chosen
          wire [2*s-1:0] block_index = base_reg[BASE_W-1-:2*s];
          assign probe_at[s][j] = candidates[block_index*EW+:EW];
        end
      end
    end
  endgenerate

  // STAGE A, READ
  reg     [         KW-1:0] a_key_reg      [0:2];
  reg     [         DW-1:0] a_sum_reg      [0:2];
  reg     [         WW-1:0] a_rest_reg     [0:2];
  reg     [            2:0] a_outside_reg;

  // STAGE B, PRODUCTS
  reg     [           31:0] b_prod_low_reg [0:2];
  reg     [           31:0] b_prod_mid_reg [0:2];
  reg     [PROD_HIGH_W-1:0] b_prod_high_reg[0:2];
  reg     [         DW-1:0] b_sum_reg      [0:2];
  reg     [         WW-1:0] b_rest_reg     [0:2];
  reg     [            2:0] b_outside_reg;

  // STAGE C, SUMS
  reg     [      LOW_W-1:0] c_low_reg      [0:2];
  reg     [     HIGH_W-1:0] c_high_reg     [0:2];
  reg     [         QW-1:0] c_sum_reg      [0:2];
  reg     [         WW-1:0] c_rest_reg     [0:2];
  reg     [            2:0] c_outside_reg;

  integer                   k;

  always @(posedge clk) begin
    if (advance) begin
      for (k = 0; k < 3; k = k + 1) begin
        // A: probe k of the current step and the weight above it
        a_outside_reg[k] <= probe_at[step_reg][k][EW-1];
        a_key_reg[k] <= probe_at[step_reg][k][EW-2-:KW];
        a_sum_reg[k] <= probe_at[step_reg][k][WW+:DW];
        a_rest_reg[k] <= total_weight - probe_at[step_reg][k][WW-1:0];

        // B: key times weight rest in three 16-bit pieces
        b_prod_low_reg[k] <= a_key_reg[k][15:0] * a_rest_reg[k];
        b_prod_mid_reg[k] <= a_key_reg[k][31:16] * a_rest_reg[k];
        b_prod_high_reg[k] <= a_key_reg[k][KW-1:32] * a_rest_reg[k];
        b_sum_reg[k] <= a_sum_reg[k];
        b_rest_reg[k] <= a_rest_reg[k];
        b_outside_reg[k] <= a_outside_reg[k];

        // C: the line rounded up to whole quanta, split below and above bit 16 of X
        c_low_reg[k] <= {2'b00, b_sum_reg[k]} + {{(LOW_W - 32) {1'b0}}, b_prod_mid_reg[k]} +
            {{(LOW_W - 16) {1'b0}}, b_prod_low_reg[k][31:16]} +
            {{(LOW_W - 1) {1'b0}}, |b_prod_low_reg[k][15:0]};
        c_high_reg[k] <= {{(HIGH_W - 8) {1'b0}}, excess_reg[QW-1:FW]} - {2'b00, b_prod_high_reg[k]};
        c_sum_reg[k] <= b_sum_reg[k][QW-1:0];
        c_rest_reg[k] <= b_rest_reg[k];
        c_outside_reg[k] <= b_outside_reg[k];
      end
    end
  end

  // STAGE D, COMPARE AND NARROW
  // Probe k passes when its line is within X. The lines rise with position, so the passing
  // probes are the lowest ones and the highest of them bounds the search from below.
  reg [2:0] pass;
  integer n;

  always @(*) begin
    for (n = 0; n < 3; n = n + 1) begin
      pass[n] = ~c_outside_reg[n] & ~c_high_reg[n][HIGH_W-1] &
          (c_low_reg[n][LOW_W-1:QW] == {(LOW_W - QW) {1'b0}}) &
          (c_low_reg[n][QW-1:0] <= {c_high_reg[n][7:0], excess_reg[FW-1:0]});
    end
  end

  wire [1:0] passed = pass[2] ? 2'd3 : pass[1] ? 2'd2 : pass[0] ? 2'd1 : 2'd0;
  wire first_step = (step_reg == {STEP_W{1'b0}});
  wire [BASE_W-1:0] base_from = first_step ? {BASE_W{1'b0}} : base_reg;
  wire [BASE_W-1:0] base_step = {{(BASE_W - 2) {1'b0}}, passed} << (2 * (LAST_STEP - step_reg));

  reg [QW-1:0] next_demand;
  reg [WW-1:0] next_rest;

  always @(*) begin
    if (passed != 2'd0) begin
      next_demand = c_sum_reg[passed-1];
      next_rest   = c_rest_reg[passed-1];
    end else if (first_step) begin
      next_demand = {QW{1'b0}};
      next_rest   = total_weight_reg;
    end else begin
      next_demand = cap_demand_reg;
      next_rest   = cap_rest_reg;
    end
  end

  always @(posedge clk) begin
    if (active_reg & (sub_reg == 2'd3) & advance) begin
      base_reg <= base_from | base_step;
      cap_demand_reg <= next_demand;
      cap_rest_reg <= next_rest;
    end
  end

  // RESULT
  reg [QW-1:0] res_demand_reg;
  reg [WW-1:0] res_rest_reg;
  reg          res_inf_reg;
  reg [QW-1:0] res_excess_reg;
  reg [DW-1:0] res_reserve_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      res_valid_reg <= 1'b0;
    end else if (last & advance) begin
      res_valid_reg <= 1'b1;
    end else if (m_res_ready) begin
      res_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (last & advance) begin
      res_demand_reg  <= next_demand;
      res_rest_reg    <= next_rest;
      res_inf_reg     <= inf_reg;
      res_excess_reg  <= excess_reg;
      res_reserve_reg <= reserve_reg;
    end
  end

  assign m_res_valid = res_valid_reg;
  assign m_res_demand_sum = res_demand_reg;
  assign m_res_weight_rest = res_rest_reg;
  assign m_res_inf = res_inf_reg;
  assign m_res_excess = res_excess_reg;
  assign m_res_reserve = res_reserve_reg;

endmodule
