// One-port RAM with registered read, mapped to ASAP7 fakeram tiles when large.
`include "kd_defs.vh"
module kd_ram_sp #(
    parameter DEPTH = 256,
    parameter WIDTH = 32
) (
    input  wire                     clk,
    input  wire                     ce,
    input  wire                     we,
    input  wire [$clog2(DEPTH)-1:0] addr,
    input  wire [        WIDTH-1:0] wdata,
    output wire [        WIDTH-1:0] rdata
);

  // Small arrays stay in flops, which are cheaper than the smallest macro.
`ifdef KD_ASAP7
  localparam USE_MACRO = DEPTH * WIDTH > `KD_RAM_FLOP_BITS;
`else
  localparam USE_MACRO = 0;
`endif

  generate
    if (USE_MACRO) begin : g_macro

      // TILE SHAPE
      localparam ADDR_W = $clog2(DEPTH);
      localparam TILE_D = DEPTH >= 2048 ? 2048 : DEPTH > 128 ? 256 : DEPTH > 64 ? 128 : 64;
      localparam TILE_W = TILE_D == 2048 ? 39 :
                          TILE_D == 256 ? (WIDTH > 128 ? 256 : 32) :
                          TILE_D == 128 ? 64 : 256;
      localparam TILE_AW = $clog2(TILE_D);
      localparam ROWS = (DEPTH + TILE_D - 1) / TILE_D;
      localparam COLS = (WIDTH + TILE_W - 1) / TILE_W;
      localparam ROW_W = ROWS > 1 ? $clog2(ROWS) : 1;
      localparam PAD_W = COLS * TILE_W - WIDTH;

      wire [         TILE_AW-1:0] tile_addr;
      wire [           ROW_W-1:0] row;
      wire [     COLS*TILE_W-1:0] wdata_pad;
      wire [ROWS*COLS*TILE_W-1:0] tile_rdata;
      reg  [           ROW_W-1:0] row_reg;

      // ADDRESS SPLIT
      if (ADDR_W > TILE_AW) begin : g_rows
        assign tile_addr = addr[TILE_AW-1:0];
        assign row = addr[ADDR_W-1:TILE_AW];
      end else if (ADDR_W == TILE_AW) begin : g_one_row
        assign tile_addr = addr;
        assign row = 1'b0;
      end else begin : g_short
        assign tile_addr = {{(TILE_AW - ADDR_W) {1'b0}}, addr};
        assign row = 1'b0;
      end

      if (PAD_W > 0) begin : g_pad
        assign wdata_pad = {{PAD_W{1'b0}}, wdata};
      end else begin : g_no_pad
        assign wdata_pad = wdata;
      end

      always @(posedge clk) begin
        if (ce) begin
          row_reg <= row;
        end
      end

      // TILES
      genvar r;
      genvar c;
      for (r = 0; r < ROWS; r = r + 1) begin : g_row
        for (c = 0; c < COLS; c = c + 1) begin : g_col
          wire              tile_ce = ce && row == r;
          wire [TILE_W-1:0] tile_wd = wdata_pad[c*TILE_W+:TILE_W];
          wire [TILE_W-1:0] tile_rd;

          assign tile_rdata[(r*COLS+c)*TILE_W+:TILE_W] = tile_rd;

          if (TILE_D == 2048) begin : g_2048x39
            fakeram7_2048x39 u_ram (
                .clk    (clk),
                .ce_in  (tile_ce),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wd),
                .rd_out (tile_rd)
            );
          end else if (TILE_D == 256 && TILE_W == 256) begin : g_256x256
            fakeram7_256x256 u_ram (
                .clk    (clk),
                .ce_in  (tile_ce),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wd),
                .rd_out (tile_rd)
            );
          end else if (TILE_D == 256) begin : g_256x32
            fakeram7_256x32 u_ram (
                .clk    (clk),
                .ce_in  (tile_ce),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wd),
                .rd_out (tile_rd)
            );
          end else if (TILE_D == 128) begin : g_128x64
            fakeram7_128x64 u_ram (
                .clk    (clk),
                .ce_in  (tile_ce),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wd),
                .rd_out (tile_rd)
            );
          end else begin : g_64x256
            fakeram7_64x256 u_ram (
                .clk    (clk),
                .ce_in  (tile_ce),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wd),
                .rd_out (tile_rd)
            );
          end
        end
      end

      assign rdata = tile_rdata[row_reg*COLS*TILE_W+:WIDTH];

    end else begin : g_array

      // BEHAVIOURAL ARRAY
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_reg;

      // Read-first. Callers must not use the word read in a write clock.
      always @(posedge clk) begin
        if (ce) begin
          if (we) begin
            mem[addr] <= wdata;
          end
          rdata_reg <= mem[addr];
        end
      end

      assign rdata = rdata_reg;

    end
  endgenerate

endmodule
