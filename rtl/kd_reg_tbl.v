// Link and ONU table commands of the register file.
`include "kd_defs.vh"

module kd_reg_tbl #(
    parameter NLINK = `KD_NLINK,
    parameter NONU  = `KD_NONU
) (
    input wire clk,
    input wire rst_n,

    // COMMANDS
    input  wire                   link_start,
    input  wire [ `KD_LINK_W-1:0] link_index,
    input  wire                   link_active,
    input  wire                   link_write,
    input  wire [   `KD_LC_W-1:0] link_wdata,
    input  wire                   onu_start,
    input  wire [  `KD_ONU_W-1:0] onu_index,
    input  wire                   onu_active,
    input  wire                   onu_write,
    input  wire [   `KD_OP_W-1:0] onu_wdata,
    output wire                   link_busy,
    output wire                   onu_busy,
    output wire                   write_busy,
    output reg                    link_load,
    output reg  [   `KD_LC_W-1:0] link_load_data,
    output reg                    onu_load,
    output reg  [   `KD_OP_W-1:0] onu_load_data,
    output wire [`KD_AXIL_DW-1:0] link_status,
    output wire [`KD_AXIL_DW-1:0] link_dyn,

    // LINK STATE SNAPSHOT
    input wire [    NLINK*`KD_ST_W-1:0] st_vec,
    input wire [             NLINK-1:0] await_vec,
    input wire [             NLINK-1:0] busy_vec,
    input wire [NLINK*`KD_SERIAL_W-1:0] serial_vec,
    input wire [             NLINK-1:0] lc_dirty_vec,
    input wire [             NLINK-1:0] lc_bank_vec,
    input wire [              NONU-1:0] blocked_vec,

    // CONTEXT ACCESS
    output reg                   aux_valid,
    input  wire                  aux_ready,
    output reg  [ `KD_TGT_W-1:0] aux_tgt,
    output reg                   aux_write,
    output reg                   aux_active,
    output reg  [`KD_LINK_W-1:0] aux_index,
    output reg  [`KD_AUX_DW-1:0] aux_wdata,
    input  wire                  aux_rvalid,
    input  wire [`KD_AUX_DW-1:0] aux_rdata
);

  // STATES
  localparam [1:0] T_IDLE = 2'd0;
  localparam [1:0] T_REQ_ENTRY = 2'd1;
  localparam [1:0] T_REQ_DYN = 2'd2;
  localparam [1:0] T_WAIT = 2'd3;

  reg  [           1:0] state_reg;
  reg                   link_pend_reg;
  reg                   onu_pend_reg;
  reg  [`KD_LINK_W-1:0] link_index_reg;
  reg                   link_active_reg;
  reg                   link_write_reg;
  reg  [  `KD_LC_W-1:0] link_wdata_reg;
  reg  [ `KD_ONU_W-1:0] onu_index_reg;
  reg                   onu_active_reg;
  reg                   onu_write_reg;
  reg  [  `KD_OP_W-1:0] onu_wdata_reg;
  reg                   run_link_reg;  // command in progress is a link command
  reg  [           1:0] resp_expect_reg;
  reg  [           1:0] resp_seen_reg;
  reg  [          15:0] status_low_reg;
  reg  [ `KD_RTT_W-1:0] status_rtt_reg;
  reg  [          31:0] dyn_reg;

  wire                  running = (state_reg != T_IDLE);
  wire                  link_read_run = run_link_reg & ~link_write_reg;

  assign link_busy = link_pend_reg | (running & run_link_reg);
  assign onu_busy = onu_pend_reg | (running & ~run_link_reg);
  assign write_busy = (link_pend_reg & link_write_reg) | (onu_pend_reg & onu_write_reg) |
      (running & (run_link_reg ? link_write_reg : onu_write_reg));
  assign link_status = {status_rtt_reg, status_low_reg};
  assign link_dyn = dyn_reg;

  // COMMAND CAPTURE
  always @(posedge clk) begin
    if (!rst_n) begin
      link_pend_reg   <= 1'b0;
      onu_pend_reg    <= 1'b0;
      link_index_reg  <= {`KD_LINK_W{1'b0}};
      link_active_reg <= 1'b0;
      link_write_reg  <= 1'b0;
      onu_index_reg   <= {`KD_ONU_W{1'b0}};
      onu_active_reg  <= 1'b0;
      onu_write_reg   <= 1'b0;
    end else begin
      if (link_start) begin
        link_pend_reg   <= 1'b1;
        link_index_reg  <= link_index;
        link_active_reg <= link_active;
        link_write_reg  <= link_write;
      end else if (state_reg == T_IDLE && link_pend_reg) begin
        link_pend_reg <= 1'b0;
      end

      if (onu_start) begin
        onu_pend_reg   <= 1'b1;
        onu_index_reg  <= onu_index;
        onu_active_reg <= onu_active;
        onu_write_reg  <= onu_write;
      end else if (state_reg == T_IDLE && onu_pend_reg && !link_pend_reg) begin
        onu_pend_reg <= 1'b0;
      end
    end
  end

  // Write data is captured without reset because it is only used with a pending command.
  always @(posedge clk) begin
    if (link_start) begin
      link_wdata_reg <= link_wdata;
    end
    if (onu_start) begin
      onu_wdata_reg <= onu_wdata;
    end
  end

  // SEQUENCER
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg       <= T_IDLE;
      run_link_reg    <= 1'b0;
      resp_expect_reg <= 2'd0;
      resp_seen_reg   <= 2'd0;
    end else begin
      case (state_reg)
        T_IDLE: begin
          resp_seen_reg <= 2'd0;
          if (link_pend_reg) begin
            state_reg       <= T_REQ_ENTRY;
            run_link_reg    <= 1'b1;
            resp_expect_reg <= link_write_reg ? 2'd1 : 2'd2;
          end else if (onu_pend_reg) begin
            state_reg       <= T_REQ_ENTRY;
            run_link_reg    <= 1'b0;
            resp_expect_reg <= 2'd1;
          end
        end
        T_REQ_ENTRY: begin
          if (aux_ready) begin
            state_reg <= link_read_run ? T_REQ_DYN : T_WAIT;
          end
        end
        T_REQ_DYN: begin
          if (aux_ready) begin
            state_reg <= T_WAIT;
          end
        end
        default: begin
          if (resp_seen_reg + aux_rvalid == resp_expect_reg) begin
            state_reg <= T_IDLE;
          end
        end
      endcase

      if (running && aux_rvalid) begin
        resp_seen_reg <= resp_seen_reg + 1'b1;
      end
    end
  end

  // AUXILIARY REQUEST
  always @* begin
    aux_valid  = (state_reg == T_REQ_ENTRY) | (state_reg == T_REQ_DYN);
    aux_tgt    = `KD_TGT_ONU;
    aux_write  = 1'b0;
    aux_active = 1'b0;
    aux_index  = {1'b0, onu_index_reg};
    aux_wdata  = {{(`KD_AUX_DW - `KD_OP_W) {1'b0}}, onu_wdata_reg};
    if (state_reg == T_REQ_DYN) begin
      aux_tgt   = `KD_TGT_DYN;
      aux_index = link_index_reg;
    end else if (run_link_reg) begin
      aux_tgt    = `KD_TGT_LINKCFG;
      aux_write  = link_write_reg;
      aux_active = link_active_reg;
      aux_index  = link_index_reg;
      aux_wdata  = link_wdata_reg;
    end else begin
      aux_write  = onu_write_reg;
      aux_active = onu_active_reg;
    end
  end

  // RESPONSES
  wire                 entry_resp = running & aux_rvalid & (resp_seen_reg == 2'd0);
  wire                 dyn_resp = running & aux_rvalid & (resp_seen_reg == 2'd1);
  wire [`KD_ONU_W-1:0] resp_onu = aux_rdata[`KD_LC_ONU];
  wire [ `KD_ST_W-1:0] snap_state = st_vec[link_index_reg*`KD_ST_W+:`KD_ST_W];

  always @* begin
    link_load      = entry_resp & link_read_run;
    link_load_data = aux_rdata[`KD_LC_W-1:0];
    onu_load       = entry_resp & ~run_link_reg & ~onu_write_reg;
    onu_load_data  = aux_rdata[`KD_OP_W-1:0];
  end

  // STATUS SNAPSHOT
  always @(posedge clk) begin
    if (!rst_n) begin
      status_low_reg <= 16'd0;
      status_rtt_reg <= {`KD_RTT_W{1'b0}};
      dyn_reg        <= 32'd0;
    end else begin
      if (link_load) begin
        status_low_reg <= {
          serial_vec[link_index_reg*`KD_SERIAL_W+:`KD_SERIAL_W],
          lc_bank_vec[link_index_reg],
          lc_dirty_vec[link_index_reg],
          busy_vec[link_index_reg],
          await_vec[link_index_reg],
          blocked_vec[resp_onu],
          snap_state
        };
      end
      if (dyn_resp && link_read_run) begin
        status_rtt_reg <= aux_rdata[`KD_LD_RTT];
        dyn_reg <= {aux_rdata[`KD_LD_RTTVALID], {(31 - `KD_Q_W) {1'b0}}, aux_rdata[`KD_LD_DEMAND]};
      end
    end
  end

endmodule
