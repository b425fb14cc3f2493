// Level divider: radix-16 restoring division of the excess left over the weight left.
`include "kd_defs.vh"

module kd_fair_div (
    input wire clk,
    input wire rst_n,

    // SEARCH RESULT
    input  wire                  s_valid,
    output wire                  s_ready,
    input  wire [   `KD_Q_W-1:0] s_demand_sum,
    input  wire [`KD_WSUM_W-1:0] s_weight_rest,
    input  wire                  s_inf,
    input  wire [   `KD_Q_W-1:0] s_excess,
    input  wire [ `KD_SUM_W-1:0] s_reserve,

    // LEVEL RESULT
    output wire                m_lv_valid,
    input  wire                m_lv_ready,
    output wire [`KD_FL_W-1:0] m_lv_data
);

  localparam QW = `KD_Q_W;
  localparam WW = `KD_WSUM_W;
  localparam LW = `KD_LEVEL_W;
  localparam DIGITS = LW / 4;
  localparam COUNT_W = $clog2(DIGITS + 1);
  localparam REM_W = WW + 4;  // partial remainder with the next digit shifted in

  // STATES
  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_RUN = 2'd1;
  localparam [1:0] ST_DONE = 2'd2;

  reg [1:0] state_reg;
  reg [COUNT_W-1:0] count_reg;
  reg [LW-1:0] shift_reg;  // dividend digits out at the top, quotient digits in at the bottom
  reg [WW-1:0] rem_reg;
  reg [REM_W-1:0] multiple_reg[1:15];
  reg [`KD_SUM_W-1:0] reserve_reg;

  wire take = s_valid & s_ready;
  wire zero_rest = (s_weight_rest == {WW{1'b0}});

  // The input is taken only when idle, so that m_lv_ready does not reach the search.
  assign s_ready = (state_reg == ST_IDLE);

  // MULTIPLES
  // Every multiple of the divisor up to 15 is a sum of at most three shifted copies.
  wire [REM_W-1:0] d1 = {4'd0, s_weight_rest};
  wire [REM_W-1:0] d2 = d1 << 1;
  wire [REM_W-1:0] d4 = d1 << 2;
  wire [REM_W-1:0] d8 = d1 << 3;
  wire [REM_W-1:0] d16 = d1 << 4;

  always @(posedge clk) begin
    if (take) begin
      multiple_reg[1]  <= d1;
      multiple_reg[2]  <= d2;
      multiple_reg[3]  <= d2 + d1;
      multiple_reg[4]  <= d4;
      multiple_reg[5]  <= d4 + d1;
      multiple_reg[6]  <= d4 + d2;
      multiple_reg[7]  <= d8 - d1;
      multiple_reg[8]  <= d8;
      multiple_reg[9]  <= d8 + d1;
      multiple_reg[10] <= d8 + d2;
      multiple_reg[11] <= d8 + d2 + d1;
      multiple_reg[12] <= d8 + d4;
      multiple_reg[13] <= d8 + d4 + d1;
      multiple_reg[14] <= d16 - d2;
      multiple_reg[15] <= d16 - d1;
    end
  end

  // DIGIT
  // The passing multiples form a thermometer, so the digit is its length and the remainder
  // is taken from its top.
  wire [REM_W-1:0] partial = {rem_reg, shift_reg[LW-1-:4]};
  reg [16:0] pass;
  reg [WW-1:0] diff[0:15];
  reg [3:0] digit;
  reg [WW-1:0] rem_next;
  integer m;

  always @(*) begin
    pass[0] = 1'b1;
    diff[0] = partial[WW-1:0];
    for (m = 1; m < 16; m = m + 1) begin
      pass[m] = partial >= multiple_reg[m];
      diff[m] = partial[WW-1:0] - multiple_reg[m][WW-1:0];
    end
    pass[16] = 1'b0;
    digit = 4'd0;
    rem_next = {WW{1'b0}};
    for (m = 1; m < 16; m = m + 1) begin
      digit = digit + {3'd0, pass[m]};
    end
    for (m = 0; m < 16; m = m + 1) begin
      if (pass[m] & ~pass[m+1]) rem_next = rem_next | diff[m];
    end
  end

  // SEQUENCE
  // The dividend is the excess left times 2^16, so its low four digits are zero.
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
    end else begin
      case (state_reg)
        ST_IDLE: if (s_valid) state_reg <= (s_inf | zero_rest) ? ST_DONE : ST_RUN;
        ST_RUN:  if (count_reg == DIGITS[COUNT_W-1:0] - 1'b1) state_reg <= ST_DONE;
        ST_DONE: if (m_lv_ready) state_reg <= ST_IDLE;
        default: state_reg <= ST_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (take) begin
      count_reg <= {COUNT_W{1'b0}};
      rem_reg <= {WW{1'b0}};
      shift_reg <= (s_inf | zero_rest) ? `KD_LEVEL_INF : {s_excess - s_demand_sum, {(LW - QW) {1'b0}}};
      reserve_reg <= s_reserve;
    end else if (state_reg == ST_RUN) begin
      count_reg <= count_reg + 1'b1;
      rem_reg   <= rem_next;
      shift_reg <= {shift_reg[LW-5:0], digit};
    end
  end

  // The output is gated with rst_n so that it drops in the first clock of a reset.
  assign m_lv_valid = rst_n & (state_reg == ST_DONE);
  assign m_lv_data  = {reserve_reg, shift_reg};

endmodule
