// Level-table bookkeeping of kd_rpt: live bits, commit re-derivation set and table request pick.
`include "kd_defs.vh"

module kd_rpt_table #(
    parameter NLINK = `KD_NLINK
) (
    input wire clk,
    input wire rst_n,

    // COMMIT
    input  wire             commit_swap,
    input  wire [NLINK-1:0] rekey_vec,     // level-table key changed by the commit
    output wire             rederive_busy,

    // LINK STATE
    input wire [NLINK-1:0] active_vec,
    input wire [NLINK-1:0] busy_vec,

    // GRANTING REQUESTS
    input wire                  grant_valid,
    input wire [`KD_LINK_W-1:0] grant_link,

    // TABLE REQUEST CANDIDATE
    input  wire                  take,
    input  wire                  take_inflight,  // a taken request is still ahead of the decision
    output wire                  cand_valid,
    output wire [`KD_LINK_W-1:0] cand_link,
    output wire                  cand_rederive,
    output wire                  cand_live
);

  reg  [     NLINK-1:0] live_reg;
  reg  [     NLINK-1:0] rederive_reg;

  reg                   cand_valid_reg;
  reg  [`KD_LINK_W-1:0] cand_link_reg;
  reg  [`KD_LINK_W-1:0] last_reg;  // last link taken

  wire [     NLINK-1:0] zero_vec = live_reg & ~active_vec & ~busy_vec;
  wire [     NLINK-1:0] want = zero_vec | rederive_reg;

  // LIVE BITS AND RE-DERIVATION SET
  // A table request sets the live bit to what it writes, which is decided at
  // issue, so a taken link drops out of the pick in the next clock.
  genvar l;
  generate
    for (l = 0; l < NLINK; l = l + 1) begin : g_link
      wire take_hit = take & (cand_link_reg == l);
      wire grant_hit = grant_valid & (grant_link == l);

      always @(posedge clk) begin
        if (!rst_n) begin
          live_reg[l]     <= 1'b0;
          rederive_reg[l] <= 1'b0;
        end else begin
          if (grant_hit) begin
            live_reg[l] <= 1'b1;
          end else if (take_hit) begin
            live_reg[l] <= active_vec[l];
          end

          // A link taken in the swap clock read its state before the commit, so it
          // is re-derived again.
          if (live_reg[l] & commit_swap & rekey_vec[l]) begin
            rederive_reg[l] <= 1'b1;
          end else if (take_hit) begin
            rederive_reg[l] <= 1'b0;
          end
        end
      end
    end
  endgenerate

  assign rederive_busy = (|rederive_reg) | take_inflight;

  // ROUND-ROBIN PICK
  // Commit re-derivations are picked ahead of zeroing, so the held request
  // waits only for them.
  wire [     NLINK-1:0] pool = (|rederive_reg) ? rederive_reg : want;
  wire                  pick_found;
  wire [`KD_LINK_W-1:0] pick_link;

  kd_rr_pick #(
      .NLINK(NLINK)
  ) u_pick (
      .request(pool),
      .last   (last_reg),
      .found  (pick_found),
      .link   (pick_link)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      cand_valid_reg <= 1'b0;
      cand_link_reg  <= {`KD_LINK_W{1'b0}};
      last_reg       <= {`KD_LINK_W{1'b1}};
    end else begin
      cand_valid_reg <= pick_found;
      cand_link_reg  <= pick_link;
      if (take) begin
        last_reg <= cand_link_reg;
      end
    end
  end

  // The candidate is a clock old, so it is checked against the current bits.
  assign cand_valid    = cand_valid_reg & want[cand_link_reg];
  assign cand_link     = cand_link_reg;
  assign cand_rederive = rederive_reg[cand_link_reg];
  assign cand_live     = active_vec[cand_link_reg];

endmodule
