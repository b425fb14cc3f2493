// GATE issue queue ordered by transmit deadline, with cancellation of late grants.
`include "kd_defs.vh"

module kd_gq #(
    parameter DEPTH   = 32,
    parameter COUNT_W = $clog2(DEPTH + 1)
) (
    input wire                  clk,
    input wire                  rst_n,
    input wire [`KD_TIME_W-1:0] now,
    input wire                  flush,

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

  // STORAGE
  reg [QW-1:0] entry_reg[0:DEPTH-1];  // contents are never reset
  reg [DEPTH-1:0] valid_reg;
  reg [COUNT_W-1:0] count_reg;
  reg run_reg;

  reg out_valid_reg;
  reg [`KD_REC_W-1:0] out_reg;
  reg cx_valid_reg;
  reg [`KD_CX_W-1:0] cx_reg;
  reg pr_valid_reg;
  reg [`KD_PR_W-1:0] pr_reg;
  reg sent_reg;

  // HANDSHAKES
  // The record offered in a flush clock is taken and dropped with the rest.
  assign s_gq_ready = run_reg & ((count_reg != DEPTH[COUNT_W-1:0]) | flush);

  wire push = s_gq_valid & s_gq_ready & ~flush;
  wire out_fire = out_valid_reg & m_gate_tready;
  wire out_free = ~out_valid_reg | m_gate_tready;
  wire pop = valid_reg[0] & out_free & ~flush;

  // HEAD DECISION
  wire [QW-1:0] head = entry_reg[0];
  wire [`KD_GT_W-1:0] head_type = head[`KD_QG_TYPE];
  wire [TW-1:0] head_slack = head[`KD_QG_DEADLINE] - now;
  wire head_message = (head_type == `KD_GT_REGISTER) | (head_type == `KD_GT_DEREGISTER);
  wire head_late = head_slack[TW-1] & ~head_message;
  wire cancel = pop & head_late;
  wire present = pop & ~head_late;

  // Ranging windows carry the ranging unit's own serials, which can equal a GATE
  // serial of the same link, so only GATE records are reported as presented.
  wire present_gate = present & (head_type == `KD_GT_GATE);

  // INSERTION
  // An entry is later than the new record when its deadline is strictly later, so
  // equal deadlines keep arrival order. Empty entries count as later.
  wire [TW-1:0] new_deadline = s_gq_data[`KD_QG_DEADLINE];
  reg [DEPTH:0] later;
  integer i;

  always @(*) begin
    for (i = 0; i < DEPTH; i = i + 1) begin : later_scan
      reg [TW-1:0] diff;
      diff = entry_reg[i][`KD_QG_DEADLINE] - new_deadline;
      later[i] = ~valid_reg[i] | (~diff[TW-1] & (diff != {TW{1'b0}}));
    end
    later[DEPTH] = 1'b1;
  end

  // SHIFT AND INSERT
  genvar g;
  generate
    for (g = 0; g < DEPTH; g = g + 1) begin : slot
      wire [QW-1:0] above;
      wire [QW-1:0] below;
      wire first_later;

      if (g + 1 < DEPTH) begin : has_above
        assign above = entry_reg[g+1];
      end else begin : top
        assign above = entry_reg[g];
      end

      if (g > 0) begin : has_below
        assign below = entry_reg[g-1];
        assign first_later = ~later[g-1];
      end else begin : bottom
        assign below = entry_reg[g];
        assign first_later = 1'b1;
      end

      always @(posedge clk) begin
        if (pop & push) begin
          if (!later[g+1]) entry_reg[g] <= above;
          else if (g == 0 || !later[g]) entry_reg[g] <= s_gq_data;
        end else if (pop) begin
          entry_reg[g] <= above;
        end else if (push & later[g]) begin
          entry_reg[g] <= first_later ? s_gq_data : below;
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
      if (flush) begin
        valid_reg <= {DEPTH{1'b0}};
        count_reg <= {COUNT_W{1'b0}};
      end else if (pop & ~push) begin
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
      pr_valid_reg <= 1'b0;
      sent_reg <= 1'b0;
    end else begin
      if (present) out_valid_reg <= 1'b1;
      else if (out_fire) out_valid_reg <= 1'b0;
      cx_valid_reg <= cancel;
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
    end

    if (cancel) begin
      cx_reg[`KD_CX_TYPE]   <= head_type;
      cx_reg[`KD_CX_LINK]   <= head[`KD_QG_LINK];
      cx_reg[`KD_CX_SERIAL] <= head[`KD_QG_SERIAL];
      cx_reg[`KD_CX_CYCLE]  <= head[`KD_QG_CYCLE];
      cx_reg[`KD_CX_GRANT]  <= head[`KD_QG_GRANT];
    end
  end

  assign m_gate_tvalid = out_valid_reg;
  assign m_gate_tdata = out_reg;
  assign cx_valid = cx_valid_reg;
  assign cx_data = cx_reg;
  assign pr_valid = pr_valid_reg;
  assign pr_data = pr_reg;
  assign irq_deadline = cx_valid_reg;

  reg [`KD_NCNT-1:0] cnt_inc_w;
  always @(*) begin
    cnt_inc_w = {`KD_NCNT{1'b0}};
    cnt_inc_w[`KD_C_GATE_SENT] = sent_reg;
    cnt_inc_w[`KD_C_GATE_CANCEL] = cx_valid_reg;
  end
  assign cnt_inc = cnt_inc_w;

endmodule
