// Bound checker of the statistics unit: snapshots against a model of the per-link counters.
`include "kd_defs.vh"

module kd_stat_chk #(
    parameter NLINK = `KD_NLINK
) (
    input logic clk,
    input logic rst_n,
    input logic cnt_clear,

    input logic                pr_valid,
    input logic [`KD_PR_W-1:0] pr_data,
    input logic                us_valid,
    input logic [`KD_US_W-1:0] us_data,

    input logic                  snap_valid,
    input logic [`KD_LINK_W-1:0] snap_link,
    input logic                  snap_clear,
    input logic                  grant_done,
    input logic                  use_done,
    input logic                  snap_done,
    input logic [`KD_STAT_W-1:0] snap_data,

    input logic [`KD_TIME_W-1:0] cycle_last,
    input logic [`KD_TIME_W-1:0] cycle_min,
    input logic [`KD_TIME_W-1:0] cycle_max,
    input logic                  delta_valid
);

  localparam CW = `KD_STAT_CNT_W;
  localparam [CW-1:0] CNT_MAX = {CW{1'b1}};

  // CLOCKS SINCE RESET
  // A check that looks back waits until its history lies after reset.
  int unsigned since_reset;

  always_ff @(posedge clk) begin
    if (!rst_n) since_reset <= 0;
    else if (since_reset < 3) since_reset <= since_reset + 1;
  end

  // verilog_format: off
  // SNAPSHOT HANDSHAKE
  // Both banks answer three clocks after the command, which keeps BUSY at four clocks.
  a_banks_together :
  assert property (@(posedge clk) disable iff (!rst_n) grant_done == use_done);

  a_snap_answered :
  assert property (@(posedge clk) disable iff (!rst_n)
      since_reset >= 3 && snap_done |-> $past(snap_valid, 3));

  a_snap_time :
  assert property (@(posedge clk) disable iff (!rst_n) snap_valid |-> ##3 snap_done);

  a_snap_or_clear :
  assert property (@(posedge clk) disable iff (!rst_n) !(snap_valid && cnt_clear));

  // CYCLE FIGURES
  a_cycle_order :
  assert property (@(posedge clk) disable iff (!rst_n || cnt_clear)
      since_reset >= 1 && $past(delta_valid) |-> cycle_min <= cycle_last && cycle_last <= cycle_max);
  // verilog_format: on

  // COUNTER MODEL
  // Updates of a clock are applied first, then a snapshot or a clear of the same clock, which
  // is the order of the specification.
  logic [CW-1:0] granted[NLINK];
  logic [CW-1:0] used[NLINK];
  logic [CW-1:0] wasted[NLINK];
  logic [`KD_STAT_W-1:0] expected[$];

  function automatic logic [CW-1:0] add(logic [CW-1:0] total, logic [`KD_Q_W-1:0] amount);
    logic [CW:0] sum = {1'b0, total} + (CW + 1)'(amount);
    return sum[CW] ? CNT_MAX : sum[CW-1:0];
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int l = 0; l < NLINK; l++) begin
        granted[l] = '0;
        used[l] = '0;
        wasted[l] = '0;
      end
      expected.delete();
    end else begin
      if (snap_done) begin
        if (expected.size() == 0) begin
          $error("kd_stat_chk: snapshot that was not asked for");
        end else begin
          logic [`KD_STAT_W-1:0] want;
          want = expected.pop_front();
          if (snap_data !== want) $error("kd_stat_chk: snapshot %h, model %h", snap_data, want);
        end
      end
      if (pr_valid) begin
        automatic int l = int'(pr_data[`KD_PR_LINK]);
        if (l < NLINK) granted[l] = add(granted[l], pr_data[`KD_PR_GRANT]);
      end
      if (us_valid) begin
        automatic int l = int'(us_data[`KD_US_LINK]);
        if (l < NLINK) begin
          used[l]   = add(used[l], us_data[`KD_US_USED]);
          wasted[l] = add(wasted[l], us_data[`KD_US_WASTED]);
        end
      end
      if (snap_valid) begin
        automatic int l = int'(snap_link) % NLINK;
        expected.push_back({wasted[l], used[l], granted[l]});
        if (snap_clear) begin
          granted[l] = '0;
          used[l] = '0;
          wasted[l] = '0;
        end
      end
      if (cnt_clear) begin
        for (int l = 0; l < NLINK; l++) begin
          granted[l] = '0;
          used[l] = '0;
          wasted[l] = '0;
        end
      end
    end
  end

endmodule

bind kd_stat kd_stat_chk #(
    .NLINK(NLINK)
) u_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .cnt_clear  (cnt_clear),
    .pr_valid   (pr_valid),
    .pr_data    (pr_data),
    .us_valid   (us_valid),
    .us_data    (us_data),
    .snap_valid (snap_valid),
    .snap_link  (snap_link),
    .snap_clear (snap_clear),
    .grant_done (grant_done),
    .use_done   (use_done),
    .snap_done  (snap_done),
    .snap_data  (snap_data),
    .cycle_last (cycle_last),
    .cycle_min  (cycle_min),
    .cycle_max  (cycle_max),
    .delta_valid(delta_valid_reg)
);
