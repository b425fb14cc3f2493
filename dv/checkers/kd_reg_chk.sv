// Bound checker of the register file.
`include "kd_defs.vh"

module kd_reg_chk #(
    parameter NLINK = `KD_NLINK
) (
    input wire clk,
    input wire rst_n,

    // AXI4-LITE
    input wire                   s_axil_awvalid,
    input wire                   s_axil_awready,
    input wire [`KD_AXIL_AW-1:0] s_axil_awaddr,
    input wire                   s_axil_wvalid,
    input wire                   s_axil_wready,
    input wire [`KD_AXIL_DW-1:0] s_axil_wdata,
    input wire [            3:0] s_axil_wstrb,
    input wire                   s_axil_bvalid,
    input wire                   s_axil_bready,
    input wire [            1:0] s_axil_bresp,
    input wire                   s_axil_arvalid,
    input wire                   s_axil_arready,
    input wire [`KD_AXIL_AW-1:0] s_axil_araddr,
    input wire                   s_axil_rvalid,
    input wire                   s_axil_rready,
    input wire [`KD_AXIL_DW-1:0] s_axil_rdata,
    input wire [            1:0] s_axil_rresp,
    input wire                   irq,

    // CONTEXT ACCESS
    input wire                  aux_valid,
    input wire                  aux_ready,
    input wire [ `KD_TGT_W-1:0] aux_tgt,
    input wire                  aux_write,
    input wire                  aux_active,
    input wire [`KD_LINK_W-1:0] aux_index,
    input wire [`KD_AUX_DW-1:0] aux_wdata,

    // EVENTS AND INTERNAL STATE
    input wire [`KD_EV_NSRC-1:0] evt_valid,
    input wire [`KD_EV_NSRC-1:0] evt_ready,
    input wire                   write_held,
    input wire                   read_pend,
    input wire [  `KD_IRQ_W-1:0] irq_status,
    input wire [  `KD_IRQ_W-1:0] irq_enable,

    // LINK STATUS SNAPSHOT
    input wire                          link_load,
    input wire [        `KD_LINK_W-1:0] link_index,
    input wire [NLINK*`KD_SERIAL_W-1:0] serial_vec,
    input wire [      `KD_SERIAL_W-1:0] status_serial,

    // COUNTERS, FIFOS AND COMMITS
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [                      `KD_NCNT-1:0] counter_inc,  // drop counters only
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [ $clog2(`KD_EVT_DEPTH + 1) - 1 : 0] evt_count,
    input wire [$clog2(`KD_REGF_DEPTH + 1) - 1 : 0] regf_count,
    input wire                                      commit_sw,
    input wire                                      commit_swap,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [                   `KD_EPOCH_W-1:0] epoch,        // bank select only
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [                    `KD_MODE_W-1:0] shadow_mode,
    input wire [                    `KD_MODE_W-1:0] bank0_mode,
    input wire [                    `KD_MODE_W-1:0] bank1_mode
);

  // PORTS OPEN
  // High from the second edge with rst_n sampled high. A master may drop
  // valid when reset rises or falls, so handshake holds are checked only
  // where both clocks of the pair lie in this window.
  reg ports_open_reg;

  always @(posedge clk) begin
    ports_open_reg <= rst_n;
  end

  wire ports_open = rst_n & ports_open_reg;

  // verilog_format: off
  // CLOSED IN AND JUST AFTER RESET
  a_ready_closed :
  assert property (@(posedge clk)
      !ports_open |-> !s_axil_awready && !s_axil_wready && !s_axil_arready);

  a_reset_quiet :
  assert property (@(posedge clk) !ports_open |-> !s_axil_bvalid && !s_axil_rvalid && !irq);

  a_events_closed :
  assert property (@(posedge clk) !rst_n |=> (evt_ready == '0));

  // SLAVE RESPONSES HELD
  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(s_axil_bresp));

  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid && !s_axil_rready |=>
      s_axil_rvalid && $stable(s_axil_rdata) && $stable(s_axil_rresp));

  // MASTER REQUESTS HELD
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      ports_open && $past(ports_open && s_axil_awvalid && !s_axil_awready) |->
      s_axil_awvalid && $stable(s_axil_awaddr));

  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      ports_open && $past(ports_open && s_axil_wvalid && !s_axil_wready) |->
      s_axil_wvalid && $stable(s_axil_wdata) && $stable(s_axil_wstrb));

  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      ports_open && $past(ports_open && s_axil_arvalid && !s_axil_arready) |->
      s_axil_arvalid && $stable(s_axil_araddr));

  // ONE TRANSFER IN FLIGHT PER DIRECTION
  reg [1:0] writes_open;
  reg [1:0] reads_open;

  always @(posedge clk) begin
    if (!rst_n) begin
      writes_open <= 2'd0;
      reads_open  <= 2'd0;
    end else begin
      writes_open <= writes_open + (s_axil_awvalid && s_axil_awready) -
          (s_axil_bvalid && s_axil_bready);
      reads_open <= reads_open + (s_axil_arvalid && s_axil_arready) -
          (s_axil_rvalid && s_axil_rready);
    end
  end

  a_one_write :
  assert property (@(posedge clk) disable iff (!rst_n) writes_open <= 2'd1);

  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) reads_open <= 2'd1);

  a_read_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
      (s_axil_rvalid || read_pend) |-> !s_axil_arready);

  a_write_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
      (s_axil_bvalid || write_held) |-> !s_axil_awready && !s_axil_wready);

  // AUXILIARY REQUEST HELD
  a_aux_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      aux_valid && !aux_ready |=>
      aux_valid && $stable(aux_tgt) && $stable(aux_write) && $stable(aux_active) &&
      $stable(aux_index) && $stable(aux_wdata));

  // EVENT PICK
  a_evt_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(evt_ready));

  a_evt_ready_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (evt_ready & ~evt_valid) == '0);

  // INTERRUPT LINE
  a_irq :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) |-> irq == $past(|(irq_status & irq_enable)));

  // LINK STATUS
  wire [`KD_SERIAL_W-1:0] link_serial = serial_vec[link_index*`KD_SERIAL_W+:`KD_SERIAL_W];

  a_status_serial :
  assert property (@(posedge clk) disable iff (!rst_n)
      link_load |=> status_serial == $past(link_serial));
  // verilog_format: on

  // COVER DROP COUNTERS
  c_drop_malf :
  cover property (@(posedge clk) disable iff (!rst_n) counter_inc[`KD_C_DROP_MALF]);
  c_drop_disable :
  cover property (@(posedge clk) disable iff (!rst_n) counter_inc[`KD_C_DROP_DISABLE]);
  c_drop_state :
  cover property (@(posedge clk) disable iff (!rst_n) counter_inc[`KD_C_DROP_STATE]);
  c_drop_token :
  cover property (@(posedge clk) disable iff (!rst_n) counter_inc[`KD_C_DROP_TOKEN]);
  c_drop_window :
  cover property (@(posedge clk) disable iff (!rst_n) counter_inc[`KD_C_DROP_WINDOW]);
  c_drop_llid :
  cover property (@(posedge clk) disable iff (!rst_n) counter_inc[`KD_C_DROP_LLID]);
  c_drop_stale :
  cover property (@(posedge clk) disable iff (!rst_n) counter_inc[`KD_C_DROP_STALE]);
  c_drop_drift :
  cover property (@(posedge clk) disable iff (!rst_n) counter_inc[`KD_C_DROP_DRIFT]);
  c_burst_drop :
  cover property (@(posedge clk) disable iff (!rst_n) counter_inc[`KD_C_BURST_DROP]);

  // COVER FIFOS FULL
  c_event_fifo_full :
  cover property (@(posedge clk) disable iff (!rst_n) evt_count == `KD_EVT_DEPTH);
  c_regf_full :
  cover property (@(posedge clk) disable iff (!rst_n) regf_count == `KD_REGF_DEPTH);

  // COVER COMMIT SIZE
  // Link entries written to the shadow table since the last commit count as changed.
  logic [NLINK-1:0] written;

  always_ff @(posedge clk) begin
    if (!rst_n || commit_sw) written <= '0;
    else if (aux_valid && aux_ready && aux_write && !aux_active && aux_tgt == `KD_TGT_LINKCFG)
      written[aux_index] <= 1'b1;
  end

  c_commit_none :
  cover property (@(posedge clk) disable iff (!rst_n) commit_sw && written == '0);
  c_commit_one :
  cover property (@(posedge clk) disable iff (!rst_n) commit_sw && $countones(written) == 1);
  c_commit_sixteen :
  cover property (@(posedge clk) disable iff (!rst_n) commit_sw && $countones(written) == 16);
  c_commit_all :
  cover property (@(posedge clk) disable iff (!rst_n) commit_sw && written == '1);
  // The swap clock still shows the old epoch, so its bank holds the old mode.
  wire [`KD_MODE_W-1:0] old_mode = epoch[0] ? bank1_mode : bank0_mode;

  c_mode_change :
  cover property (@(posedge clk) disable iff (!rst_n) commit_swap && shadow_mode != old_mode);

endmodule

bind kd_reg kd_reg_chk #(
    .NLINK(NLINK)
) u_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_awaddr (s_axil_awaddr),
    .s_axil_wvalid (s_axil_wvalid),
    .s_axil_wready (s_axil_wready),
    .s_axil_wdata  (s_axil_wdata),
    .s_axil_wstrb  (s_axil_wstrb),
    .s_axil_bvalid (s_axil_bvalid),
    .s_axil_bready (s_axil_bready),
    .s_axil_bresp  (s_axil_bresp),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_araddr (s_axil_araddr),
    .s_axil_rvalid (s_axil_rvalid),
    .s_axil_rready (s_axil_rready),
    .s_axil_rdata  (s_axil_rdata),
    .s_axil_rresp  (s_axil_rresp),
    .irq           (irq),
    .aux_valid     (aux_valid),
    .aux_ready     (aux_ready),
    .aux_tgt       (aux_tgt),
    .aux_write     (aux_write),
    .aux_active    (aux_active),
    .aux_index     (aux_index),
    .aux_wdata     (aux_wdata),
    .evt_valid     (evt_valid),
    .evt_ready     (evt_ready),
    .write_held    (write_held),
    .read_pend     (read_pend_reg),
    .irq_status    (irq_status_reg),
    .irq_enable    (irq_enable_reg),
    .link_load     (u_tbl.link_load),
    .link_index    (u_tbl.link_index_reg),
    .serial_vec    (serial_vec),
    .status_serial (link_status[15:8]),
    .counter_inc   (counter_inc),
    .evt_count     (evt_count),
    .regf_count    (regf_count),
    .commit_sw     (commit_sw),
    .commit_swap   (commit_swap),
    .epoch         (epoch),
    .shadow_mode   (`KD_GP(gp_shadow_reg, `KD_GP_MODE, `KD_MODE_W)),
    .bank0_mode    (`KD_GP(gp_bank0_reg, `KD_GP_MODE, `KD_MODE_W)),
    .bank1_mode    (`KD_GP(gp_bank1_reg, `KD_GP_MODE, `KD_MODE_W))
);
