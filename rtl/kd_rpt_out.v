// Back half of kd_rpt: demand conversion, table reads and the request queue to allocation.
`include "kd_defs.vh"

module kd_rpt_out #(
    parameter NLINK = `KD_NLINK,
    parameter DEPTH = 4,  // power of two
    parameter CNT_W = $clog2(DEPTH + 1)
) (
    input wire clk,
    input wire rst_n,

    input wire [`KD_EPOCH_W-1:0] epoch,

    // ACCEPTED REQUEST
    input  wire                    push,
    input  wire                    push_report,
    input  wire                    push_sync,
    input  wire                    push_live,
    input  wire [  `KD_LINK_W-1:0] push_link,
    input  wire [   `KD_ONU_W-1:0] push_onu,
    input  wire [  `KD_LLID_W-1:0] push_llid,
    input  wire [  `KD_KIND_W-1:0] push_kind,
    input  wire [`KD_SERIAL_W-1:0] push_serial,
    input  wire [ `KD_EPOCH_W-1:0] push_epoch,
    input  wire [ `KD_CYCLE_W-1:0] push_cycle,
    input  wire                    push_newcyc,
    input  wire [     `KD_Q_W-1:0] push_demand,     // used when not a REPORT
    input  wire [            31:0] push_qbytes,
    input  wire [            16:0] push_scale,
    input  wire [   `KD_RTT_W-1:0] push_rtt,
    input  wire                    push_rtt_valid,
    input  wire [       NLINK-1:0] push_unserved,
    input  wire [       CNT_W-1:0] reserve,         // slots promised to requests not yet pushed
    output wire                    credit,
    output wire                    credit_spare,    // credit with one slot left over

    // CONTEXT READS AND DYNAMIC WRITE
    output wire                  rd_lc_valid,
    output wire [`KD_LINK_W-1:0] rd_lc_link,
    output wire                  rd_lc_old,
    // LLID, ONU and enable come from the front read.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [  `KD_LC_W-1:0] rd_lc_data,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                  rd_op_valid,
    output wire [ `KD_ONU_W-1:0] rd_op_onu,
    output wire                  rd_op_old,
    input  wire [  `KD_OP_W-1:0] rd_op_data,
    output wire                  wr_ld_valid,
    output wire [`KD_LINK_W-1:0] wr_ld_link,
    output wire [  `KD_LD_W-1:0] wr_ld_data,

    // STAGE STATE FOR THE INTERLOCK
    output wire [             3:0] stage_valid,
    output wire [4*`KD_LINK_W-1:0] stage_link,
    output wire                    port_next,
    output wire                    empty,
    output wire                    queue_sat,

    // REQUEST OUT
    output wire                m_req_valid,
    input  wire                m_req_ready,
    output wire [`KD_RQ_W-1:0] m_req_data
);

  localparam GROUP = 16;
  localparam NGROUP = (NLINK + GROUP - 1) / GROUP;
  localparam NPAD = NGROUP * GROUP;
  localparam PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam GROUP_CNT_W = $clog2(GROUP + 1);
  localparam UNSERVED_W = $clog2(`KD_NLINK + 1);  // request field, sized for the full link count

  // Fields that ride along every stage
  localparam P_RTT = 0;
  localparam P_NEWCYC = P_RTT + `KD_RTT_W;
  localparam P_CYCLE = P_NEWCYC + 1;
  localparam P_EPOCH = P_CYCLE + `KD_CYCLE_W;
  localparam P_SERIAL = P_EPOCH + `KD_EPOCH_W;
  localparam P_KIND = P_SERIAL + `KD_SERIAL_W;
  localparam P_LLID = P_KIND + `KD_KIND_W;
  localparam P_ONU = P_LLID + `KD_LLID_W;
  localparam P_LINK = P_ONU + `KD_ONU_W;
  localparam P_REPORT = P_LINK + `KD_LINK_W;
  localparam P_SYNC = P_REPORT + 1;
  localparam P_LIVE = P_SYNC + 1;
  localparam P_RTT_VALID = P_LIVE + 1;
  localparam F_W = P_RTT_VALID + 1;

  function [GROUP_CNT_W-1:0] popcount16;
    input [GROUP-1:0] bits;
    integer i;
    begin
      popcount16 = {GROUP_CNT_W{1'b0}};
      for (i = 0; i < GROUP; i = i + 1) begin
        popcount16 = popcount16 + {{(GROUP_CNT_W - 1) {1'b0}}, bits[i]};
      end
    end
  endfunction

  // STAGE 1, PARTIAL PRODUCTS AND GROUP COUNTS
  reg                           s1_valid_reg;
  reg  [               F_W-1:0] s1_fields_reg;
  reg  [           `KD_Q_W-1:0] s1_demand_reg;
  reg  [                  31:0] s1_prod_hi_reg;
  reg  [                  31:0] s1_prod_lo_reg;
  reg  [                  31:0] s1_prod_top_reg;
  reg  [NGROUP*GROUP_CNT_W-1:0] s1_groups_reg;

  wire [              NPAD-1:0] unserved_pad;
  wire [NGROUP*GROUP_CNT_W-1:0] groups;

  generate
    if (NPAD > NLINK) begin : g_pad
      assign unserved_pad = {{(NPAD - NLINK) {1'b0}}, push_unserved};
    end else begin : g_nopad
      assign unserved_pad = push_unserved;
    end
  endgenerate

  genvar g;
  generate
    for (g = 0; g < NGROUP; g = g + 1) begin : g_count
      assign groups[g*GROUP_CNT_W+:GROUP_CNT_W] = popcount16(unserved_pad[g*GROUP+:GROUP]);
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= push;
    end
  end

  always @(posedge clk) begin
    if (push) begin
      s1_fields_reg <= {
        push_rtt_valid,
        push_live,
        push_sync,
        push_report,
        push_link,
        push_onu,
        push_llid,
        push_kind,
        push_serial,
        push_epoch,
        push_cycle,
        push_newcyc,
        push_rtt
      };
      s1_demand_reg <= push_demand;
      s1_prod_hi_reg <= push_qbytes[31:16] * push_scale[15:0];
      s1_prod_lo_reg <= push_qbytes[15:0] * push_scale[15:0];
      s1_prod_top_reg <= push_scale[16] ? push_qbytes : 32'd0;
      s1_groups_reg <= groups;
    end
  end

  // STAGE 2, PARTIAL SUMS, READ ISSUE
  reg                      s2_valid_reg;
  reg     [       F_W-1:0] s2_fields_reg;
  reg     [   `KD_Q_W-1:0] s2_demand_reg;
  reg     [          32:0] s2_high_reg;
  reg     [          16:0] s2_low_reg;
  reg     [UNSERVED_W-1:0] s2_unserved_reg;

  reg     [UNSERVED_W-1:0] group_total;
  integer                  k;

  always @(*) begin
    group_total = {UNSERVED_W{1'b0}};
    for (k = 0; k < NGROUP; k = k + 1) begin
      group_total = group_total +
          {{(UNSERVED_W - GROUP_CNT_W) {1'b0}}, s1_groups_reg[k*GROUP_CNT_W+:GROUP_CNT_W]};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      s2_valid_reg <= 1'b0;
    end else begin
      s2_valid_reg <= s1_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (s1_valid_reg) begin
      s2_fields_reg <= s1_fields_reg;
      s2_demand_reg <= s1_demand_reg;
      s2_high_reg <= {1'b0, s1_prod_hi_reg} + {1'b0, s1_prod_top_reg};
      s2_low_reg <= {1'b0, s1_prod_lo_reg[31:16]} + {16'd0, |s1_prod_lo_reg[15:0]};
      s2_unserved_reg <= group_total;
    end
  end

  // STAGE 3, DEMAND
  reg                   s3_valid_reg;
  reg  [       F_W-1:0] s3_fields_reg;
  reg  [   `KD_Q_W-1:0] s3_demand_reg;
  reg                   s3_sat_reg;
  reg  [UNSERVED_W-1:0] s3_unserved_reg;

  wire [          33:0] quanta = {1'b0, s2_high_reg} + {17'd0, s2_low_reg};
  wire                  quanta_sat = |quanta[33:`KD_Q_W];
  wire                  s2_report = s2_fields_reg[P_REPORT];

  always @(posedge clk) begin
    if (!rst_n) begin
      s3_valid_reg <= 1'b0;
    end else begin
      s3_valid_reg <= s2_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (s2_valid_reg) begin
      s3_fields_reg <= s2_fields_reg;
      s3_unserved_reg <= s2_unserved_reg;
      s3_sat_reg <= s2_report & quanta_sat;
      if (!s2_report) begin
        s3_demand_reg <= s2_demand_reg;
      end else if (quanta_sat) begin
        s3_demand_reg <= {`KD_Q_W{1'b1}};
      end else begin
        s3_demand_reg <= quanta[`KD_Q_W-1:0];
      end
    end
  end

  // STAGE 4, ASSEMBLY AND DYNAMIC WRITE
  reg                  s4_valid_reg;
  reg [       F_W-1:0] s4_fields_reg;
  reg [   `KD_Q_W-1:0] s4_demand_reg;
  reg [UNSERVED_W-1:0] s4_unserved_reg;
  reg                  sat_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s4_valid_reg <= 1'b0;
      sat_reg      <= 1'b0;
    end else begin
      s4_valid_reg <= s3_valid_reg;
      sat_reg      <= s3_valid_reg & s3_sat_reg;
    end
  end

  always @(posedge clk) begin
    if (s3_valid_reg) begin
      s4_fields_reg   <= s3_fields_reg;
      s4_demand_reg   <= s3_demand_reg;
      s4_unserved_reg <= s3_unserved_reg;
    end
  end

  // Field views
  wire [ `KD_LINK_W-1:0] s2_link = s2_fields_reg[P_LINK+:`KD_LINK_W];
  wire [  `KD_ONU_W-1:0] s2_onu = s2_fields_reg[P_ONU+:`KD_ONU_W];
  wire [`KD_EPOCH_W-1:0] s2_epoch = s2_fields_reg[P_EPOCH+:`KD_EPOCH_W];
  wire                   s3_sync = s3_fields_reg[P_SYNC];
  wire [ `KD_KIND_W-1:0] s3_kind = s3_fields_reg[P_KIND+:`KD_KIND_W];
  wire                   s4_sync = s4_fields_reg[P_SYNC];
  wire [ `KD_KIND_W-1:0] s4_kind = s4_fields_reg[P_KIND+:`KD_KIND_W];
  wire                   s4_rtt_valid = s4_fields_reg[P_RTT_VALID];
  wire [ `KD_LINK_W-1:0] s4_link = s4_fields_reg[P_LINK+:`KD_LINK_W];
  wire [  `KD_RTT_W-1:0] s4_rtt = s4_fields_reg[P_RTT+:`KD_RTT_W];
  wire                   s3_writes = ~s3_sync & (s3_kind != `KD_KIND_CANCEL);
  wire                   s4_writes = ~s4_sync & (s4_kind != `KD_KIND_CANCEL);

  // Reads leave from stage 2 so that their data lands in stage 4
  assign rd_lc_valid = s2_valid_reg;
  assign rd_lc_link  = s2_link;
  assign rd_lc_old   = (s2_epoch != epoch);
  assign rd_op_valid = s2_valid_reg;
  assign rd_op_onu   = s2_onu;
  assign rd_op_old   = (s2_epoch != epoch);

  // Every granting request but a CANCEL stores its demand. A re-poll writes the
  // RTT and its valid bit back as it read them.
  assign wr_ld_valid = s4_valid_reg & s4_writes;
  assign wr_ld_link  = s4_link;
  assign wr_ld_data  = {{(`KD_LD_W - 41) {1'b0}}, s4_rtt_valid, s4_demand_reg, s4_rtt};

  wire [`KD_RQ_W-1:0] request;

  assign request[`KD_RQ_LINK] = s4_link;
  assign request[`KD_RQ_ONU] = s4_fields_reg[P_ONU+:`KD_ONU_W];
  assign request[`KD_RQ_LLID] = s4_fields_reg[P_LLID+:`KD_LLID_W];
  assign request[`KD_RQ_KIND] = s4_fields_reg[P_KIND+:`KD_KIND_W];
  assign request[`KD_RQ_SERIAL] = s4_fields_reg[P_SERIAL+:`KD_SERIAL_W];
  assign request[`KD_RQ_EPOCH] = s4_fields_reg[P_EPOCH+:`KD_EPOCH_W];
  assign request[`KD_RQ_CYCLE] = s4_fields_reg[P_CYCLE+:`KD_CYCLE_W];
  assign request[`KD_RQ_NEWCYC] = s4_fields_reg[P_NEWCYC];
  assign request[`KD_RQ_DEMAND] = s4_demand_reg;
  assign request[`KD_RQ_RTT] = s4_rtt;
  assign request[`KD_RQ_WEIGHT] = rd_lc_data[`KD_LC_WEIGHT];
  assign request[`KD_RQ_F] = rd_lc_data[`KD_LC_F];
  assign request[`KD_RQ_A] = rd_lc_data[`KD_LC_A];
  assign request[`KD_RQ_P] = rd_lc_data[`KD_LC_P];
  assign request[`KD_RQ_RECIP] = {rd_lc_data[`KD_LC_RECIP_HI], rd_lc_data[`KD_LC_RECIP_LO]};
  assign request[`KD_RQ_UNSERVED] = s4_unserved_reg;
  assign request[`KD_RQ_OP] = rd_op_data;
  assign request[`KD_RQ_SYNC] = s4_sync;
  assign request[`KD_RQ_LIVE] = s4_fields_reg[P_LIVE];

  // REQUEST QUEUE
  reg  [`KD_RQ_W-1:0] queue_mem                       [0:DEPTH-1];
  reg  [   PTR_W-1:0] wr_ptr_reg;
  reg  [   PTR_W-1:0] rd_ptr_reg;
  reg  [   CNT_W-1:0] count_reg;

  wire                pop = m_req_valid & m_req_ready;
  wire [   CNT_W-1:0] load;

  always @(posedge clk) begin
    if (s4_valid_reg) begin
      queue_mem[wr_ptr_reg] <= request;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_reg <= {PTR_W{1'b0}};
      rd_ptr_reg <= {PTR_W{1'b0}};
      count_reg  <= {CNT_W{1'b0}};
    end else begin
      if (s4_valid_reg) begin
        wr_ptr_reg <= wr_ptr_reg + 1'b1;
      end
      if (pop) begin
        rd_ptr_reg <= rd_ptr_reg + 1'b1;
      end
      count_reg <= count_reg + {{(CNT_W - 1) {1'b0}}, s4_valid_reg} - {{(CNT_W - 1) {1'b0}}, pop};
    end
  end

  assign m_req_valid = (count_reg != {CNT_W{1'b0}});
  assign m_req_data = queue_mem[rd_ptr_reg];

  // Every request in a stage already owns a queue slot.
  assign load = count_reg + {{(CNT_W - 1) {1'b0}}, s1_valid_reg} +
      {{(CNT_W - 1) {1'b0}}, s2_valid_reg} + {{(CNT_W - 1) {1'b0}}, s3_valid_reg} +
      {{(CNT_W - 1) {1'b0}}, s4_valid_reg};
  wire [CNT_W:0] promised = {1'b0, load} + {1'b0, reserve};

  assign credit = (promised < DEPTH);
  assign credit_spare = (promised + 1'b1 < DEPTH);

  // INTERLOCK STATE
  assign stage_valid = {s4_valid_reg, s3_valid_reg, s2_valid_reg, s1_valid_reg};
  assign stage_link = {
    s4_link, s3_fields_reg[P_LINK+:`KD_LINK_W], s2_link, s1_fields_reg[P_LINK+:`KD_LINK_W]
  };
  assign port_next = s1_valid_reg | (s3_valid_reg & s3_writes);
  assign empty = ~(|stage_valid) & ~m_req_valid;
  assign queue_sat = sat_reg;

endmodule
