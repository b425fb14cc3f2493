// Commit sequencing, drain completion and ONU unblock.
`include "kd_defs.vh"

module kd_cfg #(
    parameter NLINK  = `KD_NLINK,
    // The top passes every unit both sizes. Nothing in this unit is per ONU.
    /* verilator lint_off UNUSEDPARAM */
    parameter NONU   = `KD_NONU,
    /* verilator lint_on UNUSEDPARAM */
    parameter FRAMED = 0
) (
    input wire clk,
    input wire rst_n,

    input wire                 ctrl_enable,
    input wire [`KD_GP_VW-1:0] gp_shadow,
    input wire [`KD_GP_VW-1:0] gp_active,

    // COMMIT
    output wire [`KD_EPOCH_W-1:0] epoch,
    input  wire                   commit_sw,
    output wire                   commit_req,
    input  wire                   commit_hold,
    input  wire                   swap_defer,
    input  wire                   rederive_busy,
    output wire [      NLINK-1:0] rekey_vec,
    output wire                   commit_release,
    output wire                   commit_swap,
    output wire                   cfg_pending,
    output wire                   cfg_busy,
    output wire                   cfg_error,
    output wire [   `KD_CE_W-1:0] cfg_cause,
    output wire                   cfg_done,
    output wire                   cfg_fail,

    // IN-FLIGHT REQUESTS
    input  wire                   rq_start_valid,
    input  wire [`KD_EPOCH_W-1:0] rq_start_epoch,
    input  wire                   rq_end_valid,
    input  wire [`KD_EPOCH_W-1:0] rq_end_epoch,
    input  wire                   sync_end_valid,
    input  wire [`KD_EPOCH_W-1:0] sync_end_epoch,
    output wire                   old_inflight,

    // LINK STATE
    input wire [NLINK*`KD_ST_W-1:0] st_vec,
    input wire [         NLINK-1:0] await_vec,
    input wire [         NLINK-1:0] busy_vec,
    input wire [         NLINK-1:0] pending_vec,
    input wire [         NLINK-1:0] en_shadow_vec,

    // DRAIN
    output wire                  st_wr_valid,
    output wire [`KD_LINK_W-1:0] st_wr_link,
    output wire [  `KD_ST_W-1:0] st_wr_from,
    output wire [  `KD_ST_W-1:0] st_wr_to,
    output wire                  drain_valid,
    input  wire                  drain_ready,
    output wire [`KD_LINK_W-1:0] drain_link,

    // UNBLOCK
    input  wire                 unblock_valid,
    input  wire [`KD_ONU_W-1:0] unblock_onu,
    output wire                 ctx_unblock_valid,
    output wire [`KD_ONU_W-1:0] ctx_unblock_onu,
    output wire                 rp_start_all,

    // CONTEXT ACCESS
    output wire                  aux_valid,
    input  wire                  aux_ready,
    output wire [ `KD_TGT_W-1:0] aux_tgt,
    output wire                  aux_write,
    output wire                  aux_active,
    output wire [`KD_LINK_W-1:0] aux_index,
    output wire [`KD_AUX_DW-1:0] aux_wdata,
    input  wire                  aux_rvalid,
    input  wire [`KD_AUX_DW-1:0] aux_rdata,

    // EVENTS AND COUNTERS
    output wire                evt_valid,
    input  wire                evt_ready,
    output wire [        31:0] evt_data,
    output wire [`KD_NCNT-1:0] cnt_inc
);

  localparam COUNT_W = `KD_LINK_W + 2;
  localparam GROUP = 16;
  localparam NGROUP = NLINK / GROUP;
  localparam GROUP_W = $clog2(NGROUP);

  // COMMIT STATES
  localparam [2:0] C_IDLE = 3'd0;
  localparam [2:0] C_CHECK = 3'd1;
  localparam [2:0] C_PENDING = 3'd2;
  localparam [2:0] C_SWAP = 3'd3;
  localparam [2:0] C_REDERIVE = 3'd4;  // the intake sends the commit's table requests
  localparam [2:0] C_RELEASE = 3'd5;

  // DRAIN STATES
  localparam [1:0] D_SCAN = 2'd0;
  localparam [1:0] D_WRITE = 2'd1;
  localparam [1:0] D_NOTIFY = 2'd2;

  // Commits do not depend on CTRL.ENABLE. A drain ends when kd_disc takes its DEREGISTER
  // request, which it does only while CTRL.ENABLE is 1.
  wire             unused_enable = ctrl_enable;

  // DRAINING LINKS
  wire [NLINK-1:0] draining_vec;

  genvar link;
  generate
    for (link = 0; link < NLINK; link = link + 1) begin : g_draining
      assign draining_vec[link] = (st_vec[link*`KD_ST_W+:`KD_ST_W] == `KD_ST_DRAINING);
    end
  endgenerate

  // VALIDATION
  reg  [         2:0] commit_reg;
  reg                 check_start_reg;
  wire                check_done;
  wire                check_fail;
  wire [`KD_CE_W-1:0] check_cause;

  kd_cfg_check #(
      .NLINK (NLINK),
      .FRAMED(FRAMED)
  ) u_check (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (check_start_reg),
      .gp_shadow    (gp_shadow),
      .gp_active    (gp_active),
      .st_vec       (st_vec),
      .en_shadow_vec(en_shadow_vec),
      .draining_vec (draining_vec),
      .done         (check_done),
      .fail         (check_fail),
      .cause        (check_cause),
      .rekey_vec    (rekey_vec),
      .aux_valid    (aux_valid),
      .aux_ready    (aux_ready),
      .aux_tgt      (aux_tgt),
      .aux_write    (aux_write),
      .aux_active   (aux_active),
      .aux_index    (aux_index),
      .aux_wdata    (aux_wdata),
      .aux_rvalid   (aux_rvalid),
      .aux_rdata    (aux_rdata)
  );

  // IN-FLIGHT COUNTS
  reg  [`KD_EPOCH_W-1:0] epoch_reg;
  reg  [    COUNT_W-1:0] current_count_reg;
  reg  [    COUNT_W-1:0] previous_count_reg;
  reg                    old_inflight_reg;
  reg                    commit_swap_reg;

  wire [`KD_EPOCH_W-1:0] previous_epoch = epoch_reg - 1'b1;
  wire                   start_current = rq_start_valid & (rq_start_epoch == epoch_reg);
  wire                   start_previous = rq_start_valid & (rq_start_epoch == previous_epoch);
  wire                   end_current = rq_end_valid & (rq_end_epoch == epoch_reg);
  wire                   end_previous = rq_end_valid & (rq_end_epoch == previous_epoch);
  wire                   sync_current = sync_end_valid & (sync_end_epoch == epoch_reg);
  wire                   sync_previous = sync_end_valid & (sync_end_epoch == previous_epoch);

  // A grant placed by the timeline and a table request ended in allocation
  // can both end in one clock.
  wire [    COUNT_W-1:0] ends_current;
  wire [    COUNT_W-1:0] ends_previous;
  wire [    COUNT_W-1:0] current_next;
  wire [    COUNT_W-1:0] previous_next;

  assign ends_current  = {{(COUNT_W - 1) {1'b0}}, end_current} + sync_current;
  assign ends_previous = {{(COUNT_W - 1) {1'b0}}, end_previous} + sync_previous;
  assign current_next  = current_count_reg + start_current - ends_current;
  assign previous_next = previous_count_reg + start_previous - ends_previous;

  // In the swap clock the current count becomes the previous one, as the epoch moves on.
  always @(posedge clk) begin
    if (!rst_n) begin
      epoch_reg          <= {`KD_EPOCH_W{1'b0}};
      current_count_reg  <= {COUNT_W{1'b0}};
      previous_count_reg <= {COUNT_W{1'b0}};
      old_inflight_reg   <= 1'b0;
    end else if (commit_swap_reg) begin
      epoch_reg          <= epoch_reg + 1'b1;
      current_count_reg  <= {COUNT_W{1'b0}};
      previous_count_reg <= current_next;
      old_inflight_reg   <= (current_next != {COUNT_W{1'b0}});
    end else begin
      current_count_reg  <= current_next;
      previous_count_reg <= previous_next;
      old_inflight_reg   <= (previous_next != {COUNT_W{1'b0}});
    end
  end

  assign epoch        = epoch_reg;
  assign old_inflight = old_inflight_reg;

  // COMMIT SEQUENCE
  reg pending_reg;
  reg error_reg;
  reg [`KD_CE_W-1:0] cause_reg;
  reg fail_reg;
  reg release_reg;

  // The swap is decided on next-clock counts so that old_inflight is already low in the swap clock.
  // kd_disc defers it while a ranging attempt reads the ONU word of its REGISTER record's epoch.
  wire swap_go = (commit_reg == C_PENDING) & commit_hold & ~swap_defer &
      (previous_next == {COUNT_W{1'b0}}) & ~commit_swap_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      commit_reg      <= C_IDLE;
      check_start_reg <= 1'b0;
      commit_swap_reg <= 1'b0;
      pending_reg     <= 1'b0;
      error_reg       <= 1'b0;
      cause_reg       <= `KD_CE_NONE;
      fail_reg        <= 1'b0;
      release_reg     <= 1'b0;
    end else begin
      check_start_reg <= 1'b0;
      commit_swap_reg <= 1'b0;
      fail_reg        <= 1'b0;
      release_reg     <= 1'b0;
      case (commit_reg)
        C_IDLE: begin
          if (commit_sw) begin
            commit_reg      <= C_CHECK;
            check_start_reg <= 1'b1;
            error_reg       <= 1'b0;
            cause_reg       <= `KD_CE_NONE;
          end
        end
        C_CHECK: begin
          if (check_done) begin
            if (check_fail) begin
              commit_reg <= C_IDLE;
              error_reg  <= 1'b1;
              cause_reg  <= check_cause;
              fail_reg   <= 1'b1;
            end else begin
              commit_reg  <= C_PENDING;
              pending_reg <= 1'b1;
            end
          end
        end
        C_PENDING: begin
          if (swap_go) begin
            commit_reg      <= C_SWAP;
            commit_swap_reg <= 1'b1;
          end
        end
        C_SWAP: begin
          commit_reg  <= C_REDERIVE;
          pending_reg <= 1'b0;
        end
        C_REDERIVE: begin
          if (!rederive_busy) begin
            commit_reg  <= C_RELEASE;
            release_reg <= 1'b1;
          end
        end
        default: begin
          commit_reg <= C_IDLE;
        end
      endcase
    end
  end

  assign commit_req     = pending_reg;
  assign commit_swap    = commit_swap_reg;
  assign commit_release = release_reg;
  assign cfg_pending    = pending_reg;
  assign cfg_busy       = (commit_reg != C_IDLE);
  assign cfg_error      = error_reg;
  assign cfg_cause      = cause_reg;
  assign cfg_done       = commit_swap_reg;
  assign cfg_fail       = fail_reg;

  // DRAIN CANDIDATES
  // Three registered steps: candidate bits, first per group of 16, first group.
  reg     [     NLINK-1:0] candidate_reg;
  reg     [    NGROUP-1:0] group_any_reg;
  reg     [  NGROUP*4-1:0] group_first_reg;
  reg                      found_reg;
  reg     [`KD_LINK_W-1:0] found_link_reg;

  integer                  group;
  integer                  bit_index;
  reg     [    NGROUP-1:0] group_any;
  reg     [  NGROUP*4-1:0] group_first;

  always @* begin
    group_any   = {NGROUP{1'b0}};
    group_first = {(NGROUP * 4) {1'b0}};
    for (group = 0; group < NGROUP; group = group + 1) begin
      for (bit_index = GROUP - 1; bit_index >= 0; bit_index = bit_index - 1) begin
        if (candidate_reg[GROUP*group+bit_index]) begin
          group_any[group]        = 1'b1;
          group_first[4*group+:4] = bit_index[3:0];
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      candidate_reg   <= {NLINK{1'b0}};
      group_any_reg   <= {NGROUP{1'b0}};
      group_first_reg <= {(NGROUP * 4) {1'b0}};
    end else begin
      candidate_reg   <= draining_vec & ~await_vec & ~busy_vec & ~pending_vec;
      group_any_reg   <= group_any;
      group_first_reg <= group_first;
    end
  end

  integer group_pick;
  reg [GROUP_W-1:0] first_group;

  always @* begin
    first_group = {GROUP_W{1'b0}};
    for (group_pick = NGROUP - 1; group_pick >= 0; group_pick = group_pick - 1) begin
      if (group_any_reg[group_pick]) begin
        first_group = group_pick[GROUP_W-1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      found_reg      <= 1'b0;
      found_link_reg <= {`KD_LINK_W{1'b0}};
    end else begin
      found_reg      <= |group_any_reg;
      found_link_reg <= {first_group, group_first_reg[4*first_group+:4]};
    end
  end

  // DRAIN SEQUENCE
  // A link whose drain has finished stays DRAINING until kd_disc takes its DEREGISTER request,
  // which waits while CTRL.ENABLE is 0 or the discovery port is busy. The state write, the
  // DRAIN_DONE count and the take are one clock, so the record carries the ONU and LLID that
  // the drained link held: a commit that changes them fails while the link is not FREE.
  reg [1:0] drain_reg;
  reg [`KD_LINK_W-1:0] drain_link_reg;

  // The candidate bits are a few clocks old, so the link is checked again in every clock of the
  // request. A drain write never goes out in a swap clock, where the commit transitions own the
  // state.
  wire still_drainable = draining_vec[drain_link_reg] & ~await_vec[drain_link_reg] &
      ~busy_vec[drain_link_reg] & ~pending_vec[drain_link_reg];
  wire drain_write = drain_valid & drain_ready;
  wire event_accept = evt_valid & evt_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      drain_reg      <= D_SCAN;
      drain_link_reg <= {`KD_LINK_W{1'b0}};
    end else begin
      case (drain_reg)
        D_SCAN: begin
          if (found_reg) begin
            drain_reg      <= D_WRITE;
            drain_link_reg <= found_link_reg;
          end
        end
        D_WRITE: begin
          if (drain_write) begin
            drain_reg <= D_NOTIFY;
          end else if (!still_drainable && !commit_swap_reg) begin
            drain_reg <= D_SCAN;
          end
        end
        default: begin
          if (event_accept) begin
            drain_reg <= D_SCAN;
          end
        end
      endcase
    end
  end

  assign st_wr_valid = drain_write;
  assign st_wr_link  = drain_link_reg;
  assign st_wr_from  = `KD_ST_DRAINING;
  assign st_wr_to    = `KD_ST_FREE;
  assign drain_valid = (drain_reg == D_WRITE) & still_drainable & ~commit_swap_reg;
  assign drain_link  = drain_link_reg;
  assign evt_valid   = drain_reg == D_NOTIFY;
  assign evt_data    = {`KD_EVC_DRAIN_DONE, 4'd0, 16'd0, drain_link_reg};

  // UNBLOCK
  reg                 ctx_unblock_valid_reg;
  reg [`KD_ONU_W-1:0] ctx_unblock_onu_reg;
  reg                 start_all_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ctx_unblock_valid_reg <= 1'b0;
      ctx_unblock_onu_reg   <= {`KD_ONU_W{1'b0}};
      start_all_reg         <= 1'b0;
    end else begin
      ctx_unblock_valid_reg <= unblock_valid;
      if (unblock_valid) begin
        ctx_unblock_onu_reg <= unblock_onu;
      end
      start_all_reg <= ctx_unblock_valid_reg;
    end
  end

  assign ctx_unblock_valid = ctx_unblock_valid_reg;
  assign ctx_unblock_onu = ctx_unblock_onu_reg;
  assign rp_start_all = start_all_reg;

  // COUNTERS
  assign cnt_inc = ({{(`KD_NCNT - 1) {1'b0}}, commit_swap_reg} << `KD_C_COMMIT) |
      ({{(`KD_NCNT - 1) {1'b0}}, fail_reg} << `KD_C_COMMIT_ERR) |
      ({{(`KD_NCNT - 1) {1'b0}}, drain_write} << `KD_C_DRAIN_DONE);

endmodule
