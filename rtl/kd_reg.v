// AXI4-Lite register file with shadow and active global parameters.
`include "kd_defs.vh"

module kd_reg #(
    parameter NLINK  = `KD_NLINK,
    parameter NONU   = `KD_NONU,
    parameter FRAMED = 0
) (
    input wire clk,
    input wire rst_n,

    // AXI4-LITE
    input  wire                   s_axil_awvalid,
    output wire                   s_axil_awready,
    input  wire [`KD_AXIL_AW-1:0] s_axil_awaddr,
    input  wire [            2:0] s_axil_awprot,
    input  wire                   s_axil_wvalid,
    output wire                   s_axil_wready,
    input  wire [`KD_AXIL_DW-1:0] s_axil_wdata,
    input  wire [            3:0] s_axil_wstrb,
    output wire                   s_axil_bvalid,
    input  wire                   s_axil_bready,
    output wire [            1:0] s_axil_bresp,
    input  wire                   s_axil_arvalid,
    output wire                   s_axil_arready,
    input  wire [`KD_AXIL_AW-1:0] s_axil_araddr,
    input  wire [            2:0] s_axil_arprot,
    output wire                   s_axil_rvalid,
    input  wire                   s_axil_rready,
    output wire [`KD_AXIL_DW-1:0] s_axil_rdata,
    output wire [            1:0] s_axil_rresp,
    output wire                   irq,

    // BUILD AND CONTROL
    input  wire [`KD_EPOCH_W-1:0] epoch,
    output wire                   ctrl_enable,
    output wire                   cnt_clear,
    output wire [  `KD_GP_VW-1:0] gp_shadow,
    output wire [  `KD_GP_VW-1:0] gp_bank0,
    output wire [  `KD_GP_VW-1:0] gp_bank1,

    // COMMIT
    output wire                commit_sw,
    input  wire                commit_swap,
    input  wire                cfg_pending,
    input  wire                cfg_busy,
    input  wire                cfg_error,
    input  wire [`KD_CE_W-1:0] cfg_cause,

    // LINK STATE
    input wire [    NLINK*`KD_ST_W-1:0] st_vec,
    input wire [             NLINK-1:0] await_vec,
    input wire [             NLINK-1:0] busy_vec,
    input wire [NLINK*`KD_SERIAL_W-1:0] serial_vec,
    input wire [             NLINK-1:0] lc_dirty_vec,
    input wire [             NLINK-1:0] lc_bank_vec,
    input wire [              NONU-1:0] blocked_vec,

    // UNBLOCK
    output wire                 unblock_valid,
    output wire [`KD_ONU_W-1:0] unblock_onu,

    // CONTEXT ACCESS
    output wire                  aux_valid,
    input  wire                  aux_ready,
    output wire [ `KD_TGT_W-1:0] aux_tgt,
    output wire                  aux_write,
    output wire                  aux_active,
    output wire [`KD_LINK_W-1:0] aux_index,
    output wire [`KD_AUX_DW-1:0] aux_wdata,
    input  wire                  aux_rvalid,
    input  wire [`KD_AUX_DW-1:0] aux_rdata,

    // EVENTS, REGISTRATIONS, COUNTERS, INTERRUPTS
    input  wire [   `KD_EV_NSRC-1:0] evt_valid,
    output wire [   `KD_EV_NSRC-1:0] evt_ready,
    input  wire [`KD_EV_NSRC*32-1:0] evt_data,
    input  wire                      regf_valid,
    input  wire [              95:0] regf_data,
    input  wire [      `KD_NCNT-1:0] cnt_inc,
    input  wire [     `KD_IRQ_W-1:0] irq_set,

    // STATISTICS AND FRAMES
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

  localparam [1:0] RESP_OKAY = 2'b00;
  localparam [1:0] RESP_SLVERR = 2'b10;
  localparam [6:0] COUNTER_SLOTS = `KD_NCNT;

  // GLOBAL PARAMETER RESET VALUES AND WIDTHS
  localparam [`KD_GP_VW-1:0] GP_RESET = {
    32'd12800,  // MAP_LEAD
    32'd7812,  // FRAME_LEN
    32'd6,  // BACKOFF
    32'd0,  // DISC_SPREAD
    32'd64,  // DISC_OH
    32'd0,  // DISC_PERIOD
    32'd3,  // RANGE_RETRIES
    32'd3,  // MISS_LIMIT
    32'd1000,  // MISS_TIMEOUT
    32'd16,  // DRIFT_LIMIT
    32'd8,  // RX_TOLERANCE
    32'd12500,  // RTT_MAX
    32'd0,  // RTT_MIN
    32'd262144,  // LOOKAHEAD
    32'd64,  // MAC_MARGIN
    32'd256,  // GATE_LEAD
    32'd3277,  // QUANTA_SCALE
    32'd0,  // MIN_GRANT
    32'd125000,  // CYCLE_BUDGET
    32'd7812,  // GMAX
    32'd0  // MODE
  };

  localparam [`KD_GP_VW-1:0] GP_MASK = {
    32'h0000_ffff,
    32'h00ff_ffff,
    32'h0000_001f,
    32'h0000_ffff,
    32'h0000_ffff,
    32'hffff_ffff,
    32'h0000_000f,
    32'h0000_00ff,
    32'h0000_ffff,
    32'h0000_ffff,
    32'h0000_ffff,
    32'h0000_ffff,
    32'h0000_ffff,
    32'hffff_ffff,
    32'h0000_ffff,
    32'h0000_ffff,
    32'h0001_ffff,
    32'h00ff_ffff,
    32'h00ff_ffff,
    32'h00ff_ffff,
    32'h0000_0003
  };

  // Bits of the staging words that a table write takes. The weight reciprocal
  // bits in words 2 and 3 are kept, because they must read back as written.
  localparam [`KD_LC_W-1:0] LC_WMASK = {32'hffff_ffff, 32'hffff_ffff, 32'h80ff_ffff, 32'hff7f_7fff};
  localparam [`KD_OP_W-1:0] OP_WMASK = {16'hffff, 32'hffff_ffff, 32'hffff_ffff};

  // FIFO fill counts
  localparam EVT_COUNT_W = $clog2(`KD_EVT_DEPTH + 1);
  localparam REGF_COUNT_W = $clog2(`KD_REGF_DEPTH + 1);

  // Not used by this register map
  wire unused_prot = ^{s_axil_awprot, s_axil_arprot};

  // RESET RELEASE
  // Ports stay closed in the first clock after reset, so live_reg lags reset by one clock.
  // Handshake outputs are also gated with rst_n, because the synchronous reset has not
  // taken effect yet in the first clock of a reset.
  reg  live_reg;
  wire open_ports = rst_n & live_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      live_reg <= 1'b0;
    end else begin
      live_reg <= 1'b1;
    end
  end

  // WRITE CHANNEL
  reg                   aw_full_reg;
  reg [`KD_AXIL_AW-1:0] aw_addr_reg;
  reg                   w_full_reg;
  reg [`KD_AXIL_DW-1:0] w_data_reg;
  reg [            3:0] w_strb_reg;
  reg                   bvalid_reg;
  reg [            1:0] bresp_reg;

  assign s_axil_awready = open_ports & ~aw_full_reg & ~bvalid_reg;
  assign s_axil_wready  = open_ports & ~w_full_reg & ~bvalid_reg;
  assign s_axil_bvalid  = rst_n & bvalid_reg;
  assign s_axil_bresp   = bresp_reg;

  wire [31:0] strobe_mask = {
    {8{w_strb_reg[3]}}, {8{w_strb_reg[2]}}, {8{w_strb_reg[1]}}, {8{w_strb_reg[0]}}
  };

  // WRITE DECODE
  wire [`KD_AXIL_AW-1:0] waddr = aw_addr_reg;
  wire [4:0] wslot = waddr[6:2];
  wire [6:0] wcounter = waddr[8:2];
  wire waligned = (waddr[1:0] == 2'b00);
  wire w_is_shadow = waligned & (waddr[11:7] == 5'b0_0010) & (wslot < `KD_NGP);
  wire w_is_active = waligned & (waddr[11:7] == 5'b0_0011) & (wslot < `KD_NGP);
  wire w_is_counter = waligned & (waddr[11:9] == 3'b001) & (wcounter < COUNTER_SLOTS);
  wire w_is_ctrl = (waddr == `KD_A_CTRL);
  wire w_is_commit = (waddr == `KD_A_COMMIT);
  wire w_is_cnt_clear = (waddr == `KD_A_CNT_CLEAR);
  wire w_is_irq_status = (waddr == `KD_A_IRQ_STATUS);
  wire w_is_irq_enable = (waddr == `KD_A_IRQ_ENABLE);
  wire w_is_link_cmd = (waddr == `KD_A_LINK_CMD);
  wire w_is_onu_cmd = (waddr == `KD_A_ONU_CMD);
  wire w_is_link_data = waligned & (waddr >= `KD_A_LINK_DATA0) & (waddr <= `KD_A_LINK_DATA3);
  wire w_is_onu_data = waligned & (waddr >= `KD_A_ONU_DATA0) & (waddr <= `KD_A_ONU_DATA2);
  wire w_is_unblock = (waddr == `KD_A_ONU_UNBLOCK);
  wire w_is_readonly = w_is_active | w_is_counter | (waddr == `KD_A_ID) |
      (waddr == `KD_A_VERSION) | (waddr == `KD_A_BUILD) | (waddr == `KD_A_COMMIT_STAT) |
      (waddr == `KD_A_LINK_STATUS) | (waddr == `KD_A_LINK_DYN) |
      (waligned & (waddr >= `KD_A_ONU_BLOCKED0) & (waddr <= `KD_A_ONU_BLOCKED0 + 12'h00c)) |
      (waligned & (waddr >= `KD_A_REGF_STATUS) & (waddr <= `KD_A_REGF_DATA2)) |
      (waddr == `KD_A_EVT_STATUS) | (waddr == `KD_A_EVT_DATA);
  wire w_stat_listed;
  wire w_stat_refused;
  wire w_listed = w_is_shadow | w_is_ctrl | w_is_commit | w_is_cnt_clear | w_is_irq_status |
      w_is_irq_enable | w_is_link_cmd | w_is_onu_cmd | w_is_link_data | w_is_onu_data |
      w_is_unblock | w_is_readonly | w_stat_listed;

  // WRITE EXECUTION
  wire link_busy;
  wire onu_busy;
  wire table_write_busy;
  reg commit_sw_reg;

  // Shadow and table writes wait out a commit, including the clock in which commit_sw is seen.
  wire commit_running = cfg_busy | commit_sw_reg;
  wire link_cmd_write = w_is_link_cmd & w_data_reg[`KD_CMD_WRITE] & ~link_busy;
  wire onu_cmd_write = w_is_onu_cmd & w_data_reg[`KD_CMD_WRITE] & ~onu_busy;
  wire wait_commit = commit_running & (w_is_shadow | link_cmd_write | onu_cmd_write);
  wire wait_table = w_is_commit & w_data_reg[0] & table_write_busy;
  wire write_held = aw_full_reg & w_full_reg;
  wire wr_exec = write_held & ~bvalid_reg & ~wait_commit & ~wait_table;
  wire cmd_refused = (w_is_link_cmd & link_busy) | (w_is_onu_cmd & onu_busy) | w_stat_refused;
  wire wr_ok = wr_exec & w_listed & ~cmd_refused;

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_full_reg <= 1'b0;
      aw_addr_reg <= {`KD_AXIL_AW{1'b0}};
      w_full_reg  <= 1'b0;
      w_data_reg  <= {`KD_AXIL_DW{1'b0}};
      w_strb_reg  <= 4'd0;
      bvalid_reg  <= 1'b0;
      bresp_reg   <= RESP_OKAY;
    end else begin
      if (s_axil_awvalid && s_axil_awready) begin
        aw_full_reg <= 1'b1;
        aw_addr_reg <= s_axil_awaddr;
      end else if (wr_exec) begin
        aw_full_reg <= 1'b0;
      end

      if (s_axil_wvalid && s_axil_wready) begin
        w_full_reg <= 1'b1;
        w_data_reg <= s_axil_wdata;
        w_strb_reg <= s_axil_wstrb;
      end else if (wr_exec) begin
        w_full_reg <= 1'b0;
      end

      if (wr_exec) begin
        bvalid_reg <= 1'b1;
        bresp_reg  <= (w_listed && !cmd_refused) ? RESP_OKAY : RESP_SLVERR;
      end else if (s_axil_bready) begin
        bvalid_reg <= 1'b0;
      end
    end
  end

  // CONTROL AND COMMAND REGISTERS
  reg                  ctrl_enable_reg;
  reg  [`KD_IRQ_W-1:0] irq_enable_reg;
  reg                  cnt_clear_reg;
  reg                  unblock_valid_reg;
  reg  [`KD_ONU_W-1:0] unblock_onu_reg;
  reg  [          9:0] link_cmd_reg;
  reg  [          9:0] onu_cmd_reg;
  reg  [         31:0] link_data_reg                                                          [0:3];
  reg  [         31:0] onu_data_reg                                                           [0:2];

  wire                 link_load;
  wire [ `KD_LC_W-1:0] link_load_data;
  wire                 onu_load;
  wire [ `KD_OP_W-1:0] onu_load_data;
  wire                 link_start = wr_ok & w_is_link_cmd;
  wire                 onu_start = wr_ok & w_is_onu_cmd;
  wire [          1:0] stage_word = waddr[3:2] - 2'd1;  // DATA0 sits at offset 4 of its group

  wire [`KD_IRQ_W-1:0] irq_lanes = strobe_mask[`KD_IRQ_W-1:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      ctrl_enable_reg   <= 1'b0;
      irq_enable_reg    <= {`KD_IRQ_W{1'b0}};
      commit_sw_reg     <= 1'b0;
      cnt_clear_reg     <= 1'b0;
      unblock_valid_reg <= 1'b0;
      unblock_onu_reg   <= {`KD_ONU_W{1'b0}};
      link_cmd_reg      <= 10'd0;
      onu_cmd_reg       <= 10'd0;
    end else begin
      commit_sw_reg     <= wr_ok & w_is_commit & w_data_reg[0];
      cnt_clear_reg     <= wr_ok & w_is_cnt_clear & w_data_reg[0];
      unblock_valid_reg <= wr_ok & w_is_unblock;
      if (wr_ok && w_is_unblock) begin
        unblock_onu_reg <= w_data_reg[`KD_ONU_W-1:0];
      end
      if (wr_ok && w_is_ctrl && w_strb_reg[0]) begin
        ctrl_enable_reg <= w_data_reg[`KD_CTRL_ENABLE];
      end
      if (wr_ok && w_is_irq_enable) begin
        irq_enable_reg <= (irq_enable_reg & ~irq_lanes) | (w_data_reg[`KD_IRQ_W-1:0] & irq_lanes);
      end
      if (link_start) begin
        link_cmd_reg <= w_data_reg[9:0];
      end
      if (onu_start) begin
        onu_cmd_reg <= {w_data_reg[9:8], 1'b0, w_data_reg[`KD_ONU_W-1:0]};
      end
    end
  end

  // STAGING WORDS
  // A table read result overwrites the staging words, ahead of a software write in the same clock.
  integer word;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (word = 0; word < 4; word = word + 1) begin
        link_data_reg[word] <= 32'd0;
      end
      for (word = 0; word < 3; word = word + 1) begin
        onu_data_reg[word] <= 32'd0;
      end
    end else begin
      if (link_load) begin
        for (word = 0; word < 4; word = word + 1) begin
          link_data_reg[word] <= link_load_data[32*word+:32];
        end
      end else if (wr_ok && w_is_link_data) begin
        link_data_reg[stage_word] <= (link_data_reg[stage_word] & ~strobe_mask) |
            (w_data_reg & strobe_mask);
      end

      if (onu_load) begin
        onu_data_reg[0] <= onu_load_data[31:0];
        onu_data_reg[1] <= onu_load_data[63:32];
        onu_data_reg[2] <= {16'd0, onu_load_data[79:64]};
      end else if (wr_ok && w_is_onu_data) begin
        onu_data_reg[stage_word] <= (onu_data_reg[stage_word] & ~strobe_mask) |
            (w_data_reg & strobe_mask);
      end
    end
  end

  assign ctrl_enable   = ctrl_enable_reg;
  assign cnt_clear     = cnt_clear_reg;
  assign commit_sw     = commit_sw_reg;
  assign unblock_valid = unblock_valid_reg;
  assign unblock_onu   = unblock_onu_reg;

  // TABLE COMMANDS
  wire [`KD_AXIL_DW-1:0] link_status;
  wire [`KD_AXIL_DW-1:0] link_dyn;
  wire [   `KD_LC_W-1:0] link_wdata = {
    link_data_reg[3], link_data_reg[2], link_data_reg[1], link_data_reg[0]
  } & LC_WMASK;
  wire [   `KD_OP_W-1:0] onu_wdata = {
    onu_data_reg[2][15:0], onu_data_reg[1], onu_data_reg[0]
  } & OP_WMASK;

  kd_reg_tbl #(
      .NLINK(NLINK),
      .NONU (NONU)
  ) u_tbl (
      .clk           (clk),
      .rst_n         (rst_n),
      .link_start    (link_start),
      .link_index    (w_data_reg[`KD_CMD_INDEX]),
      .link_active   (w_data_reg[`KD_CMD_ACTIVE]),
      .link_write    (w_data_reg[`KD_CMD_WRITE]),
      .link_wdata    (link_wdata),
      .onu_start     (onu_start),
      .onu_index     (w_data_reg[`KD_ONU_W-1:0]),
      .onu_active    (w_data_reg[`KD_CMD_ACTIVE]),
      .onu_write     (w_data_reg[`KD_CMD_WRITE]),
      .onu_wdata     (onu_wdata),
      .link_busy     (link_busy),
      .onu_busy      (onu_busy),
      .write_busy    (table_write_busy),
      .link_load     (link_load),
      .link_load_data(link_load_data),
      .onu_load      (onu_load),
      .onu_load_data (onu_load_data),
      .link_status   (link_status),
      .link_dyn      (link_dyn),
      .st_vec        (st_vec),
      .await_vec     (await_vec),
      .busy_vec      (busy_vec),
      .serial_vec    (serial_vec),
      .lc_dirty_vec  (lc_dirty_vec),
      .lc_bank_vec   (lc_bank_vec),
      .blocked_vec   (blocked_vec),
      .aux_valid     (aux_valid),
      .aux_ready     (aux_ready),
      .aux_tgt       (aux_tgt),
      .aux_write     (aux_write),
      .aux_active    (aux_active),
      .aux_index     (aux_index),
      .aux_wdata     (aux_wdata),
      .aux_rvalid    (aux_rvalid),
      .aux_rdata     (aux_rdata)
  );

  // A command write that waits for a commit already reads as busy
  wire link_cmd_waiting = write_held & w_is_link_cmd & w_data_reg[`KD_CMD_WRITE] & wait_commit;
  wire onu_cmd_waiting = write_held & w_is_onu_cmd & w_data_reg[`KD_CMD_WRITE] & wait_commit;

  // GLOBAL PARAMETERS
  reg [`KD_GP_VW-1:0] gp_shadow_reg;
  reg [`KD_GP_VW-1:0] gp_bank0_reg;
  reg [`KD_GP_VW-1:0] gp_bank1_reg;

  genvar param;
  generate
    for (param = 0; param < `KD_NGP; param = param + 1) begin : g_param
      always @(posedge clk) begin
        if (!rst_n) begin
          gp_shadow_reg[32*param+:32] <= GP_RESET[32*param+:32];
        end else if (wr_ok && w_is_shadow && wslot == param) begin
          gp_shadow_reg[32*param+:32] <= ((gp_shadow_reg[32*param+:32] & ~strobe_mask) |
              (w_data_reg & strobe_mask)) & GP_MASK[32*param+:32];
        end
      end
    end
  endgenerate

  // The swap clock still shows the old epoch, so the new epoch's bank is the one not selected by it.
  always @(posedge clk) begin
    if (!rst_n) begin
      gp_bank0_reg <= GP_RESET;
      gp_bank1_reg <= GP_RESET;
    end else if (commit_swap) begin
      if (epoch[0]) begin
        gp_bank0_reg <= gp_shadow_reg;
      end else begin
        gp_bank1_reg <= gp_shadow_reg;
      end
    end
  end

  assign gp_shadow = gp_shadow_reg;
  assign gp_bank0  = gp_bank0_reg;
  assign gp_bank1  = gp_bank1_reg;

  // EVENT AND REGISTRATION FIFOS
  wire                    evt_pop;
  wire [            31:0] evt_head;
  wire [ EVT_COUNT_W-1:0] evt_count;
  wire                    regf_pop;
  wire [            95:0] regf_head;
  wire [REGF_COUNT_W-1:0] regf_count;
  wire                    evt_pushed;
  wire                    evt_lost;
  wire                    regf_pushed;
  wire                    regf_lost;

  kd_reg_evt #(
      .EVT_COUNT_W (EVT_COUNT_W),
      .REGF_COUNT_W(REGF_COUNT_W)
  ) u_evt (
      .clk        (clk),
      .rst_n      (rst_n),
      .live       (open_ports),
      .evt_valid  (evt_valid),
      .evt_ready  (evt_ready),
      .evt_data   (evt_data),
      .regf_valid (regf_valid),
      .regf_data  (regf_data),
      .evt_pop    (evt_pop),
      .evt_head   (evt_head),
      .evt_count  (evt_count),
      .regf_pop   (regf_pop),
      .regf_head  (regf_head),
      .regf_count (regf_count),
      .evt_pushed (evt_pushed),
      .evt_lost   (evt_lost),
      .regf_pushed(regf_pushed),
      .regf_lost  (regf_lost)
  );

  // INTERRUPTS
  reg  [`KD_IRQ_W-1:0] irq_status_reg;
  reg                  irq_reg;
  wire [`KD_IRQ_W-1:0] irq_internal;
  wire [`KD_IRQ_W-1:0] irq_clear;

  assign irq_internal = ({{(`KD_IRQ_W - 1) {1'b0}}, evt_pushed} << `KD_IRQ_EVENT) |
      ({{(`KD_IRQ_W - 1) {1'b0}}, regf_pushed} << `KD_IRQ_REGFIFO) |
      ({{(`KD_IRQ_W - 1) {1'b0}}, evt_lost | regf_lost} << `KD_IRQ_OVERFLOW);
  assign irq_clear = (wr_ok && w_is_irq_status) ? w_data_reg[`KD_IRQ_W-1:0] & irq_lanes :
      {`KD_IRQ_W{1'b0}};

  // A cause that is set in the clock of its clear stays set
  always @(posedge clk) begin
    if (!rst_n) begin
      irq_status_reg <= {`KD_IRQ_W{1'b0}};
      irq_reg        <= 1'b0;
    end else begin
      irq_status_reg <= (irq_status_reg & ~irq_clear) | irq_set | irq_internal;
      irq_reg        <= |(irq_status_reg & irq_enable_reg);
    end
  end

  assign irq = rst_n & irq_reg;

  // COUNTERS
  reg  [`KD_CNT_W-1:0] counter_reg [0:`KD_NCNT-1];
  wire [ `KD_NCNT-1:0] counter_inc;

  assign counter_inc = cnt_inc | ({{(`KD_NCNT - 1) {1'b0}}, evt_lost} << `KD_C_EVT_OVF) |
      ({{(`KD_NCNT - 1) {1'b0}}, regf_lost} << `KD_C_REGF_OVF);

  // A clear wins over an increment in the same clock
  genvar index;
  generate
    for (index = 0; index < `KD_NCNT; index = index + 1) begin : g_counter
      always @(posedge clk) begin
        if (!rst_n || cnt_clear_reg) begin
          counter_reg[index] <= {`KD_CNT_W{1'b0}};
        end else if (counter_inc[index] && counter_reg[index] != {`KD_CNT_W{1'b1}}) begin
          counter_reg[index] <= counter_reg[index] + 1'b1;
        end
      end
    end
  endgenerate

  // READ CHANNEL
  // The address is registered first and the data selected in the next clock.
  reg                   read_pend_reg;
  reg [`KD_AXIL_AW-1:0] ar_addr_reg;
  reg                   rvalid_reg;
  reg [`KD_AXIL_DW-1:0] rdata_reg;
  reg [            1:0] rresp_reg;

  assign s_axil_arready = open_ports & ~read_pend_reg & ~rvalid_reg;
  assign s_axil_rvalid  = rst_n & rvalid_reg;
  assign s_axil_rdata   = rdata_reg;
  assign s_axil_rresp   = rresp_reg;

  // READ DECODE
  wire [            4:0] rslot = ar_addr_reg[6:2];
  wire [            6:0] rcounter = ar_addr_reg[8:2];
  wire [          127:0] blocked_words = {{(128 - NONU) {1'b0}}, blocked_vec};
  wire [           31:0] build_word = {7'd0, NLINK[8:0], NONU[7:0] - 8'd1, 7'd0, FRAMED != 0};
  wire                   r_stat_listed;
  wire [`KD_AXIL_DW-1:0] r_stat_word;
  reg  [`KD_AXIL_DW-1:0] read_word;
  reg                    read_error;

  // STATISTICS AND FRAME REGISTERS
  kd_reg_stat u_stat (
      .clk          (clk),
      .rst_n        (rst_n),
      .wr_ok        (wr_ok),
      .waddr        (waddr),
      .wdata        (w_data_reg),
      .wmask        (strobe_mask),
      .w_listed     (w_stat_listed),
      .w_refused    (w_stat_refused),
      .raddr        (ar_addr_reg),
      .r_listed     (r_stat_listed),
      .r_word       (r_stat_word),
      .snap_valid   (snap_valid),
      .snap_link    (snap_link),
      .snap_clear   (snap_clear),
      .snap_done    (snap_done),
      .snap_data    (snap_data),
      .util_interval(util_interval),
      .util_write   (util_write),
      .cycle_last   (cycle_last),
      .cycle_min    (cycle_min),
      .cycle_max    (cycle_max),
      .cycle_count  (cycle_count),
      .util_granted (util_granted),
      .util_used    (util_used),
      .util_seq     (util_seq),
      .frame_number (frame_number),
      .frame_start  (frame_start)
  );

  assign evt_pop  = read_pend_reg & (ar_addr_reg == `KD_A_EVT_DATA);
  assign regf_pop = read_pend_reg & (ar_addr_reg == `KD_A_REGF_DATA2);

  always @* begin
    read_word  = 32'd0;
    read_error = 1'b0;
    if (ar_addr_reg[1:0] != 2'b00) begin
      read_error = 1'b1;
    end else if (ar_addr_reg[11:7] == 5'b0_0010) begin
      if (rslot < `KD_NGP) begin
        read_word = gp_shadow_reg[32*rslot+:32];
      end else begin
        read_error = 1'b1;
      end
    end else if (ar_addr_reg[11:7] == 5'b0_0011) begin
      if (rslot < `KD_NGP) begin
        read_word = epoch[0] ? gp_bank1_reg[32*rslot+:32] : gp_bank0_reg[32*rslot+:32];
      end else begin
        read_error = 1'b1;
      end
    end else if (ar_addr_reg[11:9] == 3'b001) begin
      if (rcounter < COUNTER_SLOTS) begin
        read_word = counter_reg[rcounter[5:0]];
      end else begin
        read_error = 1'b1;
      end
    end else if (r_stat_listed) begin
      read_word = r_stat_word;
    end else begin
      case (ar_addr_reg)
        `KD_A_ID: read_word = `KD_ID_VALUE;
        `KD_A_VERSION: read_word = `KD_VERSION_VALUE;
        `KD_A_CTRL: read_word = {31'd0, ctrl_enable_reg};
        `KD_A_BUILD: read_word = build_word;
        `KD_A_COMMIT: read_word = 32'd0;
        `KD_A_COMMIT_STAT:
        read_word = {16'd0, epoch, cfg_cause, 1'b0, cfg_error, cfg_busy, cfg_pending};
        `KD_A_CNT_CLEAR: read_word = 32'd0;
        `KD_A_IRQ_STATUS: read_word = {{(32 - `KD_IRQ_W) {1'b0}}, irq_status_reg};
        `KD_A_IRQ_ENABLE: read_word = {{(32 - `KD_IRQ_W) {1'b0}}, irq_enable_reg};
        `KD_A_LINK_CMD: read_word = {link_busy | link_cmd_waiting, 21'd0, link_cmd_reg};
        `KD_A_LINK_DATA0: read_word = link_data_reg[0];
        `KD_A_LINK_DATA1: read_word = link_data_reg[1];
        `KD_A_LINK_DATA2: read_word = link_data_reg[2];
        `KD_A_LINK_DATA3: read_word = link_data_reg[3];
        `KD_A_LINK_STATUS: read_word = link_status;
        `KD_A_LINK_DYN: read_word = link_dyn;
        `KD_A_ONU_CMD: read_word = {onu_busy | onu_cmd_waiting, 21'd0, onu_cmd_reg};
        `KD_A_ONU_DATA0: read_word = onu_data_reg[0];
        `KD_A_ONU_DATA1: read_word = onu_data_reg[1];
        `KD_A_ONU_DATA2: read_word = onu_data_reg[2];
        `KD_A_ONU_UNBLOCK: read_word = 32'd0;
        `KD_A_ONU_BLOCKED0: read_word = blocked_words[31:0];
        `KD_A_ONU_BLOCKED0 + 12'h004: read_word = blocked_words[63:32];
        `KD_A_ONU_BLOCKED0 + 12'h008: read_word = blocked_words[95:64];
        `KD_A_ONU_BLOCKED0 + 12'h00c: read_word = blocked_words[127:96];
        `KD_A_REGF_STATUS: read_word = {{(32 - REGF_COUNT_W) {1'b0}}, regf_count};
        `KD_A_REGF_DATA0: read_word = regf_head[31:0];
        `KD_A_REGF_DATA1: read_word = regf_head[63:32];
        `KD_A_REGF_DATA2: read_word = regf_head[95:64];
        `KD_A_EVT_STATUS: read_word = {{(32 - EVT_COUNT_W) {1'b0}}, evt_count};
        `KD_A_EVT_DATA: read_word = evt_head;
        default: read_error = 1'b1;
      endcase
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      read_pend_reg <= 1'b0;
      ar_addr_reg   <= {`KD_AXIL_AW{1'b0}};
      rvalid_reg    <= 1'b0;
      rdata_reg     <= {`KD_AXIL_DW{1'b0}};
      rresp_reg     <= RESP_OKAY;
    end else begin
      if (s_axil_arvalid && s_axil_arready) begin
        read_pend_reg <= 1'b1;
        ar_addr_reg   <= s_axil_araddr;
      end else if (read_pend_reg) begin
        read_pend_reg <= 1'b0;
      end

      if (read_pend_reg) begin
        rvalid_reg <= 1'b1;
        rdata_reg  <= read_error ? 32'd0 : read_word;
        rresp_reg  <= read_error ? RESP_SLVERR : RESP_OKAY;
      end else if (s_axil_rready) begin
        rvalid_reg <= 1'b0;
      end
    end
  end

endmodule
