// Event and registration FIFOs of the register file.
`include "kd_defs.vh"

module kd_reg_evt #(
    parameter EVT_COUNT_W  = $clog2(`KD_EVT_DEPTH + 1),
    parameter REGF_COUNT_W = $clog2(`KD_REGF_DEPTH + 1)
) (
    input wire clk,
    input wire rst_n,
    input wire live,

    // EVENT SOURCES
    input  wire [   `KD_EV_NSRC-1:0] evt_valid,
    output reg  [   `KD_EV_NSRC-1:0] evt_ready,
    input  wire [`KD_EV_NSRC*32-1:0] evt_data,

    // REGISTRATION RECORDS
    input wire        regf_valid,
    input wire [95:0] regf_data,

    // SOFTWARE SIDE
    input  wire                    evt_pop,
    output wire [            31:0] evt_head,
    output wire [ EVT_COUNT_W-1:0] evt_count,
    input  wire                    regf_pop,
    output wire [            95:0] regf_head,
    output wire [REGF_COUNT_W-1:0] regf_count,

    // STATUS PULSES
    output reg evt_pushed,
    output reg evt_lost,
    output reg regf_pushed,
    output reg regf_lost
);

  localparam NSRC = `KD_EV_NSRC;
  localparam SRC_W = $clog2(NSRC);

  // ROUND-ROBIN SOURCE PICK
  reg     [SRC_W-1:0] last_src_reg;
  reg     [SRC_W-1:0] pick;
  reg                 pick_any;
  reg     [SRC_W-1:0] probe;
  integer             offset;
  integer             slot;

  always @* begin
    pick     = last_src_reg;
    pick_any = 1'b0;
    for (offset = NSRC; offset >= 1; offset = offset - 1) begin
      slot = {{(32 - SRC_W) {1'b0}}, last_src_reg} + offset;
      if (slot >= NSRC) begin
        slot = slot - NSRC;
      end
      probe = slot[SRC_W-1:0];
      if (evt_valid[probe]) begin
        pick     = probe;
        pick_any = 1'b1;
      end
    end
    evt_ready = {NSRC{1'b0}};
    if (live && pick_any) begin
      evt_ready[pick] = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      last_src_reg <= NSRC[SRC_W-1:0] - 1'b1;
    end else if (live && pick_any) begin
      last_src_reg <= pick;
    end
  end

  // EVENT FIFO
  wire        evt_take = live & pick_any;
  wire        evt_full;
  wire        evt_empty;
  wire [31:0] evt_fifo_head;

  always @* begin
    evt_pushed = evt_take & ~evt_full;
    evt_lost   = evt_take & evt_full;
  end

  kd_fifo #(
      .DEPTH(`KD_EVT_DEPTH),
      .WIDTH(32)
  ) u_evt_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (evt_pushed),
      .push_data(evt_data[32*pick+:32]),
      .pop      (evt_pop & ~evt_empty),
      .head_data(evt_fifo_head),
      .count    (evt_count),
      .full     (evt_full),
      .empty    (evt_empty)
  );

  assign evt_head = evt_empty ? 32'd0 : evt_fifo_head;

  // REGISTRATION FIFO
  wire        regf_full;
  wire        regf_empty;
  wire [95:0] regf_fifo_head;

  always @* begin
    regf_pushed = regf_valid & ~regf_full;
    regf_lost   = regf_valid & regf_full;
  end

  kd_fifo #(
      .DEPTH(`KD_REGF_DEPTH),
      .WIDTH(96)
  ) u_regf_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (regf_pushed),
      .push_data(regf_data),
      .pop      (regf_pop & ~regf_empty),
      .head_data(regf_fifo_head),
      .count    (regf_count),
      .full     (regf_full),
      .empty    (regf_empty)
  );

  assign regf_head = regf_empty ? 96'd0 : regf_fifo_head;

endmodule
