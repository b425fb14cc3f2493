// Pending re-poll entries of kd_rpt with a round-robin pick.
`include "kd_defs.vh"

module kd_rpt_pend #(
    parameter NLINK = `KD_NLINK
) (
    input wire clk,
    input wire rst_n,

    // SET SOURCES
    input wire                    set_all,
    input wire                    start_valid,
    input wire [  `KD_LINK_W-1:0] start_link,
    input wire                    cancel_valid,
    input wire [  `KD_LINK_W-1:0] cancel_link,
    input wire [`KD_SERIAL_W-1:0] cancel_serial,
    input wire                    retire_valid,
    input wire [  `KD_LINK_W-1:0] retire_link,
    input wire [`KD_SERIAL_W-1:0] retire_serial,

    // TOKEN STATE
    input wire [             NLINK-1:0] await_vec,
    input wire [NLINK*`KD_SERIAL_W-1:0] serial_vec,

    // CANDIDATE
    input  wire                    take,
    output wire                    cand_valid,
    output wire [  `KD_LINK_W-1:0] cand_link,
    output wire [  `KD_KIND_W-1:0] cand_kind,
    output wire [`KD_SERIAL_W-1:0] cand_serial,

    output wire [NLINK-1:0] pending_vec
);

  reg [NLINK-1:0] window_reg;  // RETIRE or CANCEL pending
  reg [NLINK-1:0] cancel_reg;  // pending window entry is a CANCEL
  reg [NLINK*`KD_SERIAL_W-1:0] serial_reg;
  reg [NLINK-1:0] start_reg;
  wire [NLINK-1:0] pending = window_reg | start_reg;

  reg cand_valid_reg;
  reg [`KD_LINK_W-1:0] cand_link_reg;
  reg [`KD_LINK_W-1:0] last_reg;  // last link taken

  // WINDOW MATCH
  // A RETIRE or CANCEL is kept only while its link awaits the window it names.
  // A stale one would otherwise overwrite a live entry of a later window.
  wire cancel_match = cancel_valid & await_vec[cancel_link] &
      (serial_vec[cancel_link*`KD_SERIAL_W+:`KD_SERIAL_W] == cancel_serial);
  wire retire_match = retire_valid & await_vec[retire_link] &
      (serial_vec[retire_link*`KD_SERIAL_W+:`KD_SERIAL_W] == retire_serial);

  // ENTRY UPDATE
  // The window entry is served ahead of the START bit, and a take clears only
  // the entry that was presented.
  genvar l;
  generate
    for (l = 0; l < NLINK; l = l + 1) begin : g_entry
      wire start_hit = set_all | (start_valid & (start_link == l));
      wire cancel_hit = cancel_match & (cancel_link == l);
      wire retire_hit = retire_match & (retire_link == l);
      wire take_hit = take & (cand_link_reg == l);

      always @(posedge clk) begin
        if (!rst_n) begin
          window_reg[l] <= 1'b0;
          start_reg[l]  <= 1'b0;
        end else begin
          if (cancel_hit | retire_hit) begin
            window_reg[l] <= 1'b1;
          end else if (take_hit & window_reg[l]) begin
            window_reg[l] <= 1'b0;
          end

          if (start_hit) begin
            start_reg[l] <= 1'b1;
          end else if (take_hit & ~window_reg[l]) begin
            start_reg[l] <= 1'b0;
          end
        end
      end

      always @(posedge clk) begin
        if (cancel_hit) begin
          cancel_reg[l] <= 1'b1;
          serial_reg[l*`KD_SERIAL_W+:`KD_SERIAL_W] <= cancel_serial;
        end else if (retire_hit) begin
          cancel_reg[l] <= 1'b0;
          serial_reg[l*`KD_SERIAL_W+:`KD_SERIAL_W] <= retire_serial;
        end
      end
    end
  endgenerate

  // ROUND-ROBIN PICK
  wire                  pick_found;
  wire [`KD_LINK_W-1:0] pick_link;

  kd_rr_pick #(
      .NLINK(NLINK)
  ) u_pick (
      .request(pending),
      .last   (last_reg),
      .found  (pick_found),
      .link   (pick_link)
  );

  // The candidate is dropped for one clock after a take so that the cleared
  // pending bit is seen before the next pick.
  always @(posedge clk) begin
    if (!rst_n) begin
      cand_valid_reg <= 1'b0;
      cand_link_reg  <= {`KD_LINK_W{1'b0}};
      last_reg       <= {`KD_LINK_W{1'b1}};
    end else begin
      cand_valid_reg <= pick_found & ~take;
      cand_link_reg  <= pick_link;
      if (take) begin
        last_reg <= cand_link_reg;
      end
    end
  end

  assign cand_valid = cand_valid_reg;
  assign cand_link = cand_link_reg;
  assign cand_kind   = ~window_reg[cand_link_reg] ? `KD_KIND_START :
      cancel_reg[cand_link_reg] ? `KD_KIND_CANCEL : `KD_KIND_RETIRE;
  assign cand_serial = serial_reg[cand_link_reg*`KD_SERIAL_W+:`KD_SERIAL_W];
  assign pending_vec = pending;

endmodule
