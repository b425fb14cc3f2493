// Bound checker of the level unit: stream rules, result count, table order and prefix sums.
`include "kd_defs.vh"

module kd_fair_chk #(
    parameter NLINK = `KD_NLINK
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         s_op_valid,
    input logic                         s_op_ready,
    input logic [         `KD_FO_W-1:0] s_op_data,
    input logic                         m_lv_valid,
    input logic                         m_lv_ready,
    input logic [         `KD_FL_W-1:0] m_lv_data,
    input logic [NLINK*`KD_LEVEL_W-1:0] key_vec,
    input logic [ NLINK*`KD_LINK_W-1:0] link_vec,
    input logic [  NLINK*`KD_SUM_W-1:0] demand_sum_vec,
    input logic [ NLINK*`KD_WSUM_W-1:0] weight_sum_vec
);

  localparam KW = `KD_LEVEL_W;
  localparam LW = `KD_LINK_W;
  localparam DW = `KD_SUM_W;
  localparam WW = `KD_WSUM_W;
  localparam MAX_PENDING = 4;  // front pipeline, search, search result and divider

  logic past_valid;
  always_ff @(posedge clk) past_valid <= rst_n;

  // STREAM RULES
  a_op_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_op_valid && !s_op_ready |=> s_op_valid && $stable(
      s_op_data
  ));

  a_lv_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_lv_valid && !m_lv_ready |=> m_lv_valid && $stable(
      m_lv_data
  ));

  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !m_lv_valid && !s_op_ready);

  a_quiet_after_reset :
  assert property (@(posedge clk) rst_n && !past_valid |-> !m_lv_valid && !s_op_ready);

  // RESULT COUNT
  // Every result answers one earlier search operation, and no more than a few are in flight.
  int unsigned searches;
  int unsigned results;
  wire search_in = s_op_valid && s_op_ready && s_op_data[`KD_FO_SEARCH];
  wire result_out = m_lv_valid && m_lv_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      searches <= 0;
      results  <= 0;
    end else begin
      searches <= searches + (search_in ? 1 : 0);
      results  <= results + (result_out ? 1 : 0);
    end
  end

  a_result_has_search :
  assert property (@(posedge clk) disable iff (!rst_n) result_out |-> results < searches);

  a_pending_bound :
  assert property (@(posedge clk) disable iff (!rst_n) searches - results <= MAX_PENDING);

  // TABLE
  // Keys never fall along the table, the prefix sums step by one entry's demand and weight,
  // every key is floor(D * 2^16 / w) of its own step (zero for a zero step), and every link
  // holds exactly one entry.
  function automatic logic [KW-1:0] key_at(int p);
    return key_vec[p*KW+:KW];
  endfunction

  function automatic logic [DW-1:0] demand_sum_at(int p);
    return p < 0 ? '0 : demand_sum_vec[p*DW+:DW];
  endfunction

  function automatic logic [WW-1:0] weight_sum_at(int p);
    return p < 0 ? '0 : weight_sum_vec[p*WW+:WW];
  endfunction

  logic [NLINK-1:0] seen;

  always_comb begin
    seen = '0;
    for (int p = 0; p < NLINK; p++) seen[link_vec[p*LW+:LW]] = 1'b1;
  end

  // The whole-table checks run only in a clock after the table changed, because a
  // 256-entry pass every clock dominated the run time of the top-level tests.
  logic [NLINK*`KD_LEVEL_W-1:0] key_seen;
  logic [  NLINK*`KD_SUM_W-1:0] demand_sum_seen;
  logic [ NLINK*`KD_WSUM_W-1:0] weight_sum_seen;
  logic [ NLINK*`KD_LINK_W-1:0] link_seen;
  logic                         table_checked;
  wire table_moved = !table_checked || key_vec != key_seen || demand_sum_vec != demand_sum_seen ||
      weight_sum_vec != weight_sum_seen || link_vec != link_seen;

  always_ff @(posedge clk) begin
    table_checked   <= rst_n && past_valid;
    key_seen        <= key_vec;
    demand_sum_seen <= demand_sum_vec;
    weight_sum_seen <= weight_sum_vec;
    link_seen       <= link_vec;
  end

  always_ff @(posedge clk) begin
    if (rst_n && past_valid && table_moved) begin
      for (int p = 0; p < NLINK; p++) begin
        logic [63:0] demand;
        logic [63:0] weight;
        logic [63:0] key;
        demand = 64'(demand_sum_at(p)) - 64'(demand_sum_at(p - 1));
        weight = 64'(weight_sum_at(p)) - 64'(weight_sum_at(p - 1));
        key = 64'(key_at(p));
        if (p > 0) begin
          a_sorted :
          assert (key_at(p - 1) <= key_at(p))
          else $error("kd_fair table: key at %0d falls below the one before", p);
        end
        a_demand_step :
        assert (demand < (64'd1 << `KD_Q_W))
        else $error("kd_fair table: demand sum steps by %0d at %0d", demand, p);
        a_weight_step :
        assert (weight < (64'd1 << `KD_WEIGHT_W))
        else $error("kd_fair table: weight sum steps by %0d at %0d", weight, p);
        if (weight == 0) begin
          a_zero_entry :
          assert (key == 0 && demand == 0)
          else $error("kd_fair table: zero-weight entry at %0d with key or demand", p);
        end else begin
          a_key_floor :
          assert (key * weight <= (demand << `KD_FRAC_W) &&
                  (demand << `KD_FRAC_W) < (key + 1) * weight)
          else $error("kd_fair table: key at %0d is not the floor of its demand over weight", p);
        end
      end
      a_links_once :
      assert (&seen)
      else $error("kd_fair table: a link is missing or held twice");
    end
  end

endmodule

bind kd_fair kd_fair_chk #(
    .NLINK(NLINK)
) u_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_op_valid    (s_op_valid),
    .s_op_ready    (s_op_ready),
    .s_op_data     (s_op_data),
    .m_lv_valid    (m_lv_valid),
    .m_lv_ready    (m_lv_ready),
    .m_lv_data     (m_lv_data),
    .key_vec       (key_vec),
    .link_vec      (link_vec),
    .demand_sum_vec(demand_sum_vec),
    .weight_sum_vec(weight_sum_vec)
);
