// Per-link 48-bit counters of one writer, updated by a pipelined read-modify-write.
`include "kd_defs.vh"

module kd_stat_bank #(
    parameter NLINK  = `KD_NLINK,
    parameter NCNT   = 1,          // counters per link
    parameter QDEPTH = 8
) (
    input wire clk,
    input wire rst_n,

    // UPDATES
    input wire                    upd_valid,
    input wire [  `KD_LINK_W-1:0] upd_link,
    input wire [NCNT*`KD_Q_W-1:0] upd_amount,

    // SNAPSHOT AND CLEAR
    // Both are ordered after an update of the same clock.
    input wire                  snap_valid,
    input wire [`KD_LINK_W-1:0] snap_link,
    input wire                  snap_clear,
    input wire                  clear_all,

    output wire                           done_valid,
    output wire [NCNT*`KD_STAT_CNT_W-1:0] done_data
);

  localparam CW = `KD_STAT_CNT_W;
  localparam QW = `KD_Q_W;
  localparam LINK_AW = $clog2(NLINK);
  localparam QAW = $clog2(QDEPTH);
  localparam QCW = $clog2(QDEPTH + 1);
  localparam OP_W = 2 + `KD_LINK_W + NCNT * QW;
  localparam [CW-1:0] CNT_MAX = {CW{1'b1}};

  // OPERATIONS
  localparam [1:0] OP_UPDATE = 2'd0;
  localparam [1:0] OP_SNAP = 2'd1;
  localparam [1:0] OP_SNAP_CLEAR = 2'd2;
  localparam [1:0] OP_CLEAR_ALL = 2'd3;

  // ARRIVALS
  // Up to two operations arrive in one clock, the update first.
  wire ctl_valid = snap_valid | clear_all;
  wire [1:0] ctl_kind = clear_all ? OP_CLEAR_ALL : snap_clear ? OP_SNAP_CLEAR : OP_SNAP;
  wire [OP_W-1:0] upd_op = {OP_UPDATE, upd_link, upd_amount};
  wire [OP_W-1:0] ctl_op = {ctl_kind, snap_link, {(NCNT * QW) {1'b0}}};
  wire first_valid = upd_valid | ctl_valid;
  wire [OP_W-1:0] first_op = upd_valid ? upd_op : ctl_op;
  wire second_valid = upd_valid & ctl_valid;

  // OPERATION QUEUE
  // An operation that finds the queue empty goes straight to the RAM read, so the queue only
  // fills while a snapshot or clear meets a run of updates.
  reg [OP_W-1:0] queue_mem[0:QDEPTH-1];
  reg [QAW-1:0] queue_read_reg;
  reg [QAW-1:0] queue_write_reg;
  reg [QCW-1:0] queue_count_reg;

  wire queue_empty = (queue_count_reg == {QCW{1'b0}});
  wire head_valid = ~queue_empty | first_valid;
  wire [OP_W-1:0] head_op = queue_empty ? first_op : queue_mem[queue_read_reg];
  wire push_first = first_valid & ~queue_empty;
  wire push_second = second_valid;
  wire [OP_W-1:0] push_op = queue_empty ? ctl_op : first_op;
  wire [QAW-1:0] write_next = queue_write_reg + 1'b1;
  wire [QCW-1:0] push_count = {{(QCW - 1) {1'b0}}, push_first} + {{(QCW - 1) {1'b0}}, push_second};
  wire pop = ~queue_empty;

  always @(posedge clk) begin
    if (!rst_n) begin
      queue_read_reg  <= {QAW{1'b0}};
      queue_write_reg <= {QAW{1'b0}};
      queue_count_reg <= {QCW{1'b0}};
    end else begin
      queue_read_reg  <= queue_read_reg + {{(QAW - 1) {1'b0}}, pop};
      queue_write_reg <= queue_write_reg + push_count[QAW-1:0];
      queue_count_reg <= queue_count_reg + push_count - {{(QCW - 1) {1'b0}}, pop};
    end
  end

  always @(posedge clk) begin
    if (push_first || (push_second && queue_empty)) queue_mem[queue_write_reg] <= push_op;
    if (push_first && push_second) queue_mem[write_next] <= ctl_op;
  end

  // COUNTER RAM
  wire [1:0] head_kind = head_op[OP_W-1-:2];
  wire [`KD_LINK_W-1:0] head_link = head_op[NCNT*QW+:`KD_LINK_W];
  wire read_issue = head_valid & (head_kind != OP_CLEAR_ALL);
  wire write_valid;
  wire [`KD_LINK_W-1:0] write_link;
  wire [NCNT*CW-1:0] write_data;
  wire [NCNT*CW-1:0] ram_rdata;

  kd_ram_1r1w #(
      .DEPTH(NLINK),
      .WIDTH(NCNT * CW)
  ) u_ram (
      .clk  (clk),
      .we   (write_valid),
      .waddr(write_link[LINK_AW-1:0]),
      .wdata(write_data),
      .re   (read_issue),
      .raddr(head_link[LINK_AW-1:0]),
      .rdata(ram_rdata)
  );

  // READ STAGE
  reg read_valid_reg;
  reg [1:0] read_kind_reg;
  reg [`KD_LINK_W-1:0] read_link_reg;
  reg [NCNT*QW-1:0] read_amount_reg;

  always @(posedge clk) begin
    if (!rst_n) read_valid_reg <= 1'b0;
    else read_valid_reg <= head_valid;
    read_kind_reg   <= head_kind;
    read_link_reg   <= head_op[NCNT*QW+:`KD_LINK_W];
    read_amount_reg <= head_op[NCNT*QW-1:0];
  end

  // ENTRY VALID BITS
  // RAM contents are never assumed, so a word whose bit is clear reads as zero. Clearing every
  // bit is how CNT_CLEAR empties all links in one clock.
  reg [NLINK-1:0] entry_valid_reg;
  wire entry_valid = entry_valid_reg[read_link_reg[LINK_AW-1:0]];

  // ADD STAGE
  reg add_valid_reg;
  reg [1:0] add_kind_reg;
  reg [`KD_LINK_W-1:0] add_link_reg;
  reg [NCNT*QW-1:0] add_amount_reg;
  reg [NCNT*CW-1:0] add_old_reg;
  wire [NCNT*CW-1:0] add_result;
  wire [NCNT*CW-1:0] add_sum;

  genvar k;
  generate
    for (k = 0; k < NCNT; k = k + 1) begin : g_count
      wire [CW:0] total = {1'b0, add_old_reg[k*CW+:CW]} + {{(CW + 1 - QW) {1'b0}}, add_amount_reg[k*QW+:QW]};
      assign add_sum[k*CW+:CW] = total[CW] ? CNT_MAX : total[CW-1:0];
    end
  endgenerate

  assign add_result = (add_kind_reg == OP_UPDATE) ? add_sum :
      (add_kind_reg == OP_SNAP) ? add_old_reg : {(NCNT * CW) {1'b0}};

  // The word read for the operation behind is one write late, so it is taken from here.
  wire forward_zero = add_valid_reg & (add_kind_reg == OP_CLEAR_ALL);
  wire forward_hit = add_valid_reg & (add_kind_reg != OP_CLEAR_ALL) & (add_link_reg == read_link_reg);
  wire [NCNT*CW-1:0] read_old = forward_zero ? {(NCNT * CW) {1'b0}} : forward_hit ? add_result :
      entry_valid ? ram_rdata : {(NCNT * CW) {1'b0}};

  always @(posedge clk) begin
    if (!rst_n) add_valid_reg <= 1'b0;
    else add_valid_reg <= read_valid_reg;
    add_kind_reg   <= read_kind_reg;
    add_link_reg   <= read_link_reg;
    add_amount_reg <= read_amount_reg;
    add_old_reg    <= read_old;
  end

  assign write_valid = add_valid_reg & (add_kind_reg == OP_UPDATE);
  assign write_link  = add_link_reg;
  assign write_data  = add_sum;

  genvar l;
  generate
    for (l = 0; l < NLINK; l = l + 1) begin : g_entry
      localparam [LINK_AW-1:0] LINK_ID = l;
      wire hit = add_link_reg[LINK_AW-1:0] == LINK_ID;
      always @(posedge clk) begin
        if (!rst_n || forward_zero) entry_valid_reg[l] <= 1'b0;
        else if (write_valid && hit) entry_valid_reg[l] <= 1'b1;
        else if (add_valid_reg && add_kind_reg == OP_SNAP_CLEAR && hit) entry_valid_reg[l] <= 1'b0;
      end
    end
  endgenerate

  // SNAPSHOT RESULT
  assign done_valid = add_valid_reg & ((add_kind_reg == OP_SNAP) | (add_kind_reg == OP_SNAP_CLEAR));
  assign done_data = add_old_reg;

endmodule
