// Link context store: link state and token flops, table bank pointers and the four context RAMs.
`include "kd_defs.vh"

module kd_ctx #(
    parameter NLINK = `KD_NLINK,
    parameter NONU  = `KD_NONU
) (
    input wire clk,
    input wire rst_n,

    // COMMIT
    input wire [`KD_EPOCH_W-1:0] epoch,
    input wire                   old_inflight,
    input wire                   commit_swap,

    // STATE VECTORS
    output wire [    NLINK*`KD_ST_W-1:0] st_vec,
    output wire [             NLINK-1:0] active_vec,
    output wire [             NLINK-1:0] await_vec,
    output wire [             NLINK-1:0] busy_vec,
    output wire [NLINK*`KD_SERIAL_W-1:0] serial_vec,
    output wire [              NONU-1:0] blocked_vec,
    output wire [             NLINK-1:0] lc_dirty_vec,
    output wire [             NLINK-1:0] lc_bank_vec,
    output wire [             NLINK-1:0] en_shadow_vec,
    output wire [   NLINK*`KD_ONU_W-1:0] onu_vec,

    // MAIN PATH READS AND WRITES
    input  wire                  rd_lc_valid,
    input  wire [`KD_LINK_W-1:0] rd_lc_link,
    input  wire                  rd_lc_old,
    output wire [  `KD_LC_W-1:0] rd_lc_data,
    input  wire                  rd_op_valid,
    input  wire [ `KD_ONU_W-1:0] rd_op_onu,
    input  wire                  rd_op_old,
    output wire [  `KD_OP_W-1:0] rd_op_data,
    input  wire                  rd_ld_valid,
    input  wire [`KD_LINK_W-1:0] rd_ld_link,
    output wire [  `KD_LD_W-1:0] rd_ld_data,
    input  wire                  wr_ld_valid,
    input  wire [`KD_LINK_W-1:0] wr_ld_link,
    input  wire [  `KD_LD_W-1:0] wr_ld_data,
    input  wire                  rd_lw_valid,
    input  wire [`KD_LINK_W-1:0] rd_lw_link,
    output wire [  `KD_LW_W-1:0] rd_lw_data,

    // AUX DYNAMIC WRITES AND THE INTAKE
    input  wire                  ld_quiet,
    output wire                  ld_aux_wait,
    output wire                  ld_aux_valid,
    output wire [`KD_LINK_W-1:0] ld_aux_link,
    output wire [  `KD_LD_W-1:0] ld_aux_data,

    // TOKENS
    input wire                  tk_accept_valid,
    input wire [`KD_LINK_W-1:0] tk_accept_link,
    input wire                  tk_accept_drain,
    input wire                  pw_valid,
    // Only the type, link, serial and window times of a placed window are read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [  `KD_PW_W-1:0] pw_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire                  tl_restart,

    // STATE WRITES
    input  wire                  rpt_st_valid,
    input  wire [`KD_LINK_W-1:0] rpt_st_link,
    input  wire [  `KD_ST_W-1:0] rpt_st_from,
    input  wire [  `KD_ST_W-1:0] rpt_st_to,
    input  wire                  bmn_st_valid,
    input  wire [`KD_LINK_W-1:0] bmn_st_link,
    input  wire [  `KD_ST_W-1:0] bmn_st_from,
    input  wire [  `KD_ST_W-1:0] bmn_st_to,
    output wire                  bmn_st_taken,
    input  wire                  dsc_st_valid,
    input  wire [`KD_LINK_W-1:0] dsc_st_link,
    input  wire [  `KD_ST_W-1:0] dsc_st_from,
    input  wire [  `KD_ST_W-1:0] dsc_st_to,
    input  wire                  cfg_st_valid,
    input  wire [`KD_LINK_W-1:0] cfg_st_link,
    input  wire [  `KD_ST_W-1:0] cfg_st_from,
    input  wire [  `KD_ST_W-1:0] cfg_st_to,
    input  wire                  unblock_valid,
    input  wire [ `KD_ONU_W-1:0] unblock_onu,
    input  wire                  block_valid,
    input  wire [ `KD_ONU_W-1:0] block_onu,

    // AUX, REGISTER FILE
    input  wire                  reg_aux_valid,
    output wire                  reg_aux_ready,
    input  wire [ `KD_TGT_W-1:0] reg_aux_tgt,
    input  wire                  reg_aux_write,
    input  wire                  reg_aux_active,
    input  wire [`KD_LINK_W-1:0] reg_aux_index,
    input  wire [`KD_AUX_DW-1:0] reg_aux_wdata,
    output wire                  reg_aux_rvalid,
    output wire [`KD_AUX_DW-1:0] reg_aux_rdata,

    // AUX, CONFIGURATION
    input  wire                  cfg_aux_valid,
    output wire                  cfg_aux_ready,
    input  wire [ `KD_TGT_W-1:0] cfg_aux_tgt,
    input  wire                  cfg_aux_write,
    input  wire                  cfg_aux_active,
    input  wire [`KD_LINK_W-1:0] cfg_aux_index,
    input  wire [`KD_AUX_DW-1:0] cfg_aux_wdata,
    output wire                  cfg_aux_rvalid,
    output wire [`KD_AUX_DW-1:0] cfg_aux_rdata,

    // AUX, DISCOVERY
    input  wire                  dsc_aux_valid,
    output wire                  dsc_aux_ready,
    input  wire [ `KD_TGT_W-1:0] dsc_aux_tgt,
    input  wire                  dsc_aux_write,
    input  wire                  dsc_aux_active,
    input  wire [`KD_LINK_W-1:0] dsc_aux_index,
    input  wire [`KD_AUX_DW-1:0] dsc_aux_wdata,
    output wire                  dsc_aux_rvalid,
    output wire [`KD_AUX_DW-1:0] dsc_aux_rdata
);

  localparam LINK_AW = $clog2(NLINK);
  localparam ONU_AW = $clog2(NONU);
  localparam NCLIENT = 3;
  localparam CL_W = 2;

  // Bank selection follows the readers' old flags, not the epoch.
  wire [    `KD_EPOCH_W-1:0] epoch_unused = epoch;

  // AUX SLOT
  reg                        run_reg;
  reg                        slot_valid_reg;
  reg  [           CL_W-1:0] slot_client_reg;
  reg  [      `KD_TGT_W-1:0] slot_tgt_reg;
  reg                        slot_write_reg;
  reg                        slot_active_reg;
  reg  [     `KD_LINK_W-1:0] slot_index_reg;
  reg  [     `KD_AUX_DW-1:0] slot_wdata_reg;
  reg  [           CL_W-1:0] rr_last_reg;

  wire [        LINK_AW-1:0] slot_link = slot_index_reg[LINK_AW-1:0];
  wire [         ONU_AW-1:0] slot_onu = slot_index_reg[ONU_AW-1:0];
  wire                       slot_lc = slot_valid_reg && slot_tgt_reg == `KD_TGT_LINKCFG;
  wire                       slot_op = slot_valid_reg && slot_tgt_reg == `KD_TGT_ONU;
  wire                       slot_ld = slot_valid_reg && slot_tgt_reg == `KD_TGT_DYN;
  wire                       slot_lw = slot_valid_reg && slot_tgt_reg == `KD_TGT_WIN;
  wire                       aux_go;

  // Written ONU's blocked bit, with a block or unblock in the same clock applied
  wire [      `KD_ONU_W-1:0] slot_wr_onu = slot_wdata_reg[`KD_LC_ONU];
  wire                       slot_wr_onu_blocked;

  wire                       aux_lc_write = aux_go && slot_lc && slot_write_reg;
  wire                       aux_op_write = aux_go && slot_op && slot_write_reg;

  // PER-LINK VECTORS
  wire [          NLINK-1:0] lc_bank_w;
  wire [          NLINK-1:0] lc_dirty_w;
  wire [          NLINK-1:0] lc_flip_w;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NLINK*`KD_ONU_W-1:0] lc_onu0_w;  // read by the checker only
  wire [NLINK*`KD_ONU_W-1:0] lc_onu1_w;  // read by the checker only
  wire [          NLINK-1:0] lc_blk0_w;  // read by the checker only
  wire [          NLINK-1:0] lc_blk1_w;  // read by the checker only
  /* verilator lint_on UNUSEDSIGNAL */
  wire [           NONU-1:0] op_bank_w;
  wire [           NONU-1:0] op_dirty_w;
  wire [           NONU-1:0] op_flip_w;
  wire [           NONU-1:0] blocked_w;
  wire [          NLINK-1:0] bmn_taken_w;

  wire                       place_valid = pw_valid && pw_data[`KD_PW_TYPE] == `KD_GT_GATE;
  wire [     `KD_LINK_W-1:0] place_link = pw_data[`KD_PW_LINK];

  // LINK FLOPS
  genvar l;
  generate
    for (l = 0; l < NLINK; l = l + 1) begin : g_link
      localparam [`KD_LINK_W-1:0] LINK_ID = l;

      reg [`KD_ST_W-1:0] state_reg;
      reg [`KD_ST_W-1:0] state_next;
      reg active_reg;
      reg await_reg;
      reg busy_reg;
      reg [`KD_SERIAL_W-1:0] serial_reg;
      reg bank_reg;
      reg dirty_reg;
      reg flip_reg;
      reg en0_reg;
      reg en1_reg;
      reg [`KD_ONU_W-1:0] onu0_reg;
      reg [`KD_ONU_W-1:0] onu1_reg;
      reg blk0_reg;  // blocked bit of the bank 0 ONU
      reg blk1_reg;  // blocked bit of the bank 1 ONU
      reg blk0_next;
      reg blk1_next;

      // Commit transitions
      wire bank_next = bank_reg ^ (commit_swap & dirty_reg);
      wire en_next = bank_next ? en1_reg : en0_reg;
      wire to_ranging = commit_swap && state_reg == `KD_ST_FREE && en_next;
      wire to_draining = commit_swap && state_reg != `KD_ST_FREE &&
                         state_reg != `KD_ST_DRAINING && !en_next;

      // Named transitions
      wire rpt_hit = rpt_st_valid && rpt_st_link == LINK_ID && rpt_st_from == state_reg;
      wire bmn_hit = bmn_st_valid && bmn_st_link == LINK_ID && bmn_st_from == state_reg;
      wire dsc_hit = dsc_st_valid && dsc_st_link == LINK_ID && dsc_st_from == state_reg;
      wire cfg_hit = cfg_st_valid && cfg_st_link == LINK_ID && cfg_st_from == state_reg;

      wire place_hit = place_valid && place_link == LINK_ID;
      wire accept_hit = tk_accept_valid && tk_accept_link == LINK_ID;
      wire lc_write_hit = aux_lc_write && slot_index_reg == LINK_ID;
      wire unblock0 = unblock_valid && unblock_onu == onu0_reg;
      wire unblock1 = unblock_valid && unblock_onu == onu1_reg;
      wire block0 = block_valid && block_onu == onu0_reg;
      wire block1 = block_valid && block_onu == onu1_reg;

      // One state change per link and clock, the first that applies in priority order
      always @(*) begin
        state_next = state_reg;
        if (to_ranging) begin
          state_next = `KD_ST_RANGING;
        end else if (to_draining) begin
          state_next = `KD_ST_DRAINING;
        end else if (rpt_hit) begin
          state_next = rpt_st_to;
        end else if (bmn_hit) begin
          state_next = bmn_st_to;
        end else if (dsc_hit) begin
          state_next = dsc_st_to;
        end else if (cfg_hit) begin
          state_next = cfg_st_to;
        end
      end

      always @(*) begin
        blk0_next = (blk0_reg && !unblock0) || block0;
        blk1_next = (blk1_reg && !unblock1) || block1;
        if (lc_write_hit && !bank_reg) begin
          blk1_next = slot_wr_onu_blocked;
        end
        if (lc_write_hit && bank_reg) begin
          blk0_next = slot_wr_onu_blocked;
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          state_reg  <= `KD_ST_FREE;
          active_reg <= 1'b0;
          await_reg  <= 1'b0;
          busy_reg   <= 1'b0;
          serial_reg <= {`KD_SERIAL_W{1'b0}};
          bank_reg   <= 1'b0;
          dirty_reg  <= 1'b0;
          flip_reg   <= 1'b0;
          en0_reg    <= 1'b0;
          en1_reg    <= 1'b0;
          onu0_reg   <= {`KD_ONU_W{1'b0}};
          onu1_reg   <= {`KD_ONU_W{1'b0}};
          blk0_reg   <= 1'b0;
          blk1_reg   <= 1'b0;
        end else begin
          state_reg  <= state_next;
          active_reg <= state_next == `KD_ST_ACTIVE && !(bank_next ? blk1_next : blk0_next);
          blk0_reg   <= blk0_next;
          blk1_reg   <= blk1_next;

          // Token
          // A time load clears every await, including one set by a placement in the same clock.
          // The link then waits for the START re-poll that every time load raises.
          await_reg  <= !tl_restart && (place_hit || (await_reg && !accept_hit));
          busy_reg   <= (accept_hit && !tk_accept_drain) || (busy_reg && !place_hit);
          if (place_hit) begin
            serial_reg <= pw_data[`KD_PW_SERIAL];
          end

          // Table bank pointers
          if (commit_swap) begin
            bank_reg  <= bank_next;
            flip_reg  <= dirty_reg;
            dirty_reg <= 1'b0;
          end else if (lc_write_hit) begin
            dirty_reg <= 1'b1;
          end

          if (lc_write_hit && !bank_reg) begin
            en1_reg  <= slot_wdata_reg[`KD_LC_EN];
            onu1_reg <= slot_wr_onu;
          end
          if (lc_write_hit && bank_reg) begin
            en0_reg  <= slot_wdata_reg[`KD_LC_EN];
            onu0_reg <= slot_wr_onu;
          end
        end
      end

      assign st_vec[`KD_ST_W*l+:`KD_ST_W] = state_reg;
      assign active_vec[l] = active_reg;
      assign await_vec[l] = await_reg;
      assign busy_vec[l] = busy_reg;
      assign serial_vec[`KD_SERIAL_W*l+:`KD_SERIAL_W] = serial_reg;
      assign en_shadow_vec[l] = (bank_reg ^ dirty_reg) ? en1_reg : en0_reg;
      assign onu_vec[`KD_ONU_W*l+:`KD_ONU_W] = bank_reg ? onu1_reg : onu0_reg;
      assign bmn_taken_w[l] = bmn_hit && !to_ranging && !to_draining && !rpt_hit;
      assign lc_bank_w[l] = bank_reg;
      assign lc_dirty_w[l] = dirty_reg;
      assign lc_flip_w[l] = flip_reg;
      assign lc_onu0_w[`KD_ONU_W*l+:`KD_ONU_W] = onu0_reg;
      assign lc_onu1_w[`KD_ONU_W*l+:`KD_ONU_W] = onu1_reg;
      assign lc_blk0_w[l] = blk0_reg;
      assign lc_blk1_w[l] = blk1_reg;
    end
  endgenerate

  // ONU FLOPS
  genvar o;
  generate
    for (o = 0; o < NONU; o = o + 1) begin : g_onu
      localparam [`KD_ONU_W-1:0] ONU_ID = o;

      reg  blocked_reg;
      reg  bank_reg;
      reg  dirty_reg;
      reg  flip_reg;

      wire op_write_hit = aux_op_write && slot_onu == ONU_ID[ONU_AW-1:0];

      // A rogue block and an unblock of one ONU in the same clock leave the ONU blocked
      always @(posedge clk) begin
        if (!rst_n) begin
          blocked_reg <= 1'b0;
          bank_reg    <= 1'b0;
          dirty_reg   <= 1'b0;
          flip_reg    <= 1'b0;
        end else begin
          if (block_valid && block_onu == ONU_ID) begin
            blocked_reg <= 1'b1;
          end else if (unblock_valid && unblock_onu == ONU_ID) begin
            blocked_reg <= 1'b0;
          end

          if (commit_swap) begin
            bank_reg  <= bank_reg ^ dirty_reg;
            flip_reg  <= dirty_reg;
            dirty_reg <= 1'b0;
          end else if (op_write_hit) begin
            dirty_reg <= 1'b1;
          end
        end
      end

      assign blocked_w[o]  = blocked_reg;
      assign op_bank_w[o]  = bank_reg;
      assign op_dirty_w[o] = dirty_reg;
      assign op_flip_w[o]  = flip_reg;
    end
  endgenerate

  assign blocked_vec = blocked_w;
  assign bmn_st_taken = |bmn_taken_w;
  assign lc_dirty_vec = lc_dirty_w;
  assign lc_bank_vec = lc_bank_w;

  assign slot_wr_onu_blocked = (blocked_w[slot_wr_onu[ONU_AW-1:0]] &&
                                !(unblock_valid && unblock_onu == slot_wr_onu)) ||
                               (block_valid && block_onu == slot_wr_onu);

  // BANK SELECTION
  wire [LINK_AW-1:0] lc_rd_link = rd_lc_link[LINK_AW-1:0];
  wire [ONU_AW-1:0] op_rd_onu = rd_op_onu[ONU_AW-1:0];
  wire lc_main_bank = lc_bank_w[lc_rd_link] ^ (rd_lc_old & lc_flip_w[lc_rd_link]);
  wire op_main_bank = op_bank_w[op_rd_onu] ^ (rd_op_old & op_flip_w[op_rd_onu]);
  wire lc_main0 = rd_lc_valid && !lc_main_bank;
  wire lc_main1 = rd_lc_valid && lc_main_bank;
  wire op_main0 = rd_op_valid && !op_main_bank;
  wire op_main1 = rd_op_valid && op_main_bank;

  // Writes go to the inactive bank, shadow reads to the inactive bank of a dirty entry
  reg slot_lc_bank;
  reg slot_op_bank;

  always @(*) begin
    if (slot_write_reg) begin
      slot_lc_bank = !lc_bank_w[slot_link];
      slot_op_bank = !op_bank_w[slot_onu];
    end else if (slot_active_reg) begin
      slot_lc_bank = lc_bank_w[slot_link];
      slot_op_bank = op_bank_w[slot_onu];
    end else begin
      slot_lc_bank = lc_bank_w[slot_link] ^ lc_dirty_w[slot_link];
      slot_op_bank = op_bank_w[slot_onu] ^ op_dirty_w[slot_onu];
    end
  end

  // AUX ISSUE
  // A table write waits out old-epoch requests, which may still read its bank, and the commit
  // clock, so that its dirty bit and its RAM word land on the same side of the commit.
  // A dynamic write waits until every intake request that read the word before it sits in the
  // decision queue, where the intake replaces the word it read. The intake issues and decides
  // nothing while the write waits, so the wait ends within a few clocks.
  reg slot_ram_busy;

  always @(*) begin
    case (slot_tgt_reg)
      `KD_TGT_LINKCFG: slot_ram_busy = slot_lc_bank ? lc_main1 : lc_main0;
      `KD_TGT_ONU:     slot_ram_busy = slot_op_bank ? op_main1 : op_main0;
      `KD_TGT_DYN:     slot_ram_busy = rd_ld_valid || wr_ld_valid || (slot_write_reg && !ld_quiet);
      default:         slot_ram_busy = rd_lw_valid;
    endcase
  end

  wire slot_table_write = slot_write_reg &&
                          (slot_tgt_reg == `KD_TGT_LINKCFG || slot_tgt_reg == `KD_TGT_ONU);
  wire slot_hold = slot_table_write && (old_inflight || commit_swap);

  assign aux_go = slot_valid_reg && !slot_ram_busy && !slot_hold;

  wire aux_lc0 = aux_go && slot_lc && !slot_lc_bank;
  wire aux_lc1 = aux_go && slot_lc && slot_lc_bank;
  wire aux_op0 = aux_go && slot_op && !slot_op_bank;
  wire aux_op1 = aux_go && slot_op && slot_op_bank;
  wire aux_ld = aux_go && slot_ld;
  wire aux_lw = aux_go && slot_lw;

  // DYNAMIC WRITE NOTICE
  assign ld_aux_wait  = slot_ld && slot_write_reg;
  assign ld_aux_valid = aux_ld && slot_write_reg;
  assign ld_aux_link  = slot_index_reg;
  assign ld_aux_data  = slot_wdata_reg[`KD_LD_W-1:0];

  // LINK CONFIGURATION RAMS
  wire [`KD_LC_W-1:0] lc0_rdata;
  wire [`KD_LC_W-1:0] lc1_rdata;

  kd_ram_sp #(
      .DEPTH(NLINK),
      .WIDTH(`KD_LC_W)
  ) u_lc0 (
      .clk  (clk),
      .ce   (lc_main0 || aux_lc0),
      .we   (aux_lc0 && slot_write_reg),
      .addr (lc_main0 ? lc_rd_link : slot_link),
      .wdata(slot_wdata_reg[`KD_LC_W-1:0]),
      .rdata(lc0_rdata)
  );

  kd_ram_sp #(
      .DEPTH(NLINK),
      .WIDTH(`KD_LC_W)
  ) u_lc1 (
      .clk  (clk),
      .ce   (lc_main1 || aux_lc1),
      .we   (aux_lc1 && slot_write_reg),
      .addr (lc_main1 ? lc_rd_link : slot_link),
      .wdata(slot_wdata_reg[`KD_LC_W-1:0]),
      .rdata(lc1_rdata)
  );

  // ONU PARAMETER RAMS
  wire [`KD_OP_W-1:0] op0_rdata;
  wire [`KD_OP_W-1:0] op1_rdata;

  kd_ram_sp #(
      .DEPTH(NONU),
      .WIDTH(`KD_OP_W)
  ) u_op0 (
      .clk  (clk),
      .ce   (op_main0 || aux_op0),
      .we   (aux_op0 && slot_write_reg),
      .addr (op_main0 ? op_rd_onu : slot_onu),
      .wdata(slot_wdata_reg[`KD_OP_W-1:0]),
      .rdata(op0_rdata)
  );

  kd_ram_sp #(
      .DEPTH(NONU),
      .WIDTH(`KD_OP_W)
  ) u_op1 (
      .clk  (clk),
      .ce   (op_main1 || aux_op1),
      .we   (aux_op1 && slot_write_reg),
      .addr (op_main1 ? op_rd_onu : slot_onu),
      .wdata(slot_wdata_reg[`KD_OP_W-1:0]),
      .rdata(op1_rdata)
  );

  // LINK DYNAMIC RAM
  // A write and a read in one clock cannot share the port. The write is performed and the read
  // returns an undefined word, which the checker reports.
  wire [`KD_LD_W-1:0] ld_rdata;
  reg  [ LINK_AW-1:0] ld_addr;

  always @(*) begin
    if (wr_ld_valid) begin
      ld_addr = wr_ld_link[LINK_AW-1:0];
    end else if (rd_ld_valid) begin
      ld_addr = rd_ld_link[LINK_AW-1:0];
    end else begin
      ld_addr = slot_link;
    end
  end

  kd_ram_sp #(
      .DEPTH(NLINK),
      .WIDTH(`KD_LD_W)
  ) u_ld (
      .clk  (clk),
      .ce   (wr_ld_valid || rd_ld_valid || aux_ld),
      .we   (wr_ld_valid || (aux_ld && slot_write_reg)),
      .addr (ld_addr),
      .wdata(wr_ld_valid ? wr_ld_data : slot_wdata_reg[`KD_LD_W-1:0]),
      .rdata(ld_rdata)
  );

  // LINK WINDOW RAM
  wire [`KD_LW_W-1:0] lw_rdata;

  kd_ram_1r1w #(
      .DEPTH(NLINK),
      .WIDTH(`KD_LW_W)
  ) u_lw (
      .clk  (clk),
      .we   (place_valid),
      .waddr(place_link[LINK_AW-1:0]),
      .wdata({pw_data[`KD_PW_END], pw_data[`KD_PW_START]}),
      .re   (rd_lw_valid || aux_lw),
      .raddr(rd_lw_valid ? rd_lw_link[LINK_AW-1:0] : slot_link),
      .rdata(lw_rdata)
  );

  // MAIN READ RETURN
  reg                lc_rd_reg;
  reg                lc_rd_bank_reg;
  reg                op_rd_reg;
  reg                op_rd_bank_reg;
  reg                ld_rd_reg;
  reg                lw_rd_reg;
  reg [`KD_LC_W-1:0] rd_lc_data_reg;
  reg [`KD_OP_W-1:0] rd_op_data_reg;
  reg [`KD_LD_W-1:0] rd_ld_data_reg;
  reg [`KD_LW_W-1:0] rd_lw_data_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      lc_rd_reg <= 1'b0;
      op_rd_reg <= 1'b0;
      ld_rd_reg <= 1'b0;
      lw_rd_reg <= 1'b0;
    end else begin
      lc_rd_reg <= rd_lc_valid;
      op_rd_reg <= rd_op_valid;
      ld_rd_reg <= rd_ld_valid;
      lw_rd_reg <= rd_lw_valid;
    end
  end

  always @(posedge clk) begin
    lc_rd_bank_reg <= lc_main_bank;
    op_rd_bank_reg <= op_main_bank;
    if (lc_rd_reg) begin
      rd_lc_data_reg <= lc_rd_bank_reg ? lc1_rdata : lc0_rdata;
    end
    if (op_rd_reg) begin
      rd_op_data_reg <= op_rd_bank_reg ? op1_rdata : op0_rdata;
    end
    if (ld_rd_reg) begin
      rd_ld_data_reg <= ld_rdata;
    end
    if (lw_rd_reg) begin
      rd_lw_data_reg <= lw_rdata;
    end
  end

  assign rd_lc_data = rd_lc_data_reg;
  assign rd_op_data = rd_op_data_reg;
  assign rd_ld_data = rd_ld_data_reg;
  assign rd_lw_data = rd_lw_data_reg;

  // AUX ARBITER
  wire    [           NCLIENT-1:0] cl_valid = {dsc_aux_valid, cfg_aux_valid, reg_aux_valid};
  wire    [           NCLIENT-1:0] cl_write = {dsc_aux_write, cfg_aux_write, reg_aux_write};
  wire    [           NCLIENT-1:0] cl_active = {dsc_aux_active, cfg_aux_active, reg_aux_active};
  wire    [ NCLIENT*`KD_TGT_W-1:0] cl_tgt = {dsc_aux_tgt, cfg_aux_tgt, reg_aux_tgt};
  wire    [NCLIENT*`KD_LINK_W-1:0] cl_index = {dsc_aux_index, cfg_aux_index, reg_aux_index};
  wire    [NCLIENT*`KD_AUX_DW-1:0] cl_wdata = {dsc_aux_wdata, cfg_aux_wdata, reg_aux_wdata};

  reg     [           NCLIENT-1:0] cl_eligible;
  reg     [           NCLIENT-1:0] cl_grant;
  reg     [              CL_W-1:0] pick;
  reg                              pick_any;
  integer                          k;

  always @(*) begin
    for (k = 0; k < NCLIENT; k = k + 1) begin
      cl_eligible[k] = cl_valid[k] &&
                       !(cl_write[k] && old_inflight &&
                         (cl_tgt[k*`KD_TGT_W+:`KD_TGT_W] == `KD_TGT_LINKCFG ||
                          cl_tgt[k*`KD_TGT_W+:`KD_TGT_W] == `KD_TGT_ONU));
    end
  end

  // Round robin, starting after the last client served
  always @(*) begin
    pick = rr_last_reg;
    case (rr_last_reg)
      2'd0: begin
        if (cl_eligible[1]) pick = 2'd1;
        else if (cl_eligible[2]) pick = 2'd2;
        else pick = 2'd0;
      end
      2'd1: begin
        if (cl_eligible[2]) pick = 2'd2;
        else if (cl_eligible[0]) pick = 2'd0;
        else pick = 2'd1;
      end
      default: begin
        if (cl_eligible[0]) pick = 2'd0;
        else if (cl_eligible[1]) pick = 2'd1;
        else pick = 2'd2;
      end
    endcase
    pick_any = |cl_eligible;
  end

  always @(*) begin
    cl_grant = {NCLIENT{1'b0}};
    if (run_reg && !slot_valid_reg && pick_any) begin
      cl_grant[pick] = 1'b1;
    end
  end

  assign reg_aux_ready = cl_grant[0];
  assign cfg_aux_ready = cl_grant[1];
  assign dsc_aux_ready = cl_grant[2];

  always @(posedge clk) begin
    if (!rst_n) begin
      run_reg         <= 1'b0;
      slot_valid_reg  <= 1'b0;
      slot_client_reg <= {CL_W{1'b0}};
      slot_tgt_reg    <= `KD_TGT_LINKCFG;
      slot_write_reg  <= 1'b0;
      slot_active_reg <= 1'b0;
      slot_index_reg  <= {`KD_LINK_W{1'b0}};
      rr_last_reg     <= 2'd2;
    end else begin
      run_reg <= 1'b1;
      if (|cl_grant) begin
        slot_valid_reg  <= 1'b1;
        slot_client_reg <= pick;
        slot_tgt_reg    <= cl_tgt[pick*`KD_TGT_W+:`KD_TGT_W];
        slot_write_reg  <= cl_write[pick];
        slot_active_reg <= cl_active[pick];
        slot_index_reg  <= cl_index[pick*`KD_LINK_W+:`KD_LINK_W];
        rr_last_reg     <= pick;
      end else if (aux_go) begin
        slot_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (|cl_grant) begin
      slot_wdata_reg <= cl_wdata[pick*`KD_AUX_DW+:`KD_AUX_DW];
    end
  end

  // AUX RETURN
  reg                  resp_valid_reg;
  reg [      CL_W-1:0] resp_client_reg;
  reg [ `KD_TGT_W-1:0] resp_tgt_reg;
  reg                  resp_bank_reg;
  reg [   NCLIENT-1:0] aux_rvalid_reg;
  reg [`KD_AUX_DW-1:0] aux_rdata_reg;
  reg [`KD_AUX_DW-1:0] resp_rdata;

  always @(*) begin
    case (resp_tgt_reg)
      `KD_TGT_LINKCFG: resp_rdata = resp_bank_reg ? lc1_rdata : lc0_rdata;
      `KD_TGT_ONU:
      resp_rdata = {{(`KD_AUX_DW - `KD_OP_W) {1'b0}}, resp_bank_reg ? op1_rdata : op0_rdata};
      `KD_TGT_DYN: resp_rdata = {{(`KD_AUX_DW - `KD_LD_W) {1'b0}}, ld_rdata};
      default: resp_rdata = {{(`KD_AUX_DW - `KD_LW_W) {1'b0}}, lw_rdata};
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      resp_valid_reg  <= 1'b0;
      resp_client_reg <= {CL_W{1'b0}};
      resp_tgt_reg    <= `KD_TGT_LINKCFG;
      resp_bank_reg   <= 1'b0;
      aux_rvalid_reg  <= {NCLIENT{1'b0}};
    end else begin
      resp_valid_reg  <= aux_go;
      resp_client_reg <= slot_client_reg;
      resp_tgt_reg    <= slot_tgt_reg;
      resp_bank_reg   <= slot_tgt_reg == `KD_TGT_ONU ? slot_op_bank : slot_lc_bank;
      aux_rvalid_reg  <= {NCLIENT{1'b0}};
      if (resp_valid_reg) begin
        aux_rvalid_reg[resp_client_reg] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (resp_valid_reg) begin
      aux_rdata_reg <= resp_rdata;
    end
  end

  assign reg_aux_rvalid = aux_rvalid_reg[0];
  assign cfg_aux_rvalid = aux_rvalid_reg[1];
  assign dsc_aux_rvalid = aux_rvalid_reg[2];
  assign reg_aux_rdata  = aux_rdata_reg;
  assign cfg_aux_rdata  = aux_rdata_reg;
  assign dsc_aux_rdata  = aux_rdata_reg;

endmodule
