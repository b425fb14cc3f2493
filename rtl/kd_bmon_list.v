// Expected-window list of the burst monitor: a RAM FIFO with its head and a cache of the windows from the cursor on.
`include "kd_defs.vh"

module kd_bmon_list #(
    parameter NLINK = `KD_NLINK,
    parameter DEPTH = `KD_BMON_DEPTH,
    parameter JUDGE = `KD_BMON_JUDGE,
    parameter AW    = $clog2(DEPTH),
    parameter PW    = AW + 1
) (
    input wire clk,
    input wire rst_n,
    input wire flush,

    // PLACED, CANCELLED AND RECLAIMED WINDOWS
    input  wire                pw_valid,
    output wire                pw_ready,
    input  wire [`KD_PW_W-1:0] pw_data,
    input  wire                cx_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`KD_CX_W-1:0] cx_data,   // type, link and serial only
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                rc_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`KD_CX_W-1:0] rc_data,   // type, link and serial only
    /* verilator lint_on UNUSEDSIGNAL */

    // LIST MOVES
    input wire          head_pop,
    input wire          cur_advance,
    input wire          match_valid,
    input wire [AW-1:0] match_addr,

    // HEAD WINDOW
    output wire                h_exists,
    output wire                h_valid,
    output wire [`KD_PW_W-1:0] h_data,
    output wire                h_cancelled,
    output wire                h_matched,

    // CURSOR WINDOW
    output wire [      AW-1:0] cur_addr,
    output wire                c0_exists,
    output wire                c0_valid,
    output wire [`KD_PW_W-1:0] c0_data,
    output wire                c0_cancelled,
    output wire                c0_matched,

    // WINDOW CACHE, SLOT 0 AT THE CURSOR
    output wire [         JUDGE-1:0] win_exists,
    output wire [         JUDGE-1:0] win_valid,
    output wire [JUDGE*`KD_PW_W-1:0] win_data,
    output wire [         JUDGE-1:0] win_cancelled,
    output wire [         JUDGE-1:0] win_matched,

    output wire [PW-1:0] count
);

  localparam LINK_AW = $clog2(NLINK);
  localparam TAG_W = PW + `KD_SERIAL_W + `KD_GT_W;  // list position, serial and type of a link's window
  localparam [PW-1:0] ONE = {{(PW - 1) {1'b0}}, 1'b1};
  localparam [PW:0] FULL = DEPTH;

  // POINTERS
  reg run_reg;
  reg [PW-1:0] head_reg;
  reg [PW-1:0] cur_reg;
  reg [PW-1:0] tail_reg;
  reg tail_tag_valid_reg;
  reg [`KD_GT_W-1:0] tail_type_reg;
  reg [`KD_LINK_W-1:0] tail_link_reg;
  reg [`KD_SERIAL_W-1:0] tail_serial_reg;

  wire [PW-1:0] used = tail_reg - head_reg;
  wire full = {1'b0, used} == FULL;
  wire [PW-1:0] tail_last = tail_reg - ONE;
  wire [PW-1:0] cur_second = cur_reg + ONE;
  wire [PW-1:0] ahead = tail_reg - cur_reg;

  assign pw_ready = run_reg & ~full & ~flush;
  assign count = used;

  wire push = pw_valid & pw_ready;

  // RECLAIM
  // Only the window pushed last can be reclaimed, and only once. A notice that does not name
  // it is ignored, so the list keeps its start order.
  wire rc_hit = rc_valid & ~flush & tail_tag_valid_reg & (used != {PW{1'b0}}) &
      ~(head_pop & (used == ONE)) & (rc_data[`KD_CX_TYPE] == tail_type_reg) &
      (rc_data[`KD_CX_LINK] == tail_link_reg) & (rc_data[`KD_CX_SERIAL] == tail_serial_reg);

  wire [PW-1:0] write_ptr = rc_hit ? tail_last : tail_reg;

  // NEXT POINTERS
  // The cursor never falls behind the head and never passes the tail.
  reg [PW-1:0] head_next;
  reg [PW-1:0] cur_next;
  reg [PW-1:0] tail_next;

  always @(*) begin
    head_next = head_reg + {{(PW - 1) {1'b0}}, head_pop};
    tail_next = write_ptr + {{(PW - 1) {1'b0}}, push};
    if (cur_advance || (head_pop && cur_reg == head_reg)) cur_next = cur_second;
    else cur_next = cur_reg;
    if (rc_hit && cur_reg == tail_reg) cur_next = tail_last;
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      head_reg <= {PW{1'b0}};
      cur_reg <= {PW{1'b0}};
      tail_reg <= {PW{1'b0}};
      tail_tag_valid_reg <= 1'b0;
    end else begin
      head_reg <= head_next;
      cur_reg  <= cur_next;
      tail_reg <= tail_next;
      if (push) tail_tag_valid_reg <= 1'b1;
      else if (rc_hit) tail_tag_valid_reg <= 1'b0;
    end
    if (!rst_n) run_reg <= 1'b0;
    else run_reg <= 1'b1;
    if (push) begin
      tail_type_reg   <= pw_data[`KD_PW_TYPE];
      tail_link_reg   <= pw_data[`KD_PW_LINK];
      tail_serial_reg <= pw_data[`KD_PW_SERIAL];
    end
  end

  // WINDOW RAM
  reg rd_pend_reg;
  reg [PW-1:0] rd_ptr_reg;
  wire [`KD_PW_W-1:0] ram_rdata;
  wire rd_issue;
  wire [PW-1:0] rd_ptr;

  kd_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(`KD_PW_W)
  ) u_win (
      .clk  (clk),
      .we   (push),
      .waddr(write_ptr[AW-1:0]),
      .wdata(pw_data),
      .re   (rd_issue),
      .raddr(rd_ptr[AW-1:0]),
      .rdata(ram_rdata)
  );

  // STAGE REGISTERS
  // Each register holds the window its pointer names whenever its valid bit is set. Slot k of
  // the cache holds the window k places after the cursor.
  reg h_valid_reg;
  reg [`KD_PW_W-1:0] h_reg;
  reg [JUDGE-1:0] slot_valid_reg;
  reg [JUDGE*`KD_PW_W-1:0] slot_reg;
  wire [`KD_PW_W-1:0] c0_reg = slot_reg[0+:`KD_PW_W];
  wire [`KD_PW_W-1:0] c1_reg = slot_reg[`KD_PW_W+:`KD_PW_W];

  wire h_exists_w = used != {PW{1'b0}};
  wire h_gone = rc_hit & (head_reg == tail_last);
  wire rd_back = rd_pend_reg & ~flush & ~(rc_hit & (rd_ptr_reg == tail_last));
  wire h_need = h_exists_w & ~h_valid_reg & ~(rd_pend_reg & rd_ptr_reg == head_reg);

  // A reclaimed entry's data is dropped wherever it is held, including a read in flight.
  wire [JUDGE-1:0] slot_exists;
  wire [JUDGE-1:0] slot_gone;
  wire [JUDGE-1:0] slot_need;
  wire [JUDGE*PW-1:0] slot_ptr;

  genvar k;
  generate
    for (k = 0; k < JUDGE; k = k + 1) begin : g_slot_state
      localparam [PW-1:0] OFFSET = k;
      wire [PW-1:0] ptr = cur_reg + OFFSET;
      assign slot_ptr[k*PW+:PW] = ptr;
      assign slot_exists[k] = ahead > OFFSET;
      assign slot_gone[k] = rc_hit & (ptr == tail_last);
      assign slot_need[k] = slot_exists[k] & ~slot_valid_reg[k] & ~(rd_pend_reg & rd_ptr_reg == ptr);
    end
  endgenerate

  // FETCH
  // The lowest slot that needs its window is read first, and the head after every slot.
  reg [PW-1:0] slot_rd_ptr;
  integer f;

  always @(*) begin
    slot_rd_ptr = head_reg;
    for (f = JUDGE - 1; f >= 0; f = f - 1) if (slot_need[f]) slot_rd_ptr = slot_ptr[f*PW+:PW];
  end

  assign rd_issue = run_reg & ~flush & ((|slot_need) | h_need);
  assign rd_ptr   = slot_rd_ptr;

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_pend_reg <= 1'b0;
    end else begin
      rd_pend_reg <= rd_issue & ~(rc_hit & (rd_ptr == tail_last));
    end
    if (rd_issue) rd_ptr_reg <= rd_ptr;
  end

  // STAGE UPDATE
  // The cache shifts down by one slot when the cursor advances.
  wire cur_stays = cur_next == cur_reg;
  wire cur_steps = cur_next == cur_second;
  wire h_keep = h_valid_reg & ~h_gone & (head_next == head_reg);
  wire h_from_c0 = slot_valid_reg[0] & ~slot_gone[0] & (head_next == cur_reg);
  wire h_from_c1 = slot_valid_reg[1] & ~slot_gone[1] & (head_next == cur_second);
  wire h_load = rd_back & (rd_ptr_reg == head_next);

  always @(posedge clk) begin
    if (!rst_n || flush) h_valid_reg <= 1'b0;
    else h_valid_reg <= h_keep | h_from_c0 | h_from_c1 | h_load;

    if (h_keep) h_reg <= h_reg;
    else if (h_from_c0) h_reg <= c0_reg;
    else if (h_from_c1) h_reg <= c1_reg;
    else if (h_load) h_reg <= ram_rdata;
  end

  generate
    for (k = 0; k < JUDGE; k = k + 1) begin : g_cache
      localparam [PW-1:0] OFFSET = k;
      wire keep = slot_valid_reg[k] & ~slot_gone[k] & cur_stays;
      wire load = rd_back & (rd_ptr_reg == cur_next + OFFSET);
      wire shift;
      wire [`KD_PW_W-1:0] above;

      if (k + 1 < JUDGE) begin : g_above
        assign shift = slot_valid_reg[k+1] & ~slot_gone[k+1] & cur_steps;
        assign above = slot_reg[(k+1)*`KD_PW_W+:`KD_PW_W];
      end else begin : g_top
        assign shift = 1'b0;
        assign above = {`KD_PW_W{1'b0}};
      end

      always @(posedge clk) begin
        if (!rst_n || flush) slot_valid_reg[k] <= 1'b0;
        else slot_valid_reg[k] <= keep | shift | load;

        if (shift) slot_reg[k*`KD_PW_W+:`KD_PW_W] <= above;
        else if (!keep && load) slot_reg[k*`KD_PW_W+:`KD_PW_W] <= ram_rdata;
      end
    end
  endgenerate

  // WINDOW FLAGS
  reg [DEPTH-1:0] cancelled_reg;
  reg [DEPTH-1:0] matched_reg;
  reg cx_look_reg;
  reg [`KD_GT_W-1:0] cx_type_reg;
  reg [`KD_SERIAL_W-1:0] cx_serial_reg;
  wire [TAG_W-1:0] tag_rdata;
  wire [PW-1:0] tag_ptr = tag_rdata[PW-1:0];
  wire [`KD_SERIAL_W-1:0] tag_serial = tag_rdata[PW+:`KD_SERIAL_W];
  wire [`KD_GT_W-1:0] tag_type = tag_rdata[PW+`KD_SERIAL_W+:`KD_GT_W];
  wire [PW-1:0] tag_age = tag_ptr - head_reg;

  // Discovery windows share link 0 and are never cancelled, so they are not tagged.
  wire tag_write = push & (pw_data[`KD_PW_TYPE] != `KD_GT_DISC);
  wire [`KD_LINK_W-1:0] pw_link = pw_data[`KD_PW_LINK];
  wire [`KD_LINK_W-1:0] cx_link = cx_data[`KD_CX_LINK];
  wire cx_hit = cx_look_reg & ~flush & (tag_type == cx_type_reg) &
      (tag_serial == cx_serial_reg) & (tag_age < used);

  kd_ram_1r1w #(
      .DEPTH(NLINK),
      .WIDTH(TAG_W)
  ) u_tag (
      .clk  (clk),
      .we   (tag_write),
      .waddr(pw_link[LINK_AW-1:0]),
      .wdata({pw_data[`KD_PW_TYPE], pw_data[`KD_PW_SERIAL], write_ptr}),
      .re   (cx_valid),
      .raddr(cx_link[LINK_AW-1:0]),
      .rdata(tag_rdata)
  );

  always @(posedge clk) begin
    if (!rst_n) cx_look_reg <= 1'b0;
    else cx_look_reg <= cx_valid;
    if (cx_valid) begin
      cx_type_reg   <= cx_data[`KD_CX_TYPE];
      cx_serial_reg <= cx_data[`KD_CX_SERIAL];
    end
  end

  // A flag is cleared when its slot is written, so a stale flag never reaches a new window.
  genvar s;
  generate
    for (s = 0; s < DEPTH; s = s + 1) begin : g_slot
      localparam [AW-1:0] SLOT = s;
      always @(posedge clk) begin
        if (!rst_n) begin
          cancelled_reg[s] <= 1'b0;
          matched_reg[s]   <= 1'b0;
        end else if (push && write_ptr[AW-1:0] == SLOT) begin
          cancelled_reg[s] <= 1'b0;
          matched_reg[s]   <= 1'b0;
        end else begin
          if (cx_hit && tag_ptr[AW-1:0] == SLOT) cancelled_reg[s] <= 1'b1;
          if (match_valid && match_addr == SLOT) matched_reg[s] <= 1'b1;
        end
      end
    end
  endgenerate

  // OUTPUTS
  assign h_exists = h_exists_w;
  assign h_valid = h_valid_reg;
  assign h_data = h_reg;
  assign h_cancelled = cancelled_reg[head_reg[AW-1:0]];
  assign h_matched = matched_reg[head_reg[AW-1:0]];
  assign cur_addr = cur_reg[AW-1:0];
  assign c0_exists = slot_exists[0];
  assign c0_valid = slot_valid_reg[0];
  assign c0_data = c0_reg;
  assign c0_cancelled = win_cancelled[0];
  assign c0_matched = win_matched[0];
  assign win_exists = slot_exists;
  assign win_valid = slot_valid_reg;
  assign win_data = slot_reg;

  generate
    for (k = 0; k < JUDGE; k = k + 1) begin : g_flags
      wire [AW-1:0] slot_addr = slot_ptr[k*PW+:AW];
      assign win_cancelled[k] = cancelled_reg[slot_addr];
      assign win_matched[k]   = matched_reg[slot_addr];
    end
  endgenerate

endmodule
