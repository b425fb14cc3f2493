// RAM with one write and one registered read port, mapped to ASAP7 fakeregfile tiles when large.
`include "kd_defs.vh"
module kd_ram_1r1w #(
    parameter DEPTH = 256,
    parameter WIDTH = 64
) (
    input  wire                     clk,
    input  wire                     we,
    input  wire [$clog2(DEPTH)-1:0] waddr,
    input  wire [        WIDTH-1:0] wdata,
    input  wire                     re,
    input  wire [$clog2(DEPTH)-1:0] raddr,
    output wire [        WIDTH-1:0] rdata
);

`ifdef KD_ASAP7
  localparam USE_MACRO = DEPTH * WIDTH > `KD_RAM_FLOP_BITS;
`else
  localparam USE_MACRO = 0;
`endif

  wire [WIDTH-1:0] ram_rdata;
  reg              collide_reg;
  reg  [WIDTH-1:0] bypass_reg;

  // WRITE BYPASS
  // A read of the word written in the same clock returns the new word. The macros leave that
  // case undefined, so the write data is kept for one clock and replaces the read data.
  always @(posedge clk) begin
    if (re) begin
      collide_reg <= we && raddr == waddr;
      bypass_reg  <= wdata;
    end
  end

  assign rdata = collide_reg ? bypass_reg : ram_rdata;

  generate
    if (USE_MACRO) begin : g_macro

      // TILE SHAPE
      localparam ADDR_W = $clog2(DEPTH);
      localparam TILE_D = DEPTH > 64 ? 128 : DEPTH > 32 ? 64 : 32;
      localparam TILE_W = TILE_D == 32 ? 46 : 64;
      localparam TILE_AW = $clog2(TILE_D);
      localparam ROWS = (DEPTH + TILE_D - 1) / TILE_D;
      localparam COLS = (WIDTH + TILE_W - 1) / TILE_W;
      localparam ROW_W = ROWS > 1 ? $clog2(ROWS) : 1;
      localparam PAD_W = COLS * TILE_W - WIDTH;

      wire [         TILE_AW-1:0] tile_waddr;
      wire [         TILE_AW-1:0] tile_raddr;
      wire [           ROW_W-1:0] wrow;
      wire [           ROW_W-1:0] rrow;
      wire [     COLS*TILE_W-1:0] wdata_pad;
      wire [ROWS*COLS*TILE_W-1:0] tile_rdata;
      reg  [           ROW_W-1:0] rrow_reg;

      // ADDRESS SPLIT
      if (ADDR_W > TILE_AW) begin : g_rows
        assign tile_waddr = waddr[TILE_AW-1:0];
        assign tile_raddr = raddr[TILE_AW-1:0];
        assign wrow = waddr[ADDR_W-1:TILE_AW];
        assign rrow = raddr[ADDR_W-1:TILE_AW];
      end else if (ADDR_W == TILE_AW) begin : g_one_row
        assign tile_waddr = waddr;
        assign tile_raddr = raddr;
        assign wrow = 1'b0;
        assign rrow = 1'b0;
      end else begin : g_short
        assign tile_waddr = {{(TILE_AW - ADDR_W) {1'b0}}, waddr};
        assign tile_raddr = {{(TILE_AW - ADDR_W) {1'b0}}, raddr};
        assign wrow = 1'b0;
        assign rrow = 1'b0;
      end

      if (PAD_W > 0) begin : g_pad
        assign wdata_pad = {{PAD_W{1'b0}}, wdata};
      end else begin : g_no_pad
        assign wdata_pad = wdata;
      end

      always @(posedge clk) begin
        if (re) begin
          rrow_reg <= rrow;
        end
      end

      // TILES
      // The write mask is tied high because every write is a whole word.
      genvar r;
      genvar c;
      for (r = 0; r < ROWS; r = r + 1) begin : g_row
        for (c = 0; c < COLS; c = c + 1) begin : g_col
          wire              tile_we = we && wrow == r;
          wire              tile_re = re && rrow == r;
          wire [TILE_W-1:0] tile_wd = wdata_pad[c*TILE_W+:TILE_W];
          wire [TILE_W-1:0] tile_rd;

          assign tile_rdata[(r*COLS+c)*TILE_W+:TILE_W] = tile_rd;

          if (TILE_D == 128) begin : g_128x64
            fakeregfile_128x64 u_ram (
                .wclk     (clk),
                .wen_in   (tile_we),
                .waddr_in (tile_waddr),
                .wdata_in (tile_wd),
                .wmask_in ({TILE_W{1'b1}}),
                .rclk     (clk),
                .ren_in   (tile_re),
                .raddr_in (tile_raddr),
                .rdata_out(tile_rd)
            );
          end else if (TILE_D == 64) begin : g_64x64
            fakeregfile_64x64 u_ram (
                .wclk     (clk),
                .wen_in   (tile_we),
                .waddr_in (tile_waddr),
                .wdata_in (tile_wd),
                .wmask_in ({TILE_W{1'b1}}),
                .rclk     (clk),
                .ren_in   (tile_re),
                .raddr_in (tile_raddr),
                .rdata_out(tile_rd)
            );
          end else begin : g_32x46
            fakeregfile_32x46 u_ram (
                .wclk     (clk),
                .wen_in   (tile_we),
                .waddr_in (tile_waddr),
                .wdata_in (tile_wd),
                .wmask_in ({TILE_W{1'b1}}),
                .rclk     (clk),
                .ren_in   (tile_re),
                .raddr_in (tile_raddr),
                .rdata_out(tile_rd)
            );
          end
        end
      end

      assign ram_rdata = tile_rdata[rrow_reg*COLS*TILE_W+:WIDTH];

    end else begin : g_array

      // BEHAVIOURAL ARRAY
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_reg;

      always @(posedge clk) begin
        if (we) begin
          mem[waddr] <= wdata;
        end
        if (re) begin
          rdata_reg <= mem[raddr];
        end
      end

      assign ram_rdata = rdata_reg;

    end
  endgenerate

endmodule
