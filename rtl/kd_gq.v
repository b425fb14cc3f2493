// GATE issue queue ordered by transmit deadline, with cancellation of late grants.
`include "kd_defs.vh"

module kd_gq #(
    parameter DEPTH   = 32,
    parameter NONU    = `KD_NONU,
    parameter COUNT_W = $clog2(DEPTH + 1)
) (
    input wire                  clk,
    input wire                  rst_n,
    input wire [`KD_TIME_W-1:0] now,
    input wire                  flush,
    input wire [      NONU-1:0] blocked_vec,

    // QUEUED GATES FROM THE TIMELINE
    input  wire                s_gq_valid,
    output wire                s_gq_ready,
    input  wire [`KD_QG_W-1:0] s_gq_data,

    // GATE RECORDS
    output wire                 m_gate_tvalid,
    input  wire                 m_gate_tready,
    output wire [`KD_REC_W-1:0] m_gate_tdata,

    // CANCELLED AND PRESENTED
    output wire                cx_valid,
    output wire [`KD_CX_W-1:0] cx_data,
    output wire                pr_valid,
    output wire [`KD_PR_W-1:0] pr_data,

    output wire                irq_deadline,
    output wire [`KD_NCNT-1:0] cnt_inc
);

  localparam TW = `KD_TIME_W;
  localparam QW = `KD_QG_W;
  localparam DL_LO = QW - TW;  // the deadline is the top field of a queued record
  localparam STALE = QW;  // entry bits above the queued record
  localparam TIE = QW + 1;  // deadline equal to that of the entry below
  localparam OWN_LO = QW + 2;
  localparam SW = QW + 2 + TW;

  // STORAGE
  // Each entry holds the queued record, a stale bit, a tie bit and the record's own
  // deadline. The record's SHOWN bit is set here too once a follower's leader is presented.
  reg [SW-1:0] entry_reg[0:DEPTH-1];  // contents are never reset
  reg [DEPTH-1:0] valid_reg;
  reg [COUNT_W-1:0] count_reg;
  reg run_reg;

  reg out_valid_reg;
  reg [`KD_REC_W-1:0] out_reg;
  reg cx_valid_reg;
  reg cx_late_reg;
  reg [`KD_CX_W-1:0] cx_reg;
  reg pr_valid_reg;
  reg [`KD_PR_W-1:0] pr_reg;
  reg sent_reg;

  // LEADERS
  reg lead_new_reg;  // a leader entered the output register in the previous clock
  reg [TW-1:0] lead_deadline_reg;
  reg [15:0] lead_margin_reg;  // transmit start less deadline of the newest leader taken
  reg [15:0] prior_margin_reg;  // the same of the leader taken before it
  reg [`KD_LINK_W-1:0] newest_link_reg;
  reg [`KD_SERIAL_W-1:0] newest_serial_reg;

  // HANDSHAKES
  // A flush keeps REGISTER and DEREGISTER records and marks every other entry stale.
  // A window record offered in a flush clock is taken and dropped, while a message
  // offered there is queued behind the kept ones.
  wire [`KD_GT_W-1:0] in_type = s_gq_data[`KD_QG_TYPE];
  wire in_message = (in_type == `KD_GT_REGISTER) | (in_type == `KD_GT_DEREGISTER);
  wire not_full = (count_reg != DEPTH[COUNT_W-1:0]);

  assign s_gq_ready = run_reg & (not_full | (flush & ~in_message));

  wire take = s_gq_valid & s_gq_ready;
  wire push = take & (~flush | in_message);
  wire out_fire = out_valid_reg & m_gate_tready;
  wire out_free = ~out_valid_reg | m_gate_tready;

  // HEAD DECISION
  // A stale head leaves silently and does not wait for the output register.
  wire [SW-1:0] head_entry = entry_reg[0];
  // The leader fields of a record are read by the checkers only.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [QW-1:0] head = head_entry[QW-1:0];
  /* verilator lint_on UNUSEDSIGNAL */
  wire head_stale = head_entry[STALE];
  wire [TW-1:0] head_own = head_entry[SW-1:OWN_LO];
  wire pop = valid_reg[0] & (out_free | head_stale) & ~flush;
  wire [`KD_GT_W-1:0] head_type = head[`KD_QG_TYPE];
  wire head_gate = (head_type == `KD_GT_GATE);
  wire head_message = (head_type == `KD_GT_REGISTER) | (head_type == `KD_GT_DEREGISTER) |
      (head_type == `KD_GT_DISC);  // never cancelled at its deadline

  // A follower queued with its leader's deadline is judged by its own deadline once
  // that leader has been presented, so the two are never split by a stall.
  wire head_after_lead = head_gate & head[`KD_QG_BUNDLE] & head[`KD_QG_SHOWN];
  wire [TW-1:0] head_slack = head[`KD_QG_DEADLINE] - now;
  wire [TW-1:0] own_slack = head_own - now;
  wire head_late = (head_after_lead ? own_slack[TW-1] : head_slack[TW-1]) & ~head_message;

  // A GATE of a blocked ONU is cancelled like a late one, without the deadline interrupt.
  wire [`KD_NONU-1:0] blocked_all = {{(`KD_NONU - NONU) {1'b0}}, blocked_vec};
  wire head_blocked = head_gate & blocked_all[head[`KD_QG_ONU]];
  wire cancel = pop & ~head_stale & (head_late | head_blocked);
  wire present = pop & ~head_stale & ~head_late & ~head_blocked;

  // Ranging windows carry the ranging unit's own serials, which can equal a GATE
  // serial of the same link, so only GATE records are reported as presented.
  wire present_gate = present & head_gate;
  wire present_leader = present_gate & ~head[`KD_QG_BUNDLE];
  wire cancel_newest = cancel & head_gate & ~head[`KD_QG_BUNDLE] &
      (head[`KD_QG_LINK] == newest_link_reg) & (head[`KD_QG_SERIAL] == newest_serial_reg);

  // OWN DEADLINE
  // A follower's own deadline is its transmit start less the margin of its leader,
  // which is the newest leader taken. A cancelled newest leader hands the margin back
  // to the one before it, because the timeline can then follow that one's bundle
  // again. Every other record keeps its queue deadline.
  wire [TW-1:0] in_start = s_gq_data[`KD_QG_START];
  wire in_follower = (in_type == `KD_GT_GATE) & s_gq_data[`KD_QG_BUNDLE];
  wire [TW-1:0] new_deadline = s_gq_data[`KD_QG_DEADLINE];
  wire [15:0] in_lead_margin = in_start[15:0] - new_deadline[15:0];
  wire [TW-1:0] in_own = in_follower ? in_start - {16'd0, lead_margin_reg} : new_deadline;

  // INSERTION
  // An entry is later than the new record when its deadline is strictly later, so
  // equal deadlines keep arrival order. Empty entries count as later, and in a flush
  // clock only empty entries do.
  reg [DEPTH:0] later;
  reg [DEPTH-1:0] level;  // same deadline as the new record
  integer i;

  always @(*) begin
    for (i = 0; i < DEPTH; i = i + 1) begin : later_scan
      reg [TW-1:0] diff;
      diff = entry_reg[i][`KD_QG_DEADLINE] - new_deadline;
      later[i] = ~valid_reg[i] | (~flush & ~diff[TW-1] & (diff != {TW{1'b0}}));
      level[i] = valid_reg[i] & (diff == {TW{1'b0}});
    end
    later[DEPTH] = 1'b1;
  end

  // FOLLOWERS OF A PRESENTED LEADER
  // A follower whose leader has not been presented carries the leader's deadline and
  // arrives after it, and a leader placed between the two is cancelled before the
  // follower is placed. The followers of a leader leaving the head are therefore the
  // ones in the run of equal deadlines behind it, up to the next live leader.
  wire [DEPTH-1:0] live_leader;
  wire [DEPTH-1:0] queued_follower;
  wire [DEPTH-1:0] run;
  wire [DEPTH-1:0] mark;

  genvar g;
  generate
    for (g = 0; g < DEPTH; g = g + 1) begin : bundle_scan
      wire [`KD_GT_W-1:0] scan_type = entry_reg[g][`KD_QG_TYPE];
      wire scan_gate = valid_reg[g] & ~entry_reg[g][STALE] & (scan_type == `KD_GT_GATE);
      assign live_leader[g] = scan_gate & ~entry_reg[g][`KD_QG_BUNDLE];
      assign queued_follower[g] = scan_gate & entry_reg[g][`KD_QG_BUNDLE];
      if (g == 0) begin : head_run
        assign run[g] = 1'b1;
      end else if (g == 1) begin : first_run
        assign run[g] = entry_reg[g][TIE];
      end else begin : next_run
        assign run[g] = run[g-1] & entry_reg[g][TIE] & ~live_leader[g-1];
      end
      assign mark[g] = (g != 0) & present_leader & run[g] & queued_follower[g];
    end
  endgenerate

  // A follower arriving as its leader leaves the head is joined to it here, and one
  // arriving in the next clock from the leader's deadline, before the timeline has
  // seen the presentation. A live leader with the same deadline is nearer.
  wire [DEPTH-1:0] level_leader = level & live_leader;
  wire joins_head = present_leader & level[0] & ~|level_leader[DEPTH-1:1];
  wire joins_last = lead_new_reg & (new_deadline == lead_deadline_reg) & ~|level_leader;
  wire in_shown = in_follower & (s_gq_data[`KD_QG_SHOWN] | joins_head | joins_last);

  // In a flush clock every kept entry takes the current time as its deadline, which
  // keeps the queue sorted when the time load moves now by more than 2^31.
  wire [QW-1:0] in_record = {s_gq_data[QW-1:`KD_QG_SHOWN+1], in_shown, s_gq_data[`KD_QG_SHOWN-1:0]};
  wire [TW-1:0] in_entry_own = flush ? now : in_own;
  wire [QW:0] in_entry_low = flush ? {1'b0, now, in_record[DL_LO-1:0]} : {1'b0, in_record};

  // SHIFT AND INSERT
  // Every kept entry has the time of the flush as deadline, so each ties with the one
  // below. A new record ties with the entry that ends up below it, and the entry above
  // it is strictly later. The head's tie bit means nothing, so an entry moving onto
  // slot 1 under a new head, or staying there when the new record replaces the head,
  // clears its own.
  wire [SW-1:0] marked[0:DEPTH-1];

  generate
    for (g = 0; g < DEPTH; g = g + 1) begin : slot
      wire [SW-1:0] above;
      wire [SW-1:0] below;
      wire [SW-1:0] kept;
      wire first_later;
      wire tie_push;
      wire [`KD_GT_W-1:0] kept_type = entry_reg[g][`KD_QG_TYPE];
      wire kept_message = (kept_type == `KD_GT_REGISTER) | (kept_type == `KD_GT_DEREGISTER);

      assign marked[g] = entry_reg[g] | ({{(SW - 1) {1'b0}}, mark[g]} << `KD_QG_SHOWN);
      assign kept = {now, 1'b1, entry_reg[g][STALE] | ~kept_message, now, entry_reg[g][DL_LO-1:0]};

      if (g + 1 < DEPTH) begin : has_above
        assign above = marked[g+1];
      end else begin : top
        assign above = marked[g];
      end

      if (g == 1) begin : above_head
        assign below = {entry_reg[0][SW-1:TIE+1], 1'b0, entry_reg[0][TIE-1:0]};
      end else if (g > 1) begin : higher
        assign below = entry_reg[g-1];
      end else begin : head_slot
        assign below = entry_reg[g];
      end

      if (g > 0) begin : has_below
        assign first_later = ~later[g-1];
        assign tie_push = flush | level[g-1];
      end else begin : bottom
        assign first_later = 1'b1;
        assign tie_push = 1'b0;
      end

      always @(posedge clk) begin
        if (pop & push) begin
          if (!later[g+1]) entry_reg[g] <= above;
          else if (g == 0 || !later[g])
            entry_reg[g] <= {in_entry_own, (g != 0) & level[g], in_entry_low};
          else begin
            if (mark[g]) entry_reg[g][`KD_QG_SHOWN] <= 1'b1;
            if (g == 1) entry_reg[g][TIE] <= 1'b0;
          end
        end else if (pop) begin
          entry_reg[g] <= above;
        end else if (push & later[g]) begin
          entry_reg[g] <= first_later ? {in_entry_own, tie_push, in_entry_low} : below;
        end else if (flush) begin
          entry_reg[g] <= kept;
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {DEPTH{1'b0}};
      count_reg <= {COUNT_W{1'b0}};
      run_reg   <= 1'b0;
    end else begin
      run_reg <= 1'b1;
      if (pop & ~push) begin
        valid_reg <= {1'b0, valid_reg[DEPTH-1:1]};
        count_reg <= count_reg - 1'b1;
      end else if (push & ~pop) begin
        valid_reg <= {valid_reg[DEPTH-2:0], 1'b1};
        count_reg <= count_reg + 1'b1;
      end
    end
  end

  // OUTPUT REGISTER
  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg <= 1'b0;
      cx_valid_reg <= 1'b0;
      cx_late_reg <= 1'b0;
      pr_valid_reg <= 1'b0;
      sent_reg <= 1'b0;
      lead_new_reg <= 1'b0;
      lead_deadline_reg <= {TW{1'b0}};
      lead_margin_reg <= 16'd0;
      prior_margin_reg <= 16'd0;
      newest_link_reg <= {`KD_LINK_W{1'b0}};
      newest_serial_reg <= {`KD_SERIAL_W{1'b0}};
    end else begin
      lead_new_reg <= present_leader;
      if (present_leader) lead_deadline_reg <= head[`KD_QG_DEADLINE];
      if (take & (in_type == `KD_GT_GATE) & ~s_gq_data[`KD_QG_BUNDLE]) begin
        lead_margin_reg   <= in_lead_margin;
        prior_margin_reg  <= lead_margin_reg;
        newest_link_reg   <= s_gq_data[`KD_QG_LINK];
        newest_serial_reg <= s_gq_data[`KD_QG_SERIAL];
      end else if (cancel_newest) begin
        lead_margin_reg <= prior_margin_reg;
      end

      if (present) out_valid_reg <= 1'b1;
      else if (out_fire) out_valid_reg <= 1'b0;
      cx_valid_reg <= cancel;
      cx_late_reg <= cancel & head_late;
      pr_valid_reg <= present_gate;
      sent_reg <= out_fire;
    end

    if (present) begin
      out_reg <= {`KD_REC_W{1'b0}};
      out_reg[`KD_G_TYPE] <= head_type;
      out_reg[`KD_G_BUNDLE] <= head[`KD_QG_BUNDLE] & (head_type == `KD_GT_GATE);
      out_reg[`KD_G_LINK] <= head[`KD_QG_LINK];
      out_reg[`KD_G_LLID] <= head[`KD_QG_LLID];
      out_reg[`KD_G_ONU] <= head[`KD_QG_ONU];
      out_reg[`KD_G_SERIAL] <= head[`KD_QG_SERIAL];
      out_reg[`KD_G_START] <= head[`KD_QG_START];
      out_reg[`KD_G_LENGTH] <= head[`KD_QG_LENGTH];
      pr_reg[`KD_PR_LINK] <= head[`KD_QG_LINK];
      pr_reg[`KD_PR_SERIAL] <= head[`KD_QG_SERIAL];
      pr_reg[`KD_PR_GRANT] <= head[`KD_QG_GRANT];
    end

    if (cancel) begin
      cx_reg[`KD_CX_TYPE]   <= head_type;
      cx_reg[`KD_CX_LINK]   <= head[`KD_QG_LINK];
      cx_reg[`KD_CX_SERIAL] <= head[`KD_QG_SERIAL];
      cx_reg[`KD_CX_CYCLE]  <= head[`KD_QG_CYCLE];
      cx_reg[`KD_CX_GRANT]  <= head[`KD_QG_GRANT];
    end
  end

  // The output is gated with rst_n so that it drops in the first clock of a reset.
  assign m_gate_tvalid = rst_n & out_valid_reg;
  assign m_gate_tdata = out_reg;
  assign cx_valid = cx_valid_reg;
  assign cx_data = cx_reg;
  assign pr_valid = pr_valid_reg;
  assign pr_data = pr_reg;
  assign irq_deadline = cx_late_reg;

  reg [`KD_NCNT-1:0] cnt_inc_w;
  always @(*) begin
    cnt_inc_w = {`KD_NCNT{1'b0}};
    cnt_inc_w[`KD_C_GATE_SENT] = sent_reg;
    cnt_inc_w[`KD_C_GATE_CANCEL] = cx_valid_reg;
  end
  assign cnt_inc = cnt_inc_w;

endmodule
