// Level table: entries sorted by key in flops, with prefix sums of demand and weight.
`include "kd_defs.vh"

module kd_fair_table #(
    parameter NLINK = `KD_NLINK
) (
    input wire clk,
    input wire rst_n,

    // NEW ENTRY, HELD FROM LOAD TO WRITE
    input wire                   load,
    input wire [`KD_LEVEL_W-1:0] load_key,
    input wire [ `KD_LINK_W-1:0] load_link,

    // COMPARE, ONE CLOCK AFTER LOAD
    input wire                    compare,
    input wire [     `KD_Q_W-1:0] new_demand,
    input wire [`KD_WEIGHT_W-1:0] new_weight,
    input wire [     `KD_Q_W-1:0] old_demand,
    input wire [`KD_WEIGHT_W-1:0] old_weight,

    // WRITE, ANY CLOCK AFTER COMPARE
    input wire write,

    // TABLE
    output wire [NLINK*`KD_LEVEL_W-1:0] key_vec,
    output wire [ NLINK*`KD_LINK_W-1:0] link_vec,
    output wire [  NLINK*`KD_SUM_W-1:0] demand_sum_vec,
    output wire [ NLINK*`KD_WSUM_W-1:0] weight_sum_vec
);

  localparam KW = `KD_LEVEL_W;
  localparam LW = `KD_LINK_W;
  localparam DW = `KD_SUM_W;
  localparam WW = `KD_WSUM_W;
  localparam GROUP = 16;  // positions served by one copy of the broadcast registers
  localparam NGROUP = NLINK / GROUP;
  localparam LEVELS = $clog2(NLINK);

  // Entry sources
  localparam [1:0] SRC_SAME = 2'd0;
  localparam [1:0] SRC_BELOW = 2'd1;
  localparam [1:0] SRC_ABOVE = 2'd2;
  localparam [1:0] SRC_NEW = 2'd3;

  // Prefix-sum addends
  localparam [1:0] ADD_ZERO = 2'd0;
  localparam [1:0] ADD_DELTA = 2'd1;  // new less old, sum taken from the same position
  localparam [1:0] ADD_REMOVED = 2'd2;  // less the old entry, sum taken from above
  localparam [1:0] ADD_NEW = 2'd3;  // plus the new entry, sum taken from below

  // BROADCAST COPIES
  // One copy per group of positions keeps the fan-out of every broadcast register at 16.
  reg [KW-1:0] new_key_reg[0:NGROUP-1];
  reg [LW-1:0] new_link_reg[0:NGROUP-1];
  reg [DW-1:0] add_demand_reg[0:NGROUP-1][0:3];
  reg [WW-1:0] add_weight_reg[0:NGROUP-1][0:3];

  // PER-POSITION DECISION
  reg [1:0] src_reg[0:NLINK-1];
  reg [1:0] add_reg[0:NLINK-1];

  genvar g;
  generate
    for (g = 0; g < NGROUP; g = g + 1) begin : group
      always @(posedge clk) begin
        if (load) begin
          new_key_reg[g]  <= load_key;
          new_link_reg[g] <= load_link;
        end
      end
    end
  endgenerate

  // ADDENDS
  wire [DW-1:0] new_demand_ext = {{(DW - `KD_Q_W) {1'b0}}, new_demand};
  wire [DW-1:0] old_demand_ext = {{(DW - `KD_Q_W) {1'b0}}, old_demand};
  wire [WW-1:0] new_weight_ext = {{(WW - `KD_WEIGHT_W) {1'b0}}, new_weight};
  wire [WW-1:0] old_weight_ext = {{(WW - `KD_WEIGHT_W) {1'b0}}, old_weight};

  generate
    for (g = 0; g < NGROUP; g = g + 1) begin : addend
      always @(posedge clk) begin
        if (compare) begin
          add_demand_reg[g][ADD_ZERO] <= {DW{1'b0}};
          add_demand_reg[g][ADD_DELTA] <= new_demand_ext - old_demand_ext;
          add_demand_reg[g][ADD_REMOVED] <= {DW{1'b0}} - old_demand_ext;
          add_demand_reg[g][ADD_NEW] <= new_demand_ext;
          add_weight_reg[g][ADD_ZERO] <= {WW{1'b0}};
          add_weight_reg[g][ADD_DELTA] <= new_weight_ext - old_weight_ext;
          add_weight_reg[g][ADD_REMOVED] <= {WW{1'b0}} - old_weight_ext;
          add_weight_reg[g][ADD_NEW] <= new_weight_ext;
        end
      end
    end
  endgenerate

  // COMPARE
  // at_or_below[p] is set when the key of entry p is at or below the new key, and match[p]
  // when entry p is the link's old entry.
  wire [  NLINK:0] at_or_below;
  wire [NLINK-1:0] match;

  genvar p;
  generate
    for (p = 0; p < NLINK; p = p + 1) begin : cmp
      assign at_or_below[p] = key_vec[p*KW+:KW] <= new_key_reg[p/GROUP];
      assign match[p] = link_vec[p*LW+:LW] == new_link_reg[p/GROUP];
    end
  endgenerate
  assign at_or_below[NLINK] = 1'b0;

  // OLD POSITION
  // from_old[p] is set at and above the old entry, by a log-depth prefix OR.
  wire [NLINK-1:0] prefix[0:LEVELS];
  assign prefix[0] = match;

  genvar l;
  generate
    for (l = 0; l < LEVELS; l = l + 1) begin : scan
      assign prefix[l+1] = prefix[l] | (prefix[l] << (1 << l));
    end
  endgenerate

  wire [NLINK-1:0] from_old = prefix[LEVELS];
  wire [NLINK-1:0] above_old = from_old << 1;

  // SHIFT DECISION
  // After the old entry is removed, entry p of the shortened table is old p below the old
  // position and old p + 1 from it on. The new entry goes to the first position whose
  // shortened entry sorts after it.
  generate
    for (p = 0; p < NLINK; p = p + 1) begin : decide
      wire short_at_or_below;
      wire prev_at_or_below;
      wire insert;
      reg [1:0] src;
      reg [1:0] add;

      assign short_at_or_below = from_old[p] ? at_or_below[p+1] : at_or_below[p];
      if (p == 0) begin : first
        assign prev_at_or_below = 1'b1;
      end else begin : rest
        assign prev_at_or_below = above_old[p] ? at_or_below[p] : at_or_below[p-1];
      end
      assign insert = ~short_at_or_below & prev_at_or_below;

      always @(*) begin
        if (short_at_or_below & ~from_old[p]) begin
          src = SRC_SAME;
          add = ADD_ZERO;
        end else if (short_at_or_below) begin
          src = SRC_ABOVE;
          add = ADD_REMOVED;
        end else if (insert) begin
          src = SRC_NEW;
          add = from_old[p] ? ADD_DELTA : ADD_NEW;
        end else if (above_old[p]) begin
          src = SRC_SAME;
          add = ADD_DELTA;
        end else begin
          src = SRC_BELOW;
          add = ADD_NEW;
        end
      end

      always @(posedge clk) begin
        if (compare) begin
          src_reg[p] <= src;
          add_reg[p] <= add;
        end
      end
    end
  endgenerate

  // ENTRIES
  // Every position keeps its entry in its own registers rather than in an array, so that
  // synthesis does not infer a memory for a table that is read in parallel.
  // The sum is taken from below for ADD_NEW, from above for ADD_REMOVED and from the same
  // position otherwise, so one adder per field serves every case.
  generate
    for (p = 0; p < NLINK; p = p + 1) begin : slot
      reg  [KW-1:0] key_reg;
      reg  [LW-1:0] link_reg;
      reg  [DW-1:0] demand_sum_reg;
      reg  [WW-1:0] weight_sum_reg;
      wire [KW-1:0] below_key;
      wire [LW-1:0] below_link;
      wire [DW-1:0] below_demand_sum;
      wire [WW-1:0] below_weight_sum;
      wire [KW-1:0] above_key;
      wire [LW-1:0] above_link;
      wire [DW-1:0] above_demand_sum;
      wire [WW-1:0] above_weight_sum;
      reg  [DW-1:0] base_demand_sum;
      reg  [WW-1:0] base_weight_sum;

      if (p > 0) begin : has_below
        assign below_key = key_vec[(p-1)*KW+:KW];
        assign below_link = link_vec[(p-1)*LW+:LW];
        assign below_demand_sum = demand_sum_vec[(p-1)*DW+:DW];
        assign below_weight_sum = weight_sum_vec[(p-1)*WW+:WW];
      end else begin : bottom
        assign below_key = {KW{1'b0}};
        assign below_link = {LW{1'b0}};
        assign below_demand_sum = {DW{1'b0}};
        assign below_weight_sum = {WW{1'b0}};
      end

      if (p + 1 < NLINK) begin : has_above
        assign above_key = key_vec[(p+1)*KW+:KW];
        assign above_link = link_vec[(p+1)*LW+:LW];
        assign above_demand_sum = demand_sum_vec[(p+1)*DW+:DW];
        assign above_weight_sum = weight_sum_vec[(p+1)*WW+:WW];
      end else begin : top
        assign above_key = key_reg;
        assign above_link = link_reg;
        assign above_demand_sum = demand_sum_reg;
        assign above_weight_sum = weight_sum_reg;
      end

      always @(*) begin
        case (add_reg[p])
          ADD_NEW: begin
            base_demand_sum = below_demand_sum;
            base_weight_sum = below_weight_sum;
          end
          ADD_REMOVED: begin
            base_demand_sum = above_demand_sum;
            base_weight_sum = above_weight_sum;
          end
          default: begin
            base_demand_sum = demand_sum_reg;
            base_weight_sum = weight_sum_reg;
          end
        endcase
      end

      localparam [LW-1:0] INDEX = p;

      always @(posedge clk) begin
        if (!rst_n) begin
          key_reg <= {KW{1'b0}};
          link_reg <= INDEX;
          demand_sum_reg <= {DW{1'b0}};
          weight_sum_reg <= {WW{1'b0}};
        end else if (write) begin
          case (src_reg[p])
            SRC_BELOW: begin
              key_reg  <= below_key;
              link_reg <= below_link;
            end
            SRC_ABOVE: begin
              key_reg  <= above_key;
              link_reg <= above_link;
            end
            SRC_NEW: begin
              key_reg  <= new_key_reg[p/GROUP];
              link_reg <= new_link_reg[p/GROUP];
            end
            default: ;
          endcase
          demand_sum_reg <= base_demand_sum + add_demand_reg[p/GROUP][add_reg[p]];
          weight_sum_reg <= base_weight_sum + add_weight_reg[p/GROUP][add_reg[p]];
        end
      end

      assign key_vec[p*KW+:KW] = key_reg;
      assign link_vec[p*LW+:LW] = link_reg;
      assign demand_sum_vec[p*DW+:DW] = demand_sum_reg;
      assign weight_sum_vec[p*WW+:WW] = weight_sum_reg;
    end
  endgenerate

endmodule
