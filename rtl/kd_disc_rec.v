// Intake of REGISTER_REQ and REGISTER_ACK records and the registration FIFO push.
`include "kd_defs.vh"

module kd_disc_rec (
    input wire clk,
    input wire rst_n,

    // REGISTRATION RECORDS
    input  wire                 s_drec_valid,
    output wire                 s_drec_ready,
    input  wire [`KD_REC_W-1:0] s_drec_data,

    // OPEN DISCOVERY WINDOWS, HIT ONE CLOCK AFTER THE RECEIVE TIME
    input  wire                  disc_on,
    output wire                  match_valid,
    output wire [`KD_TIME_W-1:0] match_rx,
    input  wire                  match_hit,

    // REGISTER_ACK TO THE RANGING CHECK
    output wire                  ack_valid,
    output wire [`KD_LINK_W-1:0] ack_link,
    output wire [`KD_LLID_W-1:0] ack_llid,
    output wire                  ack_nack,
    output wire [`KD_TIME_W-1:0] ack_rx,
    output wire [`KD_TIME_W-1:0] ack_stamp,
    output wire [`KD_TIME_W-1:0] ack_meas,

    output wire        regf_valid,
    output wire [95:0] regf_data,

    // DROP_WINDOW and DROP_MALF strobes of the intake in this clock
    input  wire [         1:0] cnt_shared,
    output wire [`KD_NCNT-1:0] cnt_inc
);

  localparam TW = `KD_TIME_W;

  // RECORD REGISTER
  reg drec_ready_reg;
  reg drec_valid_reg;
  /* verilator lint_off UNUSEDSIGNAL */
  // Flag bits other than NACK are reserved
  reg [`KD_REC_W-1:0] drec_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  wire drec_take = s_drec_valid & s_drec_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      drec_ready_reg <= 1'b0;
      drec_valid_reg <= 1'b0;
    end else begin
      drec_ready_reg <= 1'b1;
      drec_valid_reg <= drec_take;
    end
  end

  always @(posedge clk) begin
    if (drec_take) begin
      drec_reg <= s_drec_data;
    end
  end

  assign s_drec_ready = drec_ready_reg & rst_n;

  wire [`KD_RT_W-1:0] drec_type = drec_reg[`KD_R_TYPE];
  wire [TW-1:0] drec_rx = drec_reg[`KD_R_RXTIME];
  wire [TW-1:0] drec_meas = drec_rx - drec_reg[`KD_R_TSTAMP];
  wire drec_is_req = drec_valid_reg && drec_type == `KD_RT_REG_REQ;

  assign ack_valid = drec_valid_reg && drec_type == `KD_RT_REG_ACK;
  assign ack_link  = drec_reg[`KD_R_LINK];
  assign ack_llid  = drec_reg[`KD_R_LLID];
  assign ack_nack  = drec_reg[`KD_R_FLAG_NACK];
  assign ack_rx    = drec_rx;
  assign ack_stamp = drec_reg[`KD_R_TSTAMP];
  assign ack_meas  = drec_meas;

  // REGISTER_REQ CHECK
  // The receive time goes to the open-window table in the clock after the transfer,
  // and the decision is taken with its hit one clock later. A negative round-trip
  // time is dropped before the window is looked at.
  assign match_valid = drec_is_req;
  assign match_rx    = drec_rx;

  reg check_valid_reg;
  reg check_malf_reg;
  reg check_any_reg;  // DISC_PERIOD is zero
  reg [95:0] check_data_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      check_valid_reg <= 1'b0;
    end else begin
      check_valid_reg <= drec_is_req;
    end
  end

  always @(posedge clk) begin
    if (drec_is_req) begin
      check_malf_reg <= drec_meas[TW-1];
      check_any_reg <= !disc_on;
      check_data_reg[47:0] <= drec_reg[`KD_R_MAC];
      check_data_reg[63:48] <= |drec_meas[31:16] ? 16'hffff : drec_meas[15:0];
      check_data_reg[95:64] <= drec_rx;
    end
  end

  wire in_window = check_any_reg || match_hit;
  wire drop_malf = check_valid_reg && check_malf_reg;
  wire drop_window = check_valid_reg && !check_malf_reg && !in_window;
  wire take = check_valid_reg && !check_malf_reg && in_window;

  // REGISTRATION FIFO PUSH
  reg regf_valid_reg;
  reg [95:0] regf_data_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      regf_valid_reg <= 1'b0;
    end else begin
      regf_valid_reg <= take;
    end
  end

  always @(posedge clk) begin
    if (take) begin
      regf_data_reg <= check_data_reg;
    end
  end

  assign regf_valid = regf_valid_reg;
  assign regf_data  = regf_data_reg;

  // COUNTERS
  // The intake strobes DROP_WINDOW and DROP_MALF as well, and the strobes of all units
  // are ORed. A drop seen here is owed until a clock in which the intake is quiet.
  reg req_seen_reg;
  reg [2:0] owed_window_reg;
  reg [2:0] owed_malf_reg;

  wire emit_window = |owed_window_reg && !cnt_shared[1];
  wire emit_malf = |owed_malf_reg && !cnt_shared[0];

  always @(posedge clk) begin
    if (!rst_n) begin
      req_seen_reg    <= 1'b0;
      owed_window_reg <= 3'd0;
      owed_malf_reg   <= 3'd0;
    end else begin
      req_seen_reg    <= drec_is_req;
      owed_window_reg <= owed_window_reg + {2'd0, drop_window} - {2'd0, emit_window};
      owed_malf_reg   <= owed_malf_reg + {2'd0, drop_malf} - {2'd0, emit_malf};
    end
  end

  assign cnt_inc = ({{(`KD_NCNT - 1) {1'b0}}, req_seen_reg} << `KD_C_REG_REQ) |
      ({{(`KD_NCNT - 1) {1'b0}}, emit_window} << `KD_C_DROP_WINDOW) |
      ({{(`KD_NCNT - 1) {1'b0}}, emit_malf} << `KD_C_DROP_MALF);

endmodule
