// Water level of the weighted max-min share over the level table, with the tiered reserve.
`include "kd_defs.vh"

module kd_fair #(
    parameter NLINK = `KD_NLINK
) (
    input wire clk,
    input wire rst_n,

    // LEVEL OPERATIONS
    input  wire                s_op_valid,
    output wire                s_op_ready,
    input  wire [`KD_FO_W-1:0] s_op_data,

    // LEVEL RESULTS
    output wire                m_lv_valid,
    input  wire                m_lv_ready,
    output wire [`KD_FL_W-1:0] m_lv_data
);

  localparam QW = `KD_Q_W;
  localparam WTW = `KD_WEIGHT_W;
  localparam KW = `KD_LEVEL_W;
  localparam LW = `KD_LINK_W;
  localparam DW = `KD_SUM_W;
  localparam WW = `KD_WSUM_W;
  localparam FW = `KD_FRAC_W;
  localparam RW = 49;  // reciprocal, 2^48 for weight 1
  localparam LINK_AW = $clog2(NLINK);
  localparam OLD_W = QW + QW + WTW;  // base, demand and weight of one link

  // OPERATION FIELDS
  // A zero weight makes a zero entry, whatever demand and base come with it.
  function [`KD_FO_W-1:0] clean;
    input [`KD_FO_W-1:0] op;
    begin
      clean = op;
      if (op[`KD_FO_WEIGHT] == {WTW{1'b0}}) begin
        clean[`KD_FO_DEMAND] = {QW{1'b0}};
        clean[`KD_FO_BASE]   = {QW{1'b0}};
      end
    end
  endfunction

  reg run_reg;

  always @(posedge clk) begin
    if (!rst_n) run_reg <= 1'b0;
    else run_reg <= 1'b1;
  end

  // KEY PIPELINE
  // The key floor(D * 2^16 / w) is floor(D * R / 2^32) with the reciprocal R = ceil(2^48 / w),
  // exact for 24-bit D. R has 49 bits only for weight 1, which takes D * 2^16 directly.
  reg key_a_valid_reg;
  reg [`KD_FO_W-1:0] key_a_op_reg;
  reg key_b_valid_reg;
  reg [`KD_FO_W-1:0] key_b_op_reg;
  reg [RW-1:0] key_b_recip_reg;
  reg key_c_valid_reg;
  reg [`KD_FO_W-1:0] key_c_op_reg;
  reg key_c_unit_reg;
  reg [31:0] key_c_prod_reg[0:2];  // D[15:0] times the three 16-bit parts of R
  reg [23:0] key_c_prod_high_reg[0:2];  // D[23:16] times the three 16-bit parts of R
  reg key_d_valid_reg;
  reg [`KD_FO_W-1:0] key_d_op_reg;
  reg key_d_unit_reg;
  // The product bits below 2^32 fall out of the key.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [33:0] key_d_mid_reg;  // product bits from 2^16 up, without the part of weight 2^32
  /* verilator lint_on UNUSEDSIGNAL */
  reg [KW-1:0] key_d_upper_reg;  // product bits from 2^32 up, without the carry from below

  wire slot_free;
  wire load = key_d_valid_reg & slot_free;
  wire key_d_free = ~key_d_valid_reg | load;
  wire key_c_free = ~key_c_valid_reg | key_d_free;
  wire key_b_free = ~key_b_valid_reg | key_c_free;
  wire key_a_free = ~key_a_valid_reg | key_b_free;

  wire [RW-1:0] recip;

  kd_fair_recip u_recip (
      .weight(key_a_op_reg[`KD_FO_WEIGHT]),
      .recip (recip)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      key_a_valid_reg <= 1'b0;
      key_b_valid_reg <= 1'b0;
      key_c_valid_reg <= 1'b0;
      key_d_valid_reg <= 1'b0;
    end else begin
      if (key_a_free) key_a_valid_reg <= s_op_valid & s_op_ready;
      if (key_b_free) key_b_valid_reg <= key_a_valid_reg;
      if (key_c_free) key_c_valid_reg <= key_b_valid_reg;
      if (key_d_free) key_d_valid_reg <= key_c_valid_reg;
    end
  end

  wire [QW-1:0] key_b_demand = key_b_op_reg[`KD_FO_DEMAND];
  integer i;

  always @(posedge clk) begin
    if (key_a_free & s_op_valid) key_a_op_reg <= clean(s_op_data);

    if (key_b_free & key_a_valid_reg) begin
      key_b_op_reg <= key_a_op_reg;
      key_b_recip_reg <= recip;
    end

    if (key_c_free & key_b_valid_reg) begin
      key_c_op_reg   <= key_b_op_reg;
      key_c_unit_reg <= key_b_recip_reg[RW-1];
      for (i = 0; i < 3; i = i + 1) begin
        key_c_prod_reg[i] <= key_b_demand[15:0] * key_b_recip_reg[16*i+:16];
        key_c_prod_high_reg[i] <= key_b_demand[QW-1:16] * key_b_recip_reg[16*i+:16];
      end
    end

    if (key_d_free & key_c_valid_reg) begin
      key_d_op_reg <= key_c_op_reg;
      key_d_unit_reg <= key_c_unit_reg;
      key_d_mid_reg <= {2'd0, key_c_prod_reg[1]} + {10'd0, key_c_prod_high_reg[0]} +
          {18'd0, key_c_prod_reg[0][31:16]};
      key_d_upper_reg <= {8'd0, key_c_prod_reg[2]} + {16'd0, key_c_prod_high_reg[1]} +
          {key_c_prod_high_reg[2], 16'd0};
    end
  end

  wire [QW-1:0] key_d_demand = key_d_op_reg[`KD_FO_DEMAND];
  wire [KW-1:0] key_d_sum = key_d_upper_reg + {22'd0, key_d_mid_reg[33:16]};
  wire [KW-1:0] load_key = key_d_unit_reg ? {key_d_demand, {FW{1'b0}}} : key_d_sum;

  // UPDATE SLOT
  // One operation at a time: a compare clock, then a write clock once no search reads the
  // table. The next operation loads in the clock of the write, so its compare sees the
  // written table.
  reg slot_valid_reg;
  reg slot_write_phase_reg;
  reg [`KD_FO_W-1:0] slot_op_reg;
  reg [DW-1:0] slot_reserve_reg;

  wire search_start_ready;
  wire search_write_ready;
  wire slot_search = slot_op_reg[`KD_FO_SEARCH];
  wire slot_compare = slot_valid_reg & ~slot_write_phase_reg;
  wire slot_write = slot_valid_reg & slot_write_phase_reg &
      (slot_search ? search_start_ready : search_write_ready);

  assign slot_free = ~slot_valid_reg | slot_write;

  always @(posedge clk) begin
    if (!rst_n) begin
      slot_valid_reg <= 1'b0;
      slot_write_phase_reg <= 1'b0;
    end else if (load) begin
      slot_valid_reg <= 1'b1;
      slot_write_phase_reg <= 1'b0;
    end else if (slot_write) begin
      slot_valid_reg <= 1'b0;
    end else if (slot_compare) begin
      slot_write_phase_reg <= 1'b1;
    end
  end

  // The live and served bits are taken at load, because the compare of the operation ahead,
  // which changes them, is always a clock or more before.
  reg slot_live_reg;
  reg slot_served_reg;
  reg [NLINK-1:0] live_reg;
  reg [NLINK-1:0] served_reg;

  always @(posedge clk) begin
    if (load) begin
      slot_op_reg <= key_d_op_reg;
      slot_live_reg <= live_reg[key_d_op_reg[LINK_AW-1:0]];
      slot_served_reg <= served_reg[key_d_op_reg[LINK_AW-1:0]];
    end
  end

  // THROTTLE
  // A new operation waits while a search operation is queued ahead of it, while the running
  // search has more than seven clocks to go, or while three operations are queued, so that
  // queueing adds at most a clock or two to the search latency.
  localparam QUEUE_MAX = 3;

  wire search_ending;
  wire search_ahead = (key_a_valid_reg & key_a_op_reg[`KD_FO_SEARCH]) |
      (key_b_valid_reg & key_b_op_reg[`KD_FO_SEARCH]) | (key_c_valid_reg & key_c_op_reg[`KD_FO_SEARCH]) |
      (key_d_valid_reg & key_d_op_reg[`KD_FO_SEARCH]) | (slot_valid_reg & slot_op_reg[`KD_FO_SEARCH]);
  wire [2:0] queued = {2'd0, key_a_valid_reg} + {2'd0, key_b_valid_reg} + {2'd0, key_c_valid_reg} +
      {2'd0, key_d_valid_reg} + {2'd0, slot_valid_reg};
  wire queue_room = (queued < QUEUE_MAX) | ((queued == QUEUE_MAX) & slot_write);

  assign s_op_ready = rst_n & run_reg & key_a_free & ~search_ahead & search_ending & queue_room;

  // PER-LINK STORE
  // The base, demand and weight of every link are kept in RAM for the removal of its old
  // entry. The live bits stand in for reset, which the RAM does not have.
  wire [LINK_AW-1:0] slot_link = slot_op_reg[LINK_AW-1:0];
  wire [     QW-1:0] new_base = slot_op_reg[`KD_FO_BASE];
  wire [     QW-1:0] new_demand = slot_op_reg[`KD_FO_DEMAND];
  wire [    WTW-1:0] new_weight = slot_op_reg[`KD_FO_WEIGHT];
  wire               new_live = (new_weight != {WTW{1'b0}});
  wire [  OLD_W-1:0] store_rdata;

  kd_ram_1r1w #(
      .DEPTH(NLINK),
      .WIDTH(OLD_W)
  ) u_store (
      .clk  (clk),
      .we   (slot_compare),
      .waddr(slot_link),
      .wdata({new_base, new_demand, new_weight}),
      .re   (load),
      .raddr(key_d_op_reg[LINK_AW-1:0]),
      .rdata(store_rdata)
  );

  wire [ QW-1:0] old_base = slot_live_reg ? store_rdata[OLD_W-1-:QW] : {QW{1'b0}};
  wire [ QW-1:0] old_demand = slot_live_reg ? store_rdata[WTW+:QW] : {QW{1'b0}};
  wire [WTW-1:0] old_weight = slot_live_reg ? store_rdata[WTW-1:0] : {WTW{1'b0}};

  // BASE TOTALS
  // The unserved total is the sum of the bases of the live links whose served bit is clear.
  // A new cycle starts it again from the live total.
  reg  [ DW-1:0] base_total_reg;
  reg  [ DW-1:0] unserved_reg;

  wire           new_cycle = slot_op_reg[`KD_FO_NEWCYC];
  wire           serve = slot_op_reg[`KD_FO_SERVE];
  wire           was_served = ~new_cycle & slot_served_reg;
  wire [ DW-1:0] new_base_ext = {{(DW - QW) {1'b0}}, new_base};
  wire [ DW-1:0] old_base_ext = {{(DW - QW) {1'b0}}, old_base};
  wire [ DW-1:0] pool = new_cycle ? base_total_reg : unserved_reg;
  wire [ DW-1:0] others = was_served ? pool : pool - old_base_ext;
  wire [ DW-1:0] pool_next = was_served ? pool : pool + new_base_ext - old_base_ext;

  always @(posedge clk) begin
    if (!rst_n) begin
      live_reg <= {NLINK{1'b0}};
      served_reg <= {NLINK{1'b0}};
      base_total_reg <= {DW{1'b0}};
      unserved_reg <= {DW{1'b0}};
    end else if (slot_compare) begin
      live_reg[slot_link] <= new_live;
      if (new_cycle) served_reg <= {NLINK{1'b0}};
      if (serve) served_reg[slot_link] <= 1'b1;
      base_total_reg <= base_total_reg + new_base_ext - old_base_ext;
      unserved_reg   <= serve ? others : pool_next;
    end
  end

  always @(posedge clk) begin
    if (slot_compare) slot_reserve_reg <= others;
  end

  // EXCESS BUDGET
  wire [QW-1:0] budget = slot_op_reg[`KD_FO_BUDGET];
  wire [DW:0] excess_full = {1'b0, {(DW - QW) {1'b0}}, budget} - {1'b0, base_total_reg};
  wire [QW-1:0] excess = excess_full[DW] ? {QW{1'b0}} : excess_full[QW-1:0];

  // TABLE
  wire [NLINK*KW-1:0] key_vec;
  // The links of the table are read by the bound checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NLINK*LW-1:0] link_vec;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [NLINK*DW-1:0] demand_sum_vec;
  wire [NLINK*WW-1:0] weight_sum_vec;

  kd_fair_table #(
      .NLINK(NLINK)
  ) u_table (
      .clk           (clk),
      .rst_n         (rst_n),
      .load          (load),
      .load_key      (load_key),
      .load_link     (key_d_op_reg[`KD_FO_LINK]),
      .compare       (slot_compare),
      .new_demand    (new_demand),
      .new_weight    (new_weight),
      .old_demand    (old_demand),
      .old_weight    (old_weight),
      .write         (slot_write),
      .key_vec       (key_vec),
      .link_vec      (link_vec),
      .demand_sum_vec(demand_sum_vec),
      .weight_sum_vec(weight_sum_vec)
  );

  // SEARCH
  wire          res_valid;
  wire          res_ready;
  wire [QW-1:0] res_demand_sum;
  wire [WW-1:0] res_weight_rest;
  wire          res_inf;
  wire [QW-1:0] res_excess;
  wire [DW-1:0] res_reserve;

  kd_fair_search #(
      .NLINK(NLINK)
  ) u_search (
      .clk              (clk),
      .rst_n            (rst_n),
      .start            (slot_write & slot_search),
      .start_excess     (excess),
      .start_reserve    (slot_reserve_reg),
      .start_ready      (search_start_ready),
      .write_ready      (search_write_ready),
      .ending           (search_ending),
      .key_vec          (key_vec),
      .demand_sum_vec   (demand_sum_vec),
      .weight_sum_vec   (weight_sum_vec),
      .m_res_valid      (res_valid),
      .m_res_ready      (res_ready),
      .m_res_demand_sum (res_demand_sum),
      .m_res_weight_rest(res_weight_rest),
      .m_res_inf        (res_inf),
      .m_res_excess     (res_excess),
      .m_res_reserve    (res_reserve)
  );

  // DIVIDE AND OUTPUT
  kd_fair_div u_div (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_valid      (res_valid),
      .s_ready      (res_ready),
      .s_demand_sum (res_demand_sum),
      .s_weight_rest(res_weight_rest),
      .s_inf        (res_inf),
      .s_excess     (res_excess),
      .s_reserve    (res_reserve),
      .m_lv_valid   (m_lv_valid),
      .m_lv_ready   (m_lv_ready),
      .m_lv_data    (m_lv_data)
  );

endmodule
