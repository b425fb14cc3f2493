// Frame timer of the framed build: frame grid, frame numbers and closes.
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
    input wire [  `KD_GP_VW-1:0] gp_shadow,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [  `KD_GP_VW-1:0] gp_bank0,
    input wire [  `KD_GP_VW-1:0] gp_bank1,
    input wire                   commit_swap,
    input wire                   close_hold,
    input wire                   close_ready,
    input wire [ `KD_TIME_W-1:0] wr_frame,

    output wire                ft_run,
    output wire [`KD_FT_W-1:0] ft,
    output wire                close_valid,
    output wire [`KD_FT_W-1:0] close_data
);

  localparam TW = `KD_TIME_W;

  // PARAMETERS
  // Only FRAME_LEN and MAP_LEAD are read from the bank.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`KD_GP_VW-1:0] params = epoch[0] ? gp_bank1 : gp_bank0;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [TW-1:0] frame_len = `KD_GP(params, `KD_GP_FRAME_LEN, 32);
  wire [TW-1:0] map_lead = `KD_GP(params, `KD_GP_MAP_LEAD, 32);

  // In the swap clock the values of the next clock come from the shadow, which the new epoch's
  // bank receives at the same edge, so a start, time load or close in the first clock of the
  // new epoch uses the new values.
  wire [TW-1:0] next_len = commit_swap ? `KD_GP(gp_shadow, `KD_GP_FRAME_LEN, 32) : frame_len;
  wire [TW-1:0] next_lead = commit_swap ? `KD_GP(gp_shadow, `KD_GP_MAP_LEAD, 32) : map_lead;

  // The sum is registered to keep a second adder off the start path.
  reg [TW-1:0] first_offset_reg;  // MAP_LEAD + FRAME_LEN of the epoch in the next clock

  always @(posedge clk) first_offset_reg <= next_lead + next_len;

  // TIMER STATE
  reg run_reg;
  reg settle_reg;  // the grid just changed, so the close time is recomputed
  reg [TW-1:0] number_reg;
  reg [TW-1:0] start_reg;
  reg [TW-1:0] len_reg;  // frames C to CHANGE - 1
  reg [TW-1:0] next_len_reg;  // frames from CHANGE on
  reg [TW-1:0] change_reg;
  reg [TW-1:0] close_at_reg;  // F_C - MAP_LEAD

  wire begin_run = ~run_reg & ctrl_enable;
  wire reload = run_reg & restart;
  wire init = begin_run | reload;

  // CLOSE
  wire [TW-1:0] close_gap = now - close_at_reg;
  assign close_valid = run_reg & ~settle_reg & ~init & ~close_hold & ~close_gap[TW-1];
  wire close = close_valid & close_ready;

  // LENGTH CHANGE
  // A new FRAME_LEN takes the frames after the write frame. While frames of an earlier
  // change already hold windows it waits until that change has reached frame C.
  wire [TW-1:0] pending_gap = change_reg - number_reg;
  wire pending = ~pending_gap[TW-1] & (pending_gap != {TW{1'b0}});
  wire change_reached = ~pending | (pending_gap == {{(TW - 1) {1'b0}}, 1'b1});  // by C + 1
  wire [TW-1:0] write_gap = wr_frame - change_reg;
  wire [TW-1:0] write_ahead = wr_frame - number_reg;
  wire len_differs = (frame_len != next_len_reg);
  wire regrid = run_reg & ~init & ~close & ~close_hold & ~settle_reg & len_differs &
      (~pending | write_gap[TW-1]);
  wire write_behind = write_ahead[TW-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      run_reg <= 1'b0;
      settle_reg <= 1'b0;
      number_reg <= {TW{1'b0}};
      start_reg <= {TW{1'b0}};
      len_reg <= {TW{1'b0}};
      next_len_reg <= {TW{1'b0}};
      change_reg <= {TW{1'b0}};
    end else begin
      settle_reg <= init | close;
      if (begin_run) run_reg <= 1'b1;

      // A load keeps the number of frame C and starts it afresh.
      if (init) begin
        if (begin_run) number_reg <= {TW{1'b0}};
        start_reg <= now + first_offset_reg;
        len_reg <= frame_len;
        next_len_reg <= frame_len;
        change_reg <= begin_run ? {TW{1'b0}} : number_reg;
      end else if (close) begin
        number_reg <= number_reg + 1'b1;
        start_reg  <= start_reg + len_reg;
        if (change_reached) len_reg <= next_len_reg;
      end else if (regrid) begin
        next_len_reg <= frame_len;
        if (write_behind) begin
          len_reg <= frame_len;
          change_reg <= number_reg;
        end else begin
          change_reg <= wr_frame + 1'b1;
        end
      end
    end
  end

  always @(posedge clk) close_at_reg <= start_reg - next_lead;

  // OUTPUTS
  assign ft_run = run_reg;
  assign ft = {change_reg, next_len_reg, len_reg, start_reg, number_reg};
  assign close_data = {{(`KD_FT_W - 3 * TW) {1'b0}}, len_reg, start_reg, number_reg};

endmodule
