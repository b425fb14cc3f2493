// Pending re-poll entries of kd_rpt with a round-robin pick.
`include "kd_defs.vh"

module kd_rpt_pend #(
    parameter NLINK = `KD_NLINK
) (
    input wire clk,
    input wire rst_n,

    // SET SOURCES
    input wire                    set_all,
    input wire                    start_valid,
    input wire [  `KD_LINK_W-1:0] start_link,
    input wire                    cancel_valid,
    input wire [  `KD_LINK_W-1:0] cancel_link,
    input wire [`KD_SERIAL_W-1:0] cancel_serial,
    input wire                    retire_valid,
    input wire [  `KD_LINK_W-1:0] retire_link,
    input wire [`KD_SERIAL_W-1:0] retire_serial,

    // CANDIDATE
    input  wire                    take,
    output wire                    cand_valid,
    output wire [  `KD_LINK_W-1:0] cand_link,
    output wire [  `KD_KIND_W-1:0] cand_kind,
    output wire [`KD_SERIAL_W-1:0] cand_serial,

    output wire [NLINK-1:0] pending_vec
);

  localparam NPAD = 1 << `KD_LINK_W;
  localparam GROUP = 16;
  localparam NGROUP = NPAD / GROUP;

  reg [             NLINK-1:0] pend_reg;
  reg [  NLINK*`KD_KIND_W-1:0] kind_reg;
  reg [NLINK*`KD_SERIAL_W-1:0] serial_reg;

  reg                          cand_valid_reg;
  reg [        `KD_LINK_W-1:0] cand_link_reg;
  reg [        `KD_LINK_W-1:0] last_reg;  // last link taken

  // ENTRY UPDATE
  // A START of the same clock wins over a CANCEL or RETIRE because a time
  // load clears every token, so only the START can still be accepted.
  genvar l;
  generate
    for (l = 0; l < NLINK; l = l + 1) begin : g_entry
      wire start_hit = set_all | (start_valid & (start_link == l));
      wire cancel_hit = cancel_valid & (cancel_link == l);
      wire retire_hit = retire_valid & (retire_link == l);
      wire take_hit = take & (cand_link_reg == l);

      always @(posedge clk) begin
        if (!rst_n) begin
          pend_reg[l] <= 1'b0;
        end else if (start_hit | cancel_hit | retire_hit) begin
          pend_reg[l] <= 1'b1;
        end else if (take_hit) begin
          pend_reg[l] <= 1'b0;
        end
      end

      always @(posedge clk) begin
        if (start_hit) begin
          kind_reg[l*`KD_KIND_W+:`KD_KIND_W] <= `KD_KIND_START;
          serial_reg[l*`KD_SERIAL_W+:`KD_SERIAL_W] <= {`KD_SERIAL_W{1'b0}};
        end else if (cancel_hit) begin
          kind_reg[l*`KD_KIND_W+:`KD_KIND_W] <= `KD_KIND_CANCEL;
          serial_reg[l*`KD_SERIAL_W+:`KD_SERIAL_W] <= cancel_serial;
        end else if (retire_hit) begin
          kind_reg[l*`KD_KIND_W+:`KD_KIND_W] <= `KD_KIND_RETIRE;
          serial_reg[l*`KD_SERIAL_W+:`KD_SERIAL_W] <= retire_serial;
        end
      end
    end
  endgenerate

  // ROUND-ROBIN PICK
  function [3:0] first16;
    input [GROUP-1:0] bits;
    integer i;
    begin
      first16 = 4'd0;
      for (i = GROUP - 1; i >= 0; i = i - 1) begin
        if (bits[i]) begin
          first16 = i[3:0];
        end
      end
    end
  endfunction

  wire [  NPAD-1:0] pend_pad;
  wire [  NPAD-1:0] above_last;
  wire [  NPAD-1:0] upper;
  wire [  NPAD-1:0] search;
  wire [NGROUP-1:0] group_any;
  wire [       3:0] group_first;
  wire [ GROUP-1:0] group_bits;
  wire [       3:0] bit_first;

  generate
    if (NLINK < NPAD) begin : g_pad
      assign pend_pad = {{(NPAD - NLINK) {1'b0}}, pend_reg};
    end else begin : g_nopad
      assign pend_pad = pend_reg;
    end
  endgenerate

  genvar b;
  generate
    assign above_last[0] = 1'b0;
    for (b = 1; b < NPAD; b = b + 1) begin : g_above
      assign above_last[b] = (b > last_reg);
    end
    for (b = 0; b < NGROUP; b = b + 1) begin : g_group
      assign group_any[b] = |search[b*GROUP+:GROUP];
    end
  endgenerate

  assign upper       = pend_pad & above_last;
  assign search      = (|upper) ? upper : pend_pad;
  assign group_first = first16(group_any);
  assign group_bits  = search[group_first*GROUP+:GROUP];
  assign bit_first   = first16(group_bits);

  // The candidate is dropped for one clock after a take so that the cleared
  // pending bit is seen before the next pick.
  always @(posedge clk) begin
    if (!rst_n) begin
      cand_valid_reg <= 1'b0;
      cand_link_reg  <= {`KD_LINK_W{1'b0}};
      last_reg       <= {`KD_LINK_W{1'b1}};
    end else begin
      cand_valid_reg <= (|group_any) & ~take;
      cand_link_reg  <= {group_first, bit_first};
      if (take) begin
        last_reg <= cand_link_reg;
      end
    end
  end

  assign cand_valid  = cand_valid_reg;
  assign cand_link   = cand_link_reg;
  assign cand_kind   = kind_reg[cand_link_reg*`KD_KIND_W+:`KD_KIND_W];
  assign cand_serial = serial_reg[cand_link_reg*`KD_SERIAL_W+:`KD_SERIAL_W];
  assign pending_vec = pend_reg;

endmodule
