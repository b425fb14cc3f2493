// Small first-in first-out queue in flops with a show-ahead head.
module kd_fifo #(
    parameter DEPTH   = 16,
    parameter WIDTH   = 32,
    parameter ADDR_W  = $clog2(DEPTH),
    parameter COUNT_W = $clog2(DEPTH + 1)
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               push,
    input  wire [  WIDTH-1:0] push_data,
    input  wire               pop,
    output wire [  WIDTH-1:0] head_data,
    output wire [COUNT_W-1:0] count,
    output wire               full,
    output wire               empty
);

  // STORAGE
  reg [WIDTH-1:0] mem[0:DEPTH-1];  // contents are never reset
  reg [ADDR_W-1:0] write_ptr_reg;
  reg [ADDR_W-1:0] read_ptr_reg;
  reg [COUNT_W-1:0] count_reg;

  localparam [31:0] LAST_SLOT = DEPTH - 1;
  localparam [ADDR_W-1:0] LAST = LAST_SLOT[ADDR_W-1:0];

  wire do_push = push & ~full;
  wire do_pop = pop & ~empty;

  assign full = (count_reg == DEPTH);
  assign empty = (count_reg == {COUNT_W{1'b0}});
  assign count = count_reg;
  assign head_data = mem[read_ptr_reg];

  always @(posedge clk) begin
    if (do_push) begin
      mem[write_ptr_reg] <= push_data;
    end
  end

  // POINTERS
  always @(posedge clk) begin
    if (!rst_n) begin
      write_ptr_reg <= {ADDR_W{1'b0}};
      read_ptr_reg  <= {ADDR_W{1'b0}};
      count_reg     <= {COUNT_W{1'b0}};
    end else begin
      if (do_push) begin
        write_ptr_reg <= (write_ptr_reg == LAST) ? {ADDR_W{1'b0}} : write_ptr_reg + 1'b1;
      end
      if (do_pop) begin
        read_ptr_reg <= (read_ptr_reg == LAST) ? {ADDR_W{1'b0}} : read_ptr_reg + 1'b1;
      end
      if (do_push & ~do_pop) begin
        count_reg <= count_reg + 1'b1;
      end else if (do_pop & ~do_push) begin
        count_reg <= count_reg - 1'b1;
      end
    end
  end

endmodule
