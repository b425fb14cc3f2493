// Statistics, cycle, utilization and frame registers of the register file.
`include "kd_defs.vh"

module kd_reg_stat (
    input wire clk,
    input wire rst_n,

    // WRITE AND READ DECODE
    input  wire                   wr_ok,
    input  wire [`KD_AXIL_AW-1:0] waddr,
    input  wire [`KD_AXIL_DW-1:0] wdata,
    input  wire [`KD_AXIL_DW-1:0] wmask,
    output wire                   w_listed,
    output wire                   w_refused,
    input  wire [`KD_AXIL_AW-1:0] raddr,
    output wire                   r_listed,
    output reg  [`KD_AXIL_DW-1:0] r_word,

    // STATISTICS UNIT
    output wire                  snap_valid,
    output wire [`KD_LINK_W-1:0] snap_link,
    output wire                  snap_clear,
    input  wire                  snap_done,
    input  wire [`KD_STAT_W-1:0] snap_data,
    output wire [`KD_TIME_W-1:0] util_interval,
    output wire                  util_write,
    input  wire [`KD_TIME_W-1:0] cycle_last,
    input  wire [`KD_TIME_W-1:0] cycle_min,
    input  wire [`KD_TIME_W-1:0] cycle_max,
    input  wire [ `KD_CNT_W-1:0] cycle_count,
    input  wire [ `KD_CNT_W-1:0] util_granted,
    input  wire [ `KD_CNT_W-1:0] util_used,
    input  wire [ `KD_CNT_W-1:0] util_seq,
    input  wire [`KD_TIME_W-1:0] frame_number,
    input  wire [`KD_TIME_W-1:0] frame_start
);

  localparam CW = `KD_STAT_CNT_W;
  localparam [`KD_TIME_W-1:0] INTERVAL_MASK = 32'h7fff_ffff;
  localparam [`KD_AXIL_AW-1:0] A_STAT_DATA5 = `KD_A_STAT_DATA0 + 12'h014;

  // WRITE DECODE
  wire w_aligned = waddr[1:0] == 2'b00;
  wire w_is_cmd = waddr == `KD_A_STAT_CMD;
  wire w_is_interval = waddr == `KD_A_UTIL_IVL;
  wire w_is_data = w_aligned & (waddr >= `KD_A_STAT_DATA0) & (waddr <= A_STAT_DATA5);
  wire w_is_readonly = w_is_data | (w_aligned & (waddr >= `KD_A_CYCLE_LAST) &
      (waddr <= `KD_A_FRAME_START) & ~w_is_interval);
  reg busy_reg;

  assign w_listed  = w_is_cmd | w_is_interval | w_is_readonly;
  assign w_refused = w_is_cmd & busy_reg;

  // SNAPSHOT COMMAND
  // BUSY rises with the accepted write and falls in the clock the data words are loaded.
  reg [8:0] cmd_reg;
  reg snap_valid_reg;
  reg [`KD_STAT_W-1:0] data_reg;
  wire cmd_start = wr_ok & w_is_cmd;

  always @(posedge clk) begin
    if (!rst_n) begin
      cmd_reg        <= 9'd0;
      busy_reg       <= 1'b0;
      snap_valid_reg <= 1'b0;
      data_reg       <= {`KD_STAT_W{1'b0}};
    end else begin
      snap_valid_reg <= cmd_start;
      if (cmd_start) begin
        cmd_reg  <= wdata[8:0];
        busy_reg <= 1'b1;
      end else if (snap_done) begin
        busy_reg <= 1'b0;
      end
      if (snap_done) data_reg <= snap_data;
    end
  end

  assign snap_valid = snap_valid_reg;
  assign snap_link  = cmd_reg[`KD_CMD_INDEX];
  assign snap_clear = cmd_reg[`KD_CMD_CLEAR];

  // UTILIZATION INTERVAL
  reg [`KD_TIME_W-1:0] interval_reg;
  reg interval_write_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      interval_reg       <= {`KD_TIME_W{1'b0}};
      interval_write_reg <= 1'b0;
    end else begin
      interval_write_reg <= wr_ok & w_is_interval;
      if (wr_ok && w_is_interval) begin
        interval_reg <= ((interval_reg & ~wmask) | (wdata & wmask)) & INTERVAL_MASK;
      end
    end
  end

  assign util_interval = interval_reg;
  assign util_write    = interval_write_reg;

  // READ DECODE
  reg listed;

  always @* begin
    r_word = 32'd0;
    listed = 1'b1;
    case (raddr)
      `KD_A_STAT_CMD: r_word = {busy_reg, 22'd0, cmd_reg};
      `KD_A_STAT_DATA0: r_word = data_reg[31:0];
      `KD_A_STAT_DATA0 + 12'h004: r_word = {16'd0, data_reg[CW-1:32]};
      `KD_A_STAT_DATA0 + 12'h008: r_word = data_reg[CW+:32];
      `KD_A_STAT_DATA0 + 12'h00c: r_word = {16'd0, data_reg[2*CW-1:CW+32]};
      `KD_A_STAT_DATA0 + 12'h010: r_word = data_reg[2*CW+:32];
      A_STAT_DATA5: r_word = {16'd0, data_reg[3*CW-1:2*CW+32]};
      `KD_A_CYCLE_LAST: r_word = cycle_last;
      `KD_A_CYCLE_MIN: r_word = cycle_min;
      `KD_A_CYCLE_MAX: r_word = cycle_max;
      `KD_A_CYCLE_COUNT: r_word = cycle_count;
      `KD_A_UTIL_IVL: r_word = interval_reg;
      `KD_A_UTIL_GRANTED: r_word = util_granted;
      `KD_A_UTIL_USED: r_word = util_used;
      `KD_A_UTIL_SEQ: r_word = util_seq;
      `KD_A_FRAME_NUMBER: r_word = frame_number;
      `KD_A_FRAME_START: r_word = frame_start;
      default: listed = 1'b0;
    endcase
  end

  assign r_listed = listed;

endmodule
