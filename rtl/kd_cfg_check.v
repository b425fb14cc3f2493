// Commit-time validation of the shadow configuration.
`include "kd_defs.vh"

module kd_cfg_check #(
    parameter NLINK  = `KD_NLINK,
    parameter FRAMED = 0
) (
    input wire clk,
    input wire rst_n,

    input  wire                      start,
    input  wire [     `KD_GP_VW-1:0] gp_shadow,
    input  wire [     `KD_GP_VW-1:0] gp_active,
    input  wire [NLINK*`KD_ST_W-1:0] st_vec,
    input  wire [         NLINK-1:0] en_shadow_vec,
    input  wire [         NLINK-1:0] draining_vec,
    output reg                       done,
    output reg                       fail,
    output reg  [      `KD_CE_W-1:0] cause,
    output wire [         NLINK-1:0] rekey_vec,      // level-table key changed

    // CONTEXT ACCESS
    output wire                  aux_valid,
    input  wire                  aux_ready,
    output wire [ `KD_TGT_W-1:0] aux_tgt,
    output wire                  aux_write,
    output wire                  aux_active,
    output wire [`KD_LINK_W-1:0] aux_index,
    output wire [`KD_AUX_DW-1:0] aux_wdata,
    input  wire                  aux_rvalid,
    input  wire [`KD_AUX_DW-1:0] aux_rdata
);

  localparam SUM_W = 34;
  localparam IDX_W = `KD_LINK_W + 1;
  localparam QUEUE_DEPTH = 8;
  localparam QUEUE_CW = 4;
  localparam TAG_W = 3 + `KD_LINK_W;

  // READ KINDS
  localparam [1:0] K_LC_SHADOW = 2'd0;
  localparam [1:0] K_LC_ACTIVE = 2'd1;
  localparam [1:0] K_ONU = 2'd2;

  // WALK STATES
  localparam [2:0] W_IDLE = 3'd0;
  localparam [2:0] W_SCAN = 3'd1;
  localparam [2:0] W_ACTIVE = 3'd2;
  localparam [2:0] W_FLUSH = 3'd3;
  localparam [2:0] W_SUM = 3'd4;
  localparam [2:0] W_DECIDE = 3'd5;

  // SHADOW GLOBALS
  wire [`KD_MODE_W-1:0] mode = `KD_GP(gp_shadow, `KD_GP_MODE, `KD_MODE_W);
  wire [   `KD_Q_W-1:0] gmax = `KD_GP(gp_shadow, `KD_GP_GMAX, `KD_Q_W);
  wire [   `KD_Q_W-1:0] budget = `KD_GP(gp_shadow, `KD_GP_BUDGET, `KD_Q_W);
  wire [   `KD_Q_W-1:0] min_grant = `KD_GP(gp_shadow, `KD_GP_MIN_GRANT, `KD_Q_W);
  wire [          15:0] gate_lead = `KD_GP(gp_shadow, `KD_GP_GATE_LEAD, 16);
  wire [          15:0] mac_margin = `KD_GP(gp_shadow, `KD_GP_MAC_MARGIN, 16);
  wire [`KD_TIME_W-1:0] lookahead = `KD_GP(gp_shadow, `KD_GP_LOOKAHEAD, `KD_TIME_W);
  wire [ `KD_RTT_W-1:0] rtt_min = `KD_GP(gp_shadow, `KD_GP_RTT_MIN, `KD_RTT_W);
  wire [ `KD_RTT_W-1:0] rtt_max = `KD_GP(gp_shadow, `KD_GP_RTT_MAX, `KD_RTT_W);
  wire [`KD_TIME_W-1:0] disc_period = `KD_GP(gp_shadow, `KD_GP_DISC_PERIOD, `KD_TIME_W);
  wire [          15:0] disc_oh = `KD_GP(gp_shadow, `KD_GP_DISC_OH, 16);
  wire [          15:0] disc_spread = `KD_GP(gp_shadow, `KD_GP_DISC_SPREAD, 16);
  wire [          23:0] frame_len = `KD_GP(gp_shadow, `KD_GP_FRAME_LEN, 24);
  wire [          15:0] map_lead = `KD_GP(gp_shadow, `KD_GP_MAP_LEAD, 16);
  wire                  tiered = (mode == `KD_MODE_TIERED);

  // ACTIVE GLOBALS
  wire [`KD_MODE_W-1:0] mode_active = `KD_GP(gp_active, `KD_GP_MODE, `KD_MODE_W);
  wire [   `KD_Q_W-1:0] min_grant_active = `KD_GP(gp_active, `KD_GP_MIN_GRANT, `KD_Q_W);
  wire                  tiered_active = (mode_active == `KD_MODE_TIERED);

  // GLOBAL CHECKS
  // Shadow writes wait while a commit runs, so these are stable for the whole walk.
  reg                   mode_bad_reg;
  reg                   rtt_bad_reg;
  reg                   gmax_bad_reg;
  reg                   margin_bad_reg;
  reg  [   `KD_Q_W-1:0] limited_base_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      mode_bad_reg     <= 1'b0;
      rtt_bad_reg      <= 1'b0;
      gmax_bad_reg     <= 1'b0;
      margin_bad_reg   <= 1'b0;
      limited_base_reg <= {`KD_Q_W{1'b0}};
    end else begin
      mode_bad_reg     <= (mode == 2'd3);
      rtt_bad_reg      <= (rtt_min > rtt_max);
      gmax_bad_reg     <= (gmax > budget);
      margin_bad_reg   <= ({1'b0, mac_margin} + `KD_TL_OUT_LAT_TQ) > {1'b0, gate_lead};
      limited_base_reg <= (gmax > min_grant) ? gmax : min_grant;
    end
  end

  // FRAMED BUILD CHECKS
  // The 16 TQ beyond RTT_MAX + MAC_MARGIN cover a close that comes late while the timeline hands
  // over a window.
  reg         map_lead_bad_reg;
  reg         frame_len_bad_reg;
  wire [17:0] map_need = {2'b00, rtt_max} + {2'b00, mac_margin} + 18'd16;

  always @(posedge clk) begin
    if (!rst_n) begin
      map_lead_bad_reg  <= 1'b0;
      frame_len_bad_reg <= 1'b0;
    end else begin
      map_lead_bad_reg  <= (FRAMED != 0) && ({2'b00, map_lead} < map_need);
      frame_len_bad_reg <= (FRAMED != 0) && ({8'd0, frame_len} < `KD_FRAME_LEN_MIN);
    end
  end

  // WALK
  reg  [           2:0] walk_reg;
  reg  [     IDX_W-1:0] index_reg;
  reg  [`KD_LINK_W-1:0] active_link_reg;
  reg  [           1:0] final_step_reg;

  wire [`KD_LINK_W-1:0] link = index_reg[`KD_LINK_W-1:0];
  wire                  link_enabled = en_shadow_vec[link];
  wire                  link_not_free = (st_vec[link*`KD_ST_W+:`KD_ST_W] != `KD_ST_FREE);

  // REQUEST SLOT
  reg                   req_valid_reg;
  reg  [ `KD_TGT_W-1:0] req_tgt_reg;
  reg                   req_active_reg;
  reg  [`KD_LINK_W-1:0] req_index_reg;
  reg  [     TAG_W-1:0] req_tag_reg;  // read kind, link enable and link

  // Tags of outstanding reads and the ONU reads still to issue
  wire                  tag_push = aux_valid & aux_ready;
  wire                  tag_pop;
  wire [     TAG_W-1:0] tag_head;
  wire [  QUEUE_CW-1:0] tag_count;
  wire                  tag_full;
  wire                  tag_empty;
  wire                  onu_push;
  wire [ `KD_ONU_W-1:0] onu_push_index;
  wire                  onu_pop;
  wire [ `KD_ONU_W-1:0] onu_head;
  wire [  QUEUE_CW-1:0] onu_count;
  wire                  onu_full;
  wire                  onu_empty;

  // Each shadow read in flight can add one ONU read, so the walk pauses well before a queue fills.
  wire                  slot_free = ~req_valid_reg | aux_ready;
  wire                  room = ({1'b0, tag_count} + {1'b0, onu_count} + req_valid_reg) < 5'd5;
  wire                  issue_onu = slot_free & ~onu_empty;
  wire                  issue_active = slot_free & onu_empty & (walk_reg == W_ACTIVE);
  wire                  scan_hit = (walk_reg == W_SCAN) & (link_enabled | link_not_free);
  wire                  issue_shadow = slot_free & onu_empty & scan_hit & room;
  wire                  scan_step = (walk_reg == W_SCAN) & (~scan_hit | issue_shadow);

  assign onu_pop = issue_onu;

  // The room test keeps both queues from filling, so their full flags are not needed here.
  wire unused_full = tag_full | onu_full;

  always @(posedge clk) begin
    if (!rst_n) begin
      req_valid_reg  <= 1'b0;
      req_tgt_reg    <= `KD_TGT_LINKCFG;
      req_active_reg <= 1'b0;
      req_index_reg  <= {`KD_LINK_W{1'b0}};
      req_tag_reg    <= {TAG_W{1'b0}};
    end else if (slot_free) begin
      req_valid_reg <= issue_onu | issue_active | issue_shadow;
      if (issue_onu) begin
        req_tgt_reg    <= `KD_TGT_ONU;
        req_active_reg <= 1'b0;
        req_index_reg  <= {1'b0, onu_head};
        req_tag_reg    <= {K_ONU, 1'b0, {`KD_LINK_W{1'b0}}};
      end else if (issue_active) begin
        req_tgt_reg    <= `KD_TGT_LINKCFG;
        req_active_reg <= 1'b1;
        req_index_reg  <= active_link_reg;
        req_tag_reg    <= {K_LC_ACTIVE, 1'b0, active_link_reg};
      end else begin
        req_tgt_reg    <= `KD_TGT_LINKCFG;
        req_active_reg <= 1'b0;
        req_index_reg  <= link;
        req_tag_reg    <= {K_LC_SHADOW, link_enabled, link};
      end
    end
  end

  assign aux_valid  = req_valid_reg;
  assign aux_tgt    = req_tgt_reg;
  assign aux_write  = 1'b0;
  assign aux_active = req_active_reg;
  assign aux_index  = req_index_reg;
  assign aux_wdata  = {`KD_AUX_DW{1'b0}};

  kd_fifo #(
      .DEPTH(QUEUE_DEPTH),
      .WIDTH(TAG_W)
  ) u_tag_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (tag_push),
      .push_data(req_tag_reg),
      .pop      (tag_pop),
      .head_data(tag_head),
      .count    (tag_count),
      .full     (tag_full),
      .empty    (tag_empty)
  );

  kd_fifo #(
      .DEPTH(QUEUE_DEPTH),
      .WIDTH(`KD_ONU_W)
  ) u_onu_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (onu_push),
      .push_data(onu_push_index),
      .pop      (onu_pop),
      .head_data(onu_head),
      .count    (onu_count),
      .full     (onu_full),
      .empty    (onu_empty)
  );

  // RESPONSE STAGE 1
  assign tag_pop = aux_rvalid;

  reg                  s1_valid_reg;
  reg [           1:0] s1_kind_reg;
  reg                  s1_enabled_reg;
  reg [`KD_LINK_W-1:0] s1_link_reg;
  reg [`KD_AUX_DW-1:0] s1_data_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg   <= 1'b0;
      s1_kind_reg    <= K_LC_SHADOW;
      s1_enabled_reg <= 1'b0;
      s1_link_reg    <= {`KD_LINK_W{1'b0}};
      s1_data_reg    <= {`KD_AUX_DW{1'b0}};
    end else begin
      s1_valid_reg <= aux_rvalid;
      if (aux_rvalid) begin
        s1_kind_reg    <= tag_head[TAG_W-1-:2];
        s1_enabled_reg <= tag_head[`KD_LINK_W];
        s1_link_reg    <= tag_head[`KD_LINK_W-1:0];
        s1_data_reg    <= aux_rdata;
      end
    end
  end

  wire unused_fields = ^{
    s1_data_reg[`KD_LC_RECIP_LO], s1_data_reg[`KD_LC_RECIP_HI], gp_shadow, gp_active
  };
  wire s1_shadow = s1_valid_reg & (s1_kind_reg == K_LC_SHADOW);
  wire s1_active = s1_valid_reg & (s1_kind_reg == K_LC_ACTIVE);
  wire s1_onu = s1_valid_reg & (s1_kind_reg == K_ONU);
  wire s1_counted = s1_shadow & s1_enabled_reg;

  assign onu_push       = s1_counted;
  assign onu_push_index = s1_data_reg[`KD_LC_ONU];

  // RESPONSE STAGE 2
  reg                  weight_bad_reg;
  reg                  rebind_bad_reg;
  reg                  fa_bad_reg;
  reg [ `KD_ONU_W-1:0] bind_onu_reg;
  reg [`KD_LLID_W-1:0] bind_llid_reg;
  reg                  s2_link_reg;
  reg                  s2_onu_reg;
  reg [     `KD_Q_W:0] s2_fa_reg;
  reg [   `KD_Q_W-1:0] s2_peak_reg;
  reg [          16:0] s2_laser_reg;
  reg [          16:0] s2_frame_reg;
  reg [          15:0] s2_guard_reg;

  always @(posedge clk) begin
    if (!rst_n || start) begin
      weight_bad_reg <= 1'b0;
      rebind_bad_reg <= 1'b0;
      bind_onu_reg   <= {`KD_ONU_W{1'b0}};
      bind_llid_reg  <= {`KD_LLID_W{1'b0}};
      s2_link_reg    <= 1'b0;
      s2_onu_reg     <= 1'b0;
      s2_fa_reg      <= {(`KD_Q_W + 1) {1'b0}};
      s2_peak_reg    <= {`KD_Q_W{1'b0}};
      s2_laser_reg   <= 17'd0;
      s2_frame_reg   <= 17'd0;
      s2_guard_reg   <= 16'd0;
    end else begin
      s2_link_reg <= s1_counted;
      s2_onu_reg  <= s1_onu;
      if (s1_counted && s1_data_reg[`KD_LC_WEIGHT] == {`KD_WEIGHT_W{1'b0}}) begin
        weight_bad_reg <= 1'b1;
      end
      if (s1_shadow) begin
        bind_onu_reg  <= s1_data_reg[`KD_LC_ONU];
        bind_llid_reg <= s1_data_reg[`KD_LC_LLID];
      end
      if (s1_active && (s1_data_reg[`KD_LC_ONU] != bind_onu_reg ||
                        s1_data_reg[`KD_LC_LLID] != bind_llid_reg)) begin
        rebind_bad_reg <= 1'b1;
      end
      if (s1_counted) begin
        s2_fa_reg   <= {1'b0, s1_data_reg[`KD_LC_F]} + {1'b0, s1_data_reg[`KD_LC_A]};
        s2_peak_reg <= s1_data_reg[`KD_LC_P];
      end
      if (s1_onu) begin
        s2_laser_reg <= {1'b0, s1_data_reg[`KD_OP_LON]} + {1'b0, s1_data_reg[`KD_OP_SYNC]};
        s2_frame_reg <= {1'b0, s1_data_reg[`KD_OP_RPT]} + {1'b0, s1_data_reg[`KD_OP_LOFF]};
        s2_guard_reg <= s1_data_reg[`KD_OP_GUARD];
      end
    end
  end

  // RESPONSE STAGE 3
  // Outside tiered mode F and A count as zero, so the base is MIN_GRANT.
  reg             s3_link_reg;
  reg             s3_onu_reg;
  reg [`KD_Q_W:0] s3_base_reg;
  reg [     18:0] s3_overhead_reg;

  always @(posedge clk) begin
    if (!rst_n || start) begin
      fa_bad_reg      <= 1'b0;
      s3_link_reg     <= 1'b0;
      s3_onu_reg      <= 1'b0;
      s3_base_reg     <= {(`KD_Q_W + 1) {1'b0}};
      s3_overhead_reg <= 19'd0;
    end else begin
      s3_link_reg <= s2_link_reg;
      s3_onu_reg  <= s2_onu_reg;
      if (s2_link_reg) begin
        if (tiered && s2_peak_reg != {`KD_Q_W{1'b0}} && s2_fa_reg > {1'b0, s2_peak_reg}) begin
          fa_bad_reg <= 1'b1;
        end
        if (tiered && s2_fa_reg > {1'b0, min_grant}) begin
          s3_base_reg <= s2_fa_reg;
        end else begin
          s3_base_reg <= {1'b0, min_grant};
        end
      end
      if (s2_onu_reg) begin
        s3_overhead_reg <= {2'b00, s2_laser_reg} + {2'b00, s2_frame_reg} + {3'b000, s2_guard_reg};
      end
    end
  end

  // KEY CHANGE
  // The active read of a link follows its shadow read, so the shadow key is
  // held until then. F, A and P count as zero outside tiered mode.
  reg [`KD_WEIGHT_W-1:0] key_weight_reg;
  reg key_enable_reg;
  reg [`KD_Q_W-1:0] key_fixed_reg;
  reg [`KD_Q_W-1:0] key_assured_reg;
  reg [`KD_Q_W-1:0] key_peak_reg;
  reg key_valid_reg;
  reg key_change_reg;
  reg [`KD_LINK_W-1:0] key_link_reg;
  reg [NLINK-1:0] rekey_reg;

  wire [`KD_Q_W-1:0] old_fixed = tiered_active ? s1_data_reg[`KD_LC_F] : {`KD_Q_W{1'b0}};
  wire [`KD_Q_W-1:0] old_assured = tiered_active ? s1_data_reg[`KD_LC_A] : {`KD_Q_W{1'b0}};
  wire [`KD_Q_W-1:0] old_peak = tiered_active ? s1_data_reg[`KD_LC_P] : {`KD_Q_W{1'b0}};
  wire                    tier_change = (old_fixed != key_fixed_reg) |
      (old_assured != key_assured_reg) | (old_peak != key_peak_reg);
  wire                    floor_change = (min_grant_active != min_grant) &
      ((min_grant_active > old_fixed) | (min_grant > key_fixed_reg));
  wire                    key_change = (s1_data_reg[`KD_LC_WEIGHT] != key_weight_reg) |
      (s1_data_reg[`KD_LC_EN] != key_enable_reg) | tier_change | floor_change;

  always @(posedge clk) begin
    if (s1_shadow) begin
      key_weight_reg  <= s1_data_reg[`KD_LC_WEIGHT];
      key_enable_reg  <= s1_data_reg[`KD_LC_EN];
      key_fixed_reg   <= tiered ? s1_data_reg[`KD_LC_F] : {`KD_Q_W{1'b0}};
      key_assured_reg <= tiered ? s1_data_reg[`KD_LC_A] : {`KD_Q_W{1'b0}};
      key_peak_reg    <= tiered ? s1_data_reg[`KD_LC_P] : {`KD_Q_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      key_valid_reg  <= 1'b0;
      key_change_reg <= 1'b0;
      key_link_reg   <= {`KD_LINK_W{1'b0}};
    end else begin
      key_valid_reg <= s1_active;
      if (s1_active) begin
        key_change_reg <= key_change;
        key_link_reg   <= s1_link_reg;
      end
    end
  end

  // A link the walk does not read in both banks counts as changed.
  always @(posedge clk) begin
    if (!rst_n || start) begin
      rekey_reg <= {NLINK{1'b1}};
    end else if (key_valid_reg) begin
      rekey_reg[key_link_reg] <= key_change_reg;
    end
  end

  assign rekey_vec = rekey_reg;

  // SUMS
  reg [SUM_W-1:0] base_sum_reg;
  reg [SUM_W-1:0] limited_sum_reg;
  reg [SUM_W-1:0] overhead_sum_reg;

  always @(posedge clk) begin
    if (!rst_n || start) begin
      base_sum_reg     <= {SUM_W{1'b0}};
      limited_sum_reg  <= {SUM_W{1'b0}};
      overhead_sum_reg <= {SUM_W{1'b0}};
    end else begin
      if (s3_link_reg) begin
        base_sum_reg    <= base_sum_reg + {{(SUM_W - `KD_Q_W - 1) {1'b0}}, s3_base_reg};
        limited_sum_reg <= limited_sum_reg + {{(SUM_W - `KD_Q_W) {1'b0}}, limited_base_reg};
      end
      if (s3_onu_reg) begin
        overhead_sum_reg <= overhead_sum_reg + {{(SUM_W - 19) {1'b0}}, s3_overhead_reg};
      end
    end
  end

  // LOOKAHEAD BOUND
  // GATE_LEAD + RTT_MAX + B + overheads, plus the discovery span when discovery runs
  reg  [SUM_W-1:0] lead_reg;
  reg  [SUM_W-1:0] span_reg;
  reg  [SUM_W-1:0] disc_reg;
  reg  [SUM_W-1:0] part_reg;
  reg  [SUM_W-1:0] need_reg;
  wire [SUM_W-1:0] budget_wide = {{(SUM_W - `KD_Q_W) {1'b0}}, budget};

  always @(posedge clk) begin
    if (!rst_n) begin
      lead_reg <= {SUM_W{1'b0}};
      span_reg <= {SUM_W{1'b0}};
      disc_reg <= {SUM_W{1'b0}};
      part_reg <= {SUM_W{1'b0}};
      need_reg <= {SUM_W{1'b0}};
    end else begin
      lead_reg <= {{(SUM_W - 17) {1'b0}}, {1'b0, gate_lead} + {1'b0, rtt_max}};
      span_reg <= overhead_sum_reg + budget_wide;
      if (disc_period == {`KD_TIME_W{1'b0}}) begin
        disc_reg <= {SUM_W{1'b0}};
      end else begin
        disc_reg <= {
          {(SUM_W - 18) {1'b0}},
          {2'b00, rtt_max - rtt_min} + {2'b00, disc_oh} + {2'b00, disc_spread}
        };
      end
      part_reg <= lead_reg + disc_reg;
      need_reg <= part_reg + span_reg;
    end
  end

  // WALK CONTROL
  wire pipe_empty = ~req_valid_reg & tag_empty & onu_empty & ~s1_valid_reg & ~s2_link_reg &
      ~s2_onu_reg & ~s3_link_reg & ~s3_onu_reg & ~key_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      walk_reg        <= W_IDLE;
      index_reg       <= {IDX_W{1'b0}};
      active_link_reg <= {`KD_LINK_W{1'b0}};
      final_step_reg  <= 2'd0;
    end else begin
      case (walk_reg)
        W_IDLE: begin
          if (start) begin
            walk_reg  <= W_SCAN;
            index_reg <= {IDX_W{1'b0}};
          end
        end
        W_SCAN: begin
          if (scan_step) begin
            index_reg <= index_reg + 1'b1;
            if (issue_shadow && link_not_free) begin
              walk_reg        <= W_ACTIVE;
              active_link_reg <= link;
            end else if (index_reg == NLINK - 1) begin
              walk_reg <= W_FLUSH;
            end
          end
        end
        W_ACTIVE: begin
          if (issue_active) begin
            walk_reg <= (index_reg == NLINK) ? W_FLUSH : W_SCAN;
          end
        end
        W_FLUSH: begin
          final_step_reg <= 2'd0;
          if (pipe_empty) begin
            walk_reg <= W_SUM;
          end
        end
        W_SUM: begin
          final_step_reg <= final_step_reg + 1'b1;
          if (final_step_reg == 2'd3) begin
            walk_reg <= W_DECIDE;
          end
        end
        default: begin
          walk_reg <= W_IDLE;
        end
      endcase
    end
  end

  // DRAINING LINKS
  // A drain ends in FREE whatever the link's entry holds, so a commit that enables a DRAINING link
  // fails. The states are taken in the start clock, because no link can enter DRAINING before this
  // commit lands.
  reg draining_bad_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      draining_bad_reg <= 1'b0;
    end else if (start) begin
      draining_bad_reg <= |(draining_vec & en_shadow_vec);
    end
  end

  // VERDICT
  // The first failing check in the order of the cause table is reported.
  wire base_bad = (base_sum_reg > budget_wide);
  wire limited_bad = (mode == `KD_MODE_LIMITED) & (limited_sum_reg > budget_wide);
  wire lookahead_bad = ({{(SUM_W - `KD_TIME_W) {1'b0}}, lookahead} < need_reg);

  always @* begin
    done  = (walk_reg == W_DECIDE);
    fail  = 1'b1;
    cause = `KD_CE_NONE;
    if (mode_bad_reg) begin
      cause = `KD_CE_MODE;
    end else if (rtt_bad_reg) begin
      cause = `KD_CE_RTT_RANGE;
    end else if (gmax_bad_reg) begin
      cause = `KD_CE_GMAX;
    end else if (margin_bad_reg) begin
      cause = `KD_CE_MARGIN;
    end else if (weight_bad_reg) begin
      cause = `KD_CE_WEIGHT;
    end else if (fa_bad_reg) begin
      cause = `KD_CE_FA_PEAK;
    end else if (rebind_bad_reg) begin
      cause = `KD_CE_REBIND;
    end else if (draining_bad_reg) begin
      cause = `KD_CE_DRAINING;
    end else if (base_bad) begin
      cause = `KD_CE_BASE_SUM;
    end else if (limited_bad) begin
      cause = `KD_CE_LIMITED_SUM;
    end else if (lookahead_bad) begin
      cause = `KD_CE_LOOKAHEAD;
    end else if (map_lead_bad_reg) begin
      cause = `KD_CE_MAP_LEAD;
    end else if (frame_len_bad_reg) begin
      cause = `KD_CE_FRAME_LEN;
    end else begin
      fail = 1'b0;
    end
  end

endmodule
