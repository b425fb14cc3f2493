// Per-link 48-bit counters of one writer, updated by a pipelined read-modify-write.
`include "kd_defs.vh"

module kd_stat_bank #(
    parameter NLINK = `KD_NLINK,
    parameter NCNT  = 1           // counters per link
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
  localparam DW = NCNT * CW;
  localparam LINK_AW = $clog2(NLINK);
  localparam [CW-1:0] CNT_MAX = {CW{1'b1}};

  // COUNTER RAMS
  // Two copies take the same writes. The update reads one and the snapshot the other, so a
  // snapshot rides in the same slot as an update and never delays one.
  wire write_valid;
  wire [`KD_LINK_W-1:0] write_link;
  wire [DW-1:0] write_data;
  wire [DW-1:0] upd_rdata;
  wire [DW-1:0] snap_rdata;

  kd_ram_1r1w #(
      .DEPTH(NLINK),
      .WIDTH(DW)
  ) u_upd_ram (
      .clk  (clk),
      .we   (write_valid),
      .waddr(write_link[LINK_AW-1:0]),
      .wdata(write_data),
      .re   (upd_valid),
      .raddr(upd_link[LINK_AW-1:0]),
      .rdata(upd_rdata)
  );

  kd_ram_1r1w #(
      .DEPTH(NLINK),
      .WIDTH(DW)
  ) u_snap_ram (
      .clk  (clk),
      .we   (write_valid),
      .waddr(write_link[LINK_AW-1:0]),
      .wdata(write_data),
      .re   (snap_valid),
      .raddr(snap_link[LINK_AW-1:0]),
      .rdata(snap_rdata)
  );

  // READ STAGE
  reg read_upd_reg;
  reg [`KD_LINK_W-1:0] read_upd_link_reg;
  reg [NCNT*QW-1:0] read_amount_reg;
  reg read_snap_reg;
  reg read_snap_clear_reg;
  reg read_clear_all_reg;
  reg [`KD_LINK_W-1:0] read_snap_link_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_upd_reg       <= 1'b0;
      read_snap_reg      <= 1'b0;
      read_clear_all_reg <= 1'b0;
    end else begin
      read_upd_reg       <= upd_valid;
      read_snap_reg      <= snap_valid;
      read_clear_all_reg <= clear_all;
    end
    read_upd_link_reg   <= upd_link;
    read_amount_reg     <= upd_amount;
    read_snap_clear_reg <= snap_clear;
    read_snap_link_reg  <= snap_link;
  end

  // ENTRY VALID BITS
  // RAM contents are never assumed, so a word whose bit is clear reads as zero. Clearing every
  // bit is how CNT_CLEAR empties all links in one clock.
  reg [NLINK-1:0] entry_valid_reg;
  wire upd_entry_valid = entry_valid_reg[read_upd_link_reg[LINK_AW-1:0]];
  wire snap_entry_valid = entry_valid_reg[read_snap_link_reg[LINK_AW-1:0]];

  // ADD STAGE
  reg add_upd_reg;
  reg [`KD_LINK_W-1:0] add_upd_link_reg;
  reg [NCNT*QW-1:0] add_amount_reg;
  reg [DW-1:0] add_old_reg;
  reg add_snap_reg;
  reg add_snap_clear_reg;
  reg add_clear_all_reg;
  reg [`KD_LINK_W-1:0] add_snap_link_reg;
  reg [DW-1:0] add_snap_old_reg;
  wire [DW-1:0] add_sum;

  genvar k;
  generate
    for (k = 0; k < NCNT; k = k + 1) begin : g_count
      wire [CW:0] total = {1'b0, add_old_reg[k*CW+:CW]} +
          {{(CW + 1 - QW) {1'b0}}, add_amount_reg[k*QW+:QW]};
      assign add_sum[k*CW+:CW] = total[CW] ? CNT_MAX : total[CW-1:0];
    end
  endgenerate

  // FORWARDING
  // The words read for the slot behind are one write late, so its links are checked against
  // this slot, whose update comes before its snapshot clear or CNT_CLEAR.
  wire upd_zero = add_clear_all_reg |
      (add_snap_reg & add_snap_clear_reg & (add_snap_link_reg == read_upd_link_reg));
  wire upd_hit = add_upd_reg & (add_upd_link_reg == read_upd_link_reg);
  wire snap_zero = add_clear_all_reg |
      (add_snap_reg & add_snap_clear_reg & (add_snap_link_reg == read_snap_link_reg));
  wire snap_hit = add_upd_reg & (add_upd_link_reg == read_snap_link_reg);

  wire [DW-1:0] upd_old = upd_zero ? {DW{1'b0}} : upd_hit ? add_sum :
      upd_entry_valid ? upd_rdata : {DW{1'b0}};
  wire [DW-1:0] snap_old = snap_zero ? {DW{1'b0}} : snap_hit ? add_sum :
      snap_entry_valid ? snap_rdata : {DW{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      add_upd_reg       <= 1'b0;
      add_snap_reg      <= 1'b0;
      add_clear_all_reg <= 1'b0;
    end else begin
      add_upd_reg       <= read_upd_reg;
      add_snap_reg      <= read_snap_reg;
      add_clear_all_reg <= read_clear_all_reg;
    end
    add_upd_link_reg   <= read_upd_link_reg;
    add_amount_reg     <= read_amount_reg;
    add_old_reg        <= upd_old;
    add_snap_clear_reg <= read_snap_clear_reg;
    add_snap_link_reg  <= read_snap_link_reg;
    add_snap_old_reg   <= snap_old;
  end

  assign write_valid = add_upd_reg;
  assign write_link  = add_upd_link_reg;
  assign write_data  = add_sum;

  // A snapshot clear after an update of its own link in the same slot leaves the bit clear.
  genvar l;
  generate
    for (l = 0; l < NLINK; l = l + 1) begin : g_entry
      localparam [LINK_AW-1:0] LINK_ID = l;
      wire set = add_upd_reg & (add_upd_link_reg[LINK_AW-1:0] == LINK_ID);
      wire clear = add_snap_reg & add_snap_clear_reg & (add_snap_link_reg[LINK_AW-1:0] == LINK_ID);
      always @(posedge clk) begin
        if (!rst_n || add_clear_all_reg) entry_valid_reg[l] <= 1'b0;
        else if (clear) entry_valid_reg[l] <= 1'b0;
        else if (set) entry_valid_reg[l] <= 1'b1;
      end
    end
  endgenerate

  // SNAPSHOT RESULT
  // An update of the snapshot's link in the same slot is in the snapshot.
  wire same_link = add_upd_reg & (add_upd_link_reg == add_snap_link_reg);

  assign done_valid = add_snap_reg;
  assign done_data  = same_link ? add_sum : add_snap_old_reg;

endmodule
