// Statistics unit: per-link granted, used and wasted quanta, polling cycle time and utilization.
`include "kd_defs.vh"

module kd_stat #(
    parameter NLINK = `KD_NLINK
) (
    input wire                  clk,
    input wire                  rst_n,
    input wire [`KD_TIME_W-1:0] now,
    input wire                  ctrl_enable,
    input wire                  time_load,
    input wire                  cnt_clear,

    // PRESENTED GATES AND WINDOW USE
    input wire                pr_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`KD_PR_W-1:0] pr_data,   // serial not read
    /* verilator lint_on UNUSEDSIGNAL */
    input wire                us_valid,
    input wire [`KD_US_W-1:0] us_data,
    input wire                cyc_open,  // one clock after the opening decision

    // SNAPSHOT
    input  wire                  snap_valid,
    input  wire [`KD_LINK_W-1:0] snap_link,
    input  wire                  snap_clear,
    output wire                  snap_done,
    output wire [`KD_STAT_W-1:0] snap_data,

    // CYCLE TIME AND UTILIZATION
    input  wire [`KD_TIME_W-1:0] util_interval,
    input  wire                  util_write,
    output wire [`KD_TIME_W-1:0] cycle_last,
    output wire [`KD_TIME_W-1:0] cycle_min,
    output wire [`KD_TIME_W-1:0] cycle_max,
    output wire [ `KD_CNT_W-1:0] cycle_count,
    output wire [ `KD_CNT_W-1:0] util_granted,
    output wire [ `KD_CNT_W-1:0] util_used,
    output wire [ `KD_CNT_W-1:0] util_seq
);

  localparam TW = `KD_TIME_W;
  localparam CW = `KD_STAT_CNT_W;
  localparam QW = `KD_Q_W;

  // GRANTED COUNTERS
  wire grant_done;
  wire [CW-1:0] grant_done_data;

  kd_stat_bank #(
      .NLINK(NLINK),
      .NCNT (1)
  ) u_grant (
      .clk       (clk),
      .rst_n     (rst_n),
      .upd_valid (pr_valid),
      .upd_link  (pr_data[`KD_PR_LINK]),
      .upd_amount(pr_data[`KD_PR_GRANT]),
      .snap_valid(snap_valid),
      .snap_link (snap_link),
      .snap_clear(snap_clear),
      .clear_all (cnt_clear),
      .done_valid(grant_done),
      .done_data (grant_done_data)
  );

  // USED AND WASTED COUNTERS
  wire use_done;
  wire [2*CW-1:0] use_done_data;

  kd_stat_bank #(
      .NLINK(NLINK),
      .NCNT (2)
  ) u_use (
      .clk       (clk),
      .rst_n     (rst_n),
      .upd_valid (us_valid),
      .upd_link  (us_data[`KD_US_LINK]),
      .upd_amount({us_data[`KD_US_WASTED], us_data[`KD_US_USED]}),
      .snap_valid(snap_valid),
      .snap_link (snap_link),
      .snap_clear(snap_clear),
      .clear_all (cnt_clear),
      .done_valid(use_done),
      .done_data (use_done_data)
  );

  // SNAPSHOT RESULT
  // Both banks answer in the same clock, because their slots take the same time.
  reg snap_done_reg;
  reg [`KD_STAT_W-1:0] snap_data_reg;

  always @(posedge clk) begin
    if (!rst_n) snap_done_reg <= 1'b0;
    else snap_done_reg <= grant_done & use_done;
    snap_data_reg <= {use_done_data, grant_done_data};
  end

  assign snap_done = snap_done_reg;
  assign snap_data = snap_data_reg;

  // POLLING CYCLE TIME
  // cyc_open comes one clock after the intake's decision, so the opening time is the now of
  // the clock before. The time is differenced in one clock and compared in the next.
  reg [TW-1:0] now_prev_reg;
  reg enable_prev_reg;
  reg have_ref_reg;
  reg [TW-1:0] ref_time_reg;
  reg delta_valid_reg;
  reg [TW-1:0] delta_reg;
  reg [TW-1:0] cycle_last_reg;
  reg [TW-1:0] cycle_min_reg;
  reg [TW-1:0] cycle_max_reg;
  reg [`KD_CNT_W-1:0] cycle_count_reg;

  wire lose_ref = time_load | cnt_clear | (ctrl_enable & ~enable_prev_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      enable_prev_reg <= 1'b0;
      have_ref_reg    <= 1'b0;
      delta_valid_reg <= 1'b0;
    end else begin
      enable_prev_reg <= ctrl_enable;
      delta_valid_reg <= cyc_open & have_ref_reg & ~lose_ref;
      if (lose_ref) have_ref_reg <= 1'b0;
      else if (cyc_open) have_ref_reg <= 1'b1;
    end
    now_prev_reg <= now;
    if (cyc_open) ref_time_reg <= now_prev_reg;
    delta_reg <= now_prev_reg - ref_time_reg;
  end

  always @(posedge clk) begin
    if (!rst_n || cnt_clear) begin
      cycle_last_reg  <= {TW{1'b0}};
      cycle_min_reg   <= {TW{1'b1}};
      cycle_max_reg   <= {TW{1'b0}};
      cycle_count_reg <= {`KD_CNT_W{1'b0}};
    end else begin
      if (cyc_open) cycle_count_reg <= cycle_count_reg + 1'b1;
      if (delta_valid_reg) begin
        cycle_last_reg <= delta_reg;
        if (delta_reg < cycle_min_reg) cycle_min_reg <= delta_reg;
        if (delta_reg > cycle_max_reg) cycle_max_reg <= delta_reg;
      end
    end
  end

  assign cycle_last  = cycle_last_reg;
  assign cycle_min   = cycle_min_reg;
  assign cycle_max   = cycle_max_reg;
  assign cycle_count = cycle_count_reg;

  // UTILIZATION
  // Both sums follow the window-use records, so granted here is used plus wasted. The record is
  // registered before the sums, and the end compare and the start are delayed by the same clock,
  // so an amount still counts in the interval in which it reached this unit.
  reg use_valid_reg;
  reg [QW:0] use_granted_reg;
  reg [QW-1:0] use_used_reg;
  reg util_run_reg;
  reg [TW-1:0] util_end_reg;
  reg util_reached_reg;
  reg util_due_reg;
  reg util_restart_reg;
  reg [`KD_CNT_W-1:0] granted_sum_reg;
  reg [`KD_CNT_W-1:0] used_sum_reg;
  reg [`KD_CNT_W-1:0] util_granted_reg;
  reg [`KD_CNT_W-1:0] util_used_reg;
  reg [`KD_CNT_W-1:0] util_seq_reg;

  wire [TW-1:0] past_end = now - util_end_reg;
  wire util_close = util_run_reg & util_due_reg;
  wire util_start = (util_write & (util_interval != {TW{1'b0}})) | (util_run_reg & time_load);
  wire util_stop = util_write & (util_interval == {TW{1'b0}});
  wire util_empty = util_close | util_restart_reg;
  wire [QW:0] granted_in = use_valid_reg ? use_granted_reg : {(QW + 1) {1'b0}};
  wire [QW-1:0] used_in = use_valid_reg ? use_used_reg : {QW{1'b0}};
  wire [`KD_CNT_W-1:0] granted_base = util_empty ? {`KD_CNT_W{1'b0}} : granted_sum_reg;
  wire [`KD_CNT_W-1:0] used_base = util_empty ? {`KD_CNT_W{1'b0}} : used_sum_reg;
  wire [`KD_CNT_W:0] granted_total = {1'b0, granted_base} + {{(`KD_CNT_W - QW) {1'b0}}, granted_in};
  wire [`KD_CNT_W:0] used_total = {1'b0, used_base} + {{(`KD_CNT_W + 1 - QW) {1'b0}}, used_in};

  always @(posedge clk) begin
    if (!rst_n) use_valid_reg <= 1'b0;
    else use_valid_reg <= us_valid;
    use_granted_reg <= {1'b0, us_data[`KD_US_USED]} + {1'b0, us_data[`KD_US_WASTED]};
    use_used_reg <= us_data[`KD_US_USED];
  end

  // Only the close moves the end, two clocks after the end is seen, so the reached and close
  // clocks mask a second sighting of the same end.
  always @(posedge clk) begin
    if (!rst_n) begin
      util_run_reg     <= 1'b0;
      util_reached_reg <= 1'b0;
      util_due_reg     <= 1'b0;
      util_restart_reg <= 1'b0;
      util_granted_reg <= {`KD_CNT_W{1'b0}};
      util_used_reg    <= {`KD_CNT_W{1'b0}};
      util_seq_reg     <= {`KD_CNT_W{1'b0}};
    end else begin
      if (util_stop) util_run_reg <= 1'b0;
      else if (util_start) util_run_reg <= 1'b1;
      util_reached_reg <= util_run_reg & ~past_end[TW-1] & ~util_reached_reg & ~util_close &
          ~util_start;
      util_due_reg <= util_reached_reg & ~util_start;
      util_restart_reg <= util_start;
      if (util_close && !util_start) begin
        util_granted_reg <= granted_sum_reg;
        util_used_reg    <= used_sum_reg;
        util_seq_reg     <= util_seq_reg + 1'b1;
      end
    end
    if (util_start) util_end_reg <= now + util_interval;
    else if (util_close) util_end_reg <= util_end_reg + util_interval;
    granted_sum_reg <= granted_total[`KD_CNT_W] ? {`KD_CNT_W{1'b1}} : granted_total[`KD_CNT_W-1:0];
    used_sum_reg <= used_total[`KD_CNT_W] ? {`KD_CNT_W{1'b1}} : used_total[`KD_CNT_W-1:0];
  end

  assign util_granted = util_granted_reg;
  assign util_used    = util_used_reg;
  assign util_seq     = util_seq_reg;

endmodule
