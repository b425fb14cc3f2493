// Reset of the synthesized polling build from an unknown state, for Icarus with the cell models.
`timescale 1ns / 1ps
`include "kd_defs.vh"

module kd_gls_reset_tb;
  localparam RESET_CLOCKS = 8;
  localparam WATCH_CLOCKS = 200;

  reg clk;
  reg rst_n;
  integer cycle;
  integer errors;

  // IDLE INPUTS
  reg                    mpcp_tick;
  reg                    mpcp_load;
  reg [`KD_TIME_W-1:0]   mpcp_load_time;
  reg                    s_axil_awvalid;
  reg [`KD_AXIL_AW-1:0]  s_axil_awaddr;
  reg [2:0]              s_axil_awprot;
  reg                    s_axil_wvalid;
  reg [`KD_AXIL_DW-1:0]  s_axil_wdata;
  reg [3:0]              s_axil_wstrb;
  reg                    s_axil_bready;
  reg                    s_axil_arvalid;
  reg [`KD_AXIL_AW-1:0]  s_axil_araddr;
  reg [2:0]              s_axil_arprot;
  reg                    s_axil_rready;
  reg                    s_rpt_tvalid;
  reg [`KD_REC_W-1:0]    s_rpt_tdata;
  reg                    s_burst_tvalid;
  reg [`KD_REC_W-1:0]    s_burst_tdata;
  reg                    m_gate_tready;

  // OUTPUTS
  wire                   s_axil_awready;
  wire                   s_axil_wready;
  wire                   s_axil_bvalid;
  wire [1:0]             s_axil_bresp;
  wire                   s_axil_arready;
  wire                   s_axil_rvalid;
  wire [`KD_AXIL_DW-1:0] s_axil_rdata;
  wire [1:0]             s_axil_rresp;
  wire                   s_rpt_tready;
  wire                   s_burst_tready;
  wire                   m_gate_tvalid;
  wire [`KD_REC_W-1:0]   m_gate_tdata;
  wire                   irq;

  kd_top_poll u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .mpcp_tick      (mpcp_tick),
      .mpcp_load      (mpcp_load),
      .mpcp_load_time (mpcp_load_time),
      .s_axil_awvalid (s_axil_awvalid),
      .s_axil_awready (s_axil_awready),
      .s_axil_awaddr  (s_axil_awaddr),
      .s_axil_awprot  (s_axil_awprot),
      .s_axil_wvalid  (s_axil_wvalid),
      .s_axil_wready  (s_axil_wready),
      .s_axil_wdata   (s_axil_wdata),
      .s_axil_wstrb   (s_axil_wstrb),
      .s_axil_bvalid  (s_axil_bvalid),
      .s_axil_bready  (s_axil_bready),
      .s_axil_bresp   (s_axil_bresp),
      .s_axil_arvalid (s_axil_arvalid),
      .s_axil_arready (s_axil_arready),
      .s_axil_araddr  (s_axil_araddr),
      .s_axil_arprot  (s_axil_arprot),
      .s_axil_rvalid  (s_axil_rvalid),
      .s_axil_rready  (s_axil_rready),
      .s_axil_rdata   (s_axil_rdata),
      .s_axil_rresp   (s_axil_rresp),
      .s_rpt_tvalid   (s_rpt_tvalid),
      .s_rpt_tready   (s_rpt_tready),
      .s_rpt_tdata    (s_rpt_tdata),
      .s_burst_tvalid (s_burst_tvalid),
      .s_burst_tready (s_burst_tready),
      .s_burst_tdata  (s_burst_tdata),
      .m_gate_tvalid  (m_gate_tvalid),
      .m_gate_tready  (m_gate_tready),
      .m_gate_tdata   (m_gate_tdata),
      .irq            (irq)
  );

  wire [8:0] control = {
    s_axil_awready,
    s_axil_wready,
    s_axil_bvalid,
    s_axil_arready,
    s_axil_rvalid,
    s_rpt_tready,
    s_burst_tready,
    m_gate_tvalid,
    irq
  };

  initial begin
    clk = 0;
    #10;
    forever #1.5 clk = ~clk;
  end

  // STIMULUS
  // Every flop and RAM starts unknown. The inputs idle with the MPCP tick running, and the
  // ready inputs are high so that no output is held by back pressure.
  initial begin
    rst_n          = 0;
    mpcp_tick      = 0;
    mpcp_load      = 0;
    mpcp_load_time = 0;
    s_axil_awvalid = 0;
    s_axil_awaddr  = 0;
    s_axil_awprot  = 0;
    s_axil_wvalid  = 0;
    s_axil_wdata   = 0;
    s_axil_wstrb   = 0;
    s_axil_bready  = 1;
    s_axil_arvalid = 0;
    s_axil_araddr  = 0;
    s_axil_arprot  = 0;
    s_axil_rready  = 1;
    s_rpt_tvalid   = 0;
    s_rpt_tdata    = 0;
    s_burst_tvalid = 0;
    s_burst_tdata  = 0;
    m_gate_tready  = 1;
    cycle          = 0;
    errors         = 0;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    mpcp_tick <= (cycle % 5 == 0);
    if (cycle == RESET_CLOCKS) rst_n <= 1;
  end

  // CHECKS
  // From the first clock after reset every control output must be known, and none may offer
  // or take a transfer in that clock.
  always @(negedge clk) begin
    if (rst_n === 1'b1) begin
      if (^control === 1'bx) begin
        errors = errors + 1;
        if (errors <= 10)
          $display("clock %0d: unknown control output (awready wready bvalid arready rvalid s_rpt s_burst m_gate irq) %b",
                   cycle, control);
      end
      if (cycle == RESET_CLOCKS + 1 && control !== 9'b0) begin
        errors = errors + 1;
        $display("clock %0d: control output active in the first clock after reset %b", cycle, control);
      end
    end
    if (cycle == RESET_CLOCKS + WATCH_CLOCKS) begin
      if (errors == 0) $display("TEST PASSED gls_reset");
      else $display("TEST FAILED gls_reset: %0d errors", errors);
      $finish;
    end
  end
endmodule
