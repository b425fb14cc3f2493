// Frame timer of the framed build: numbers, starts and closes the frames.
`include "kd_defs.vh"

module kd_frame (
    input wire clk,
    input wire rst_n,

    input wire [ `KD_TIME_W-1:0] now,
    input wire                   ctrl_enable,
    input wire                   restart,
    // Only the bank bit of the epoch and two parameters are read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`KD_EPOCH_W-1:0] epoch,
    input wire [  `KD_GP_VW-1:0] gp_bank0,
    input wire [  `KD_GP_VW-1:0] gp_bank1,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire                   close_hold,

    output wire                ft_run,
    output wire [`KD_FT_W-1:0] ft,
    output wire                close_valid,
    output wire [`KD_FT_W-1:0] close_data
);

  localparam TW = `KD_TIME_W;

  // PARAMETERS
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`KD_GP_VW-1:0] params = epoch[0] ? gp_bank1 : gp_bank0;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [TW-1:0] frame_len = `KD_GP(params, `KD_GP_FRAME_LEN, 32);
  wire [TW-1:0] map_lead = `KD_GP(params, `KD_GP_MAP_LEAD, 32);

  reg [TW-1:0] first_offset_reg;  // MAP_LEAD + FRAME_LEN

  always @(posedge clk) first_offset_reg <= map_lead + frame_len;

  // TIMER STATE
  reg run_reg;
  reg settle_reg;  // starts were just written, the close time is not yet valid
  reg restart_seen_reg;
  reg [TW-1:0] number_reg;
  reg [TW-1:0] start_reg;
  reg [TW-1:0] len_reg;
  reg [TW-1:0] next_len_reg;
  reg [TW-1:0] next_start_reg;  // start of frame C + 1
  reg [TW-1:0] close_at_reg;  // F_C - MAP_LEAD
  reg close_valid_reg;
  reg [`KD_FT_W-1:0] close_data_reg;

  wire begin_run = ~run_reg & ctrl_enable;
  wire reload = run_reg & restart;
  wire init = begin_run | reload;

  // A restart lasts two clocks, and the frames are written in both so that the
  // second one sees the loaded time. The number moves on only in the first.
  wire first_reload = reload & ~restart_seen_reg;

  wire [TW-1:0] close_gap = now - close_at_reg;
  wire close = run_reg & ~settle_reg & ~init & ~close_hold & ~close_gap[TW-1];

  // FRAMES
  always @(posedge clk) begin
    if (!rst_n) begin
      run_reg <= 1'b0;
      settle_reg <= 1'b0;
      restart_seen_reg <= 1'b0;
      number_reg <= {TW{1'b0}};
      start_reg <= {TW{1'b0}};
      len_reg <= {TW{1'b0}};
      next_len_reg <= {TW{1'b0}};
    end else begin
      restart_seen_reg <= reload;
      settle_reg <= init;
      if (begin_run) run_reg <= 1'b1;

      if (init) begin
        if (begin_run) number_reg <= {TW{1'b0}};
        else if (first_reload) number_reg <= number_reg + 32'd2;
        start_reg <= now + first_offset_reg;
        len_reg <= frame_len;
        next_len_reg <= frame_len;
      end else if (close) begin
        number_reg <= number_reg + 1'b1;
        start_reg <= next_start_reg;
        len_reg <= next_len_reg;
        next_len_reg <= frame_len;
      end
    end
  end

  // CLOSE TIME
  always @(posedge clk) begin
    if (close) next_start_reg <= next_start_reg + next_len_reg;
    else next_start_reg <= start_reg + len_reg;
    close_at_reg <= (close ? next_start_reg : start_reg) - map_lead;
  end

  // CLOSE NOTICE
  always @(posedge clk) begin
    if (!rst_n) close_valid_reg <= 1'b0;
    else close_valid_reg <= close;
    if (close) close_data_reg <= ft;
  end

  assign ft_run = run_reg;
  assign ft = {next_len_reg, len_reg, start_reg, number_reg};
  assign close_valid = close_valid_reg;
  assign close_data = close_data_reg;

endmodule
