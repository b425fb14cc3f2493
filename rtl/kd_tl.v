// Grant timeline: local MPCP time, SEI and RTT-compensated window placement.
`include "kd_defs.vh"

module kd_tl #(
    parameter FRAMED = 0
) (
    input wire clk,
    input wire rst_n,

    // MPCP TIMEBASE
    input  wire                  mpcp_tick,
    input  wire                  mpcp_load,
    input  wire [`KD_TIME_W-1:0] mpcp_load_time,
    output wire [`KD_TIME_W-1:0] now,

    // PARAMETERS
    // Only the bank bit of the epoch and five parameters are read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`KD_EPOCH_W-1:0] epoch,
    input wire [  `KD_GP_VW-1:0] gp_bank0,
    input wire [  `KD_GP_VW-1:0] gp_bank1,
    /* verilator lint_on UNUSEDSIGNAL */

    // GRANT REQUESTS
    input  wire                s_grant_valid,
    output wire                s_grant_ready,
    input  wire [`KD_GR_W-1:0] s_grant_data,
    input  wire                s_disc_valid,
    output wire                s_disc_ready,
    input  wire [`KD_GR_W-1:0] s_disc_data,

    // QUEUED GATES
    output wire                m_gq_valid,
    input  wire                m_gq_ready,
    output wire [`KD_QG_W-1:0] m_gq_data,

    // PLACED WINDOWS
    output wire                 pw_valid,
    input  wire                 pw_ready,
    output wire [ `KD_PW_W-1:0] pw_data,
    output wire [`KD_RTT_W-1:0] pw_rtt_max, // RTT_MAX of the placement clock, beside pw_data

    // FROM THE GATE QUEUE
    input wire                cx_valid,
    input wire [`KD_CX_W-1:0] cx_data,
    input wire                pr_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`KD_PR_W-1:0] pr_data,   // grant not read
    /* verilator lint_on UNUSEDSIGNAL */

    // RECLAIMED WINDOWS
    output wire                rc_valid,
    output wire [`KD_CX_W-1:0] rc_data,

    // FRAMES AND MAP QUEUE
    input  wire                  ft_run,
    input  wire [  `KD_FT_W-1:0] ft,
    output wire                  close_hold,
    output wire [`KD_TIME_W-1:0] wr_frame,
    input  wire                  msg_room,
    output wire                  m_mq_valid,
    input  wire                  m_mq_ready,
    output wire [  `KD_MQ_W-1:0] m_mq_data,

    // LINK WINDOW FOR THE REPORT CHECK
    output wire                lw_valid,
    output wire [`KD_PW_W-1:0] lw_data,

    // STATUS
    output wire                   tl_restart,
    output wire                   rq_end_valid,
    output wire [`KD_EPOCH_W-1:0] rq_end_epoch,
    output wire                   evt_valid,
    input  wire                   evt_ready,
    output wire [           31:0] evt_data,
    output wire                   irq_overlap,
    output wire [   `KD_NCNT-1:0] cnt_inc
);

  localparam TW = `KD_TIME_W;
  localparam LEN_W = `KD_Q_W + 2;

  // SEQUENCER STATES
  localparam [3:0] ST_IDLE = 4'd0;
  localparam [3:0] ST_SNAP = 4'd1;
  localparam [3:0] ST_SUM = 4'd2;
  localparam [3:0] ST_REACH = 4'd3;
  localparam [3:0] ST_START = 4'd4;
  localparam [3:0] ST_END = 4'd5;
  localparam [3:0] ST_COMMIT = 4'd6;
  localparam [3:0] ST_EMIT = 4'd7;
  localparam [3:0] ST_PART = 4'd8;  // framed build, window parts with kd_tl_part

  localparam [TW-1:0] OUT_LAT = `KD_TL_OUT_LAT_TQ;

  // LOCAL TIME
  reg [TW-1:0] now_reg;

  always @(posedge clk) begin
    if (!rst_n) now_reg <= {TW{1'b0}};
    else if (mpcp_load) now_reg <= mpcp_load_time;
    else if (mpcp_tick) now_reg <= now_reg + 1'b1;
  end

  assign now = now_reg;

  // TIMELINE STATE
  reg [3:0] state_reg;
  reg [TW-1:0] sei_reg;
  reg tail_valid_reg;
  reg tail_gate_reg;  // tail window is a GATE and can lead a bundle
  reg [`KD_ONU_W-1:0] tail_onu_reg;
  reg [TW-1:0] tail_end_reg;
  reg [TW-1:0] tail_clear_reg;  // tail end plus its laser-off and guard
  reg [`KD_LINK_W-1:0] tail_lead_link_reg;
  reg [`KD_SERIAL_W-1:0] tail_lead_serial_reg;
  reg [TW-1:0] tail_lead_deadline_reg;
  reg [`KD_RTT_W-1:0] tail_lead_rtt_reg;  // round-trip time the bundle leader was placed with
  reg tail_lead_presented_reg;
  reg [TW-1:0] load_gap_reg;  // SEI ahead of now at the last time load

  // SPACING BOUND
  reg [TW-1:0] ring_reach_reg[0:7];  // latest E + T up to each of the last eight windows
  reg [TW-1:0] newest_reach_reg;  // copy of the entry written last
  reg [7:0] ring_live_reg;
  reg [2:0] ring_next_reg;  // next entry written, the oldest once all eight are live
  reg [2:0] ring_sweep_reg;
  reg [15:0] tolerance_reg;  // RX_TOLERANCE of the placement clock
  reg [`KD_RTT_W-1:0] rtt_max_reg;  // RTT_MAX of the placement clock
  reg [TW-1:0] bound_reg;
  reg bound_valid_reg;

  // SAVED BEFORE THE LAST WINDOW
  reg last_valid_reg;
  reg [`KD_GT_W-1:0] last_type_reg;
  reg [`KD_LINK_W-1:0] last_link_reg;
  reg [`KD_SERIAL_W-1:0] last_serial_reg;
  reg [TW-1:0] saved_sei_reg;
  reg saved_valid_reg;
  reg saved_gate_reg;
  reg [`KD_ONU_W-1:0] saved_onu_reg;
  reg [TW-1:0] saved_end_reg;
  reg [TW-1:0] saved_clear_reg;
  reg [`KD_LINK_W-1:0] saved_lead_link_reg;
  reg [`KD_SERIAL_W-1:0] saved_lead_serial_reg;
  reg [TW-1:0] saved_lead_deadline_reg;
  reg [`KD_RTT_W-1:0] saved_lead_rtt_reg;
  reg saved_lead_presented_reg;

  // REQUEST
  reg req_from_grant_reg;
  reg req_message_reg;
  reg [`KD_GT_W-1:0] req_type_reg;
  reg [`KD_LINK_W-1:0] req_link_reg;
  reg [`KD_ONU_W-1:0] req_onu_reg;
  reg [`KD_LLID_W-1:0] req_llid_reg;
  reg [`KD_SERIAL_W-1:0] req_serial_reg;
  reg [`KD_EPOCH_W-1:0] req_epoch_reg;
  reg [`KD_CYCLE_W-1:0] req_cycle_reg;
  reg [`KD_Q_W-1:0] req_grant_reg;
  reg [`KD_RTT_W-1:0] req_rtt_reg;
  reg req_bundle_reg;
  reg [`KD_OH_W-1:0] laser_on_reg;
  reg [`KD_OH_W-1:0] sync_reg;
  reg [`KD_OH_W-1:0] report_reg;
  reg [`KD_OH_W-1:0] laser_off_reg;
  reg [`KD_OH_W-1:0] guard_reg;
  reg [15:0] gate_lead_reg;
  reg [15:0] mac_margin_reg;
  reg [TW-1:0] lookahead_reg;

  // PLACEMENT PIPELINE
  reg [TW-1:0] now_snap_reg;
  reg [TW-1:0] t_reg;
  reg presented_reg;
  reg lead_ok_reg;
  reg [`KD_OH_W:0] start_ovh_reg;
  reg [LEN_W-1:0] data_len_reg;
  reg [`KD_OH_W:0] clear_ovh_reg;
  reg [TW-1:0] reach_reg;
  reg [LEN_W-1:0] len_lead_reg;
  reg [TW-1:0] floor_reg;  // later of SEI and the bound
  reg tail_bound_ok_reg;
  reg [TW-1:0] start_reg;
  reg [TW-1:0] lead_start_reg;  // start had the window been a leader
  reg follower_reg;
  reg timeline_set_reg;
  reg [TW-1:0] end_reg;
  reg [TW-1:0] end_tol_reg;  // E + T
  reg [TW-1:0] xmit_reg;
  reg hold_reg;
  reg overlap_reg;

  // OUTPUTS
  reg [`KD_QG_W-1:0] qg_reg;
  reg [`KD_PW_W-1:0] pw_reg;
  reg pw_pending_reg;
  reg restart_reg;
  reg overlap_pulse_reg;
  reg evt_valid_reg;
  reg [`KD_LINK_W-1:0] evt_link_reg;
  reg rc_valid_reg;
  reg [`KD_CX_W-1:0] rc_reg;

  // PARAMETER BANKS
  /* verilator lint_off UNUSEDSIGNAL */
  // A message waits on s_disc while kd_map has no room for it, and grants pass it.
  wire [`KD_GT_W-1:0] disc_type = s_disc_data[`KD_GR_TYPE];
  wire disc_blocked = (FRAMED != 0) & ~msg_room &
      ((disc_type == `KD_GT_REGISTER) | (disc_type == `KD_GT_DEREGISTER));
  wire disc_pick = s_disc_valid & ~disc_blocked;
  wire grant_pick = s_grant_valid & ~disc_pick;
  wire [`KD_GR_W-1:0] in_data = disc_pick ? s_disc_data : s_grant_data;
  wire [`KD_EPOCH_W-1:0] grant_epoch = s_grant_data[`KD_GR_EPOCH];
  wire in_bank = disc_pick ? epoch[0] : grant_epoch[0];
  wire [`KD_GP_VW-1:0] in_params = in_bank ? gp_bank1 : gp_bank0;
  wire [`KD_GP_VW-1:0] cur_params = epoch[0] ? gp_bank1 : gp_bank0;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [15:0] cur_gate_lead = `KD_GP(cur_params, `KD_GP_GATE_LEAD, 16);
  wire [15:0] cur_tolerance = `KD_GP(cur_params, `KD_GP_RX_TOL, 16);
  wire [`KD_RTT_W-1:0] cur_rtt_max = `KD_GP(cur_params, `KD_GP_RTT_MAX, `KD_RTT_W);
  wire [`KD_GT_W-1:0] in_type = in_data[`KD_GR_TYPE];
  wire [`KD_OP_W-1:0] in_op = in_data[`KD_GR_OP];

  // HANDSHAKES
  wire idle = (state_reg == ST_IDLE);
  wire accept = idle & (disc_pick | s_grant_valid);
  wire in_message = (in_type == `KD_GT_REGISTER) | (in_type == `KD_GT_DEREGISTER);

  assign s_disc_ready  = idle & ~disc_blocked;
  assign s_grant_ready = idle & ~disc_pick;

  wire emit = (state_reg == ST_EMIT);

  // A GATE record never reaches the queue before its window is announced. A window
  // still unannounced when time is loaded is withheld and placed again on the new time.
  wire replace = emit & pw_pending_reg & mpcp_load;

  wire poll_pw_valid = emit & pw_pending_reg & ~mpcp_load;
  wire poll_gq_valid = emit & (~pw_pending_reg | pw_ready) & ~replace;
  wire pw_fire = poll_pw_valid & pw_ready;
  wire gq_fire = poll_gq_valid & m_gq_ready;

  // RECLAIM AND PRESENTATION
  // Ranging windows number their serials apart from GATE windows, so a window is
  // identified by its type as well as its link and serial.
  wire reclaim = (FRAMED == 0) & idle & cx_valid & last_valid_reg &
      (cx_data[`KD_CX_TYPE] == last_type_reg) & (cx_data[`KD_CX_LINK] == last_link_reg) &
      (cx_data[`KD_CX_SERIAL] == last_serial_reg);
  wire tail_pr_hit = (FRAMED == 0) & pr_valid & tail_gate_reg &
      (pr_data[`KD_PR_LINK] == tail_lead_link_reg) &
      (pr_data[`KD_PR_SERIAL] == tail_lead_serial_reg);
  wire saved_pr_hit = (FRAMED == 0) & pr_valid & saved_gate_reg &
      (pr_data[`KD_PR_LINK] == saved_lead_link_reg) &
      (pr_data[`KD_PR_SERIAL] == saved_lead_serial_reg);

  // BACKGROUND AGEING
  wire [TW-1:0] sei_ahead = sei_reg - now_reg;
  wire [TW-1:0] saved_sei_behind = saved_sei_reg - now_reg;
  wire [TW-1:0] tail_ahead = tail_end_reg - now_reg;
  wire [TW-1:0] saved_ahead = saved_end_reg - now_reg;
  wire sei_stale = sei_ahead[TW-1];
  wire saved_sei_stale = saved_sei_behind[TW-1];
  wire tail_lost = $signed(tail_ahead) < $signed({16'd0, cur_gate_lead});
  wire saved_lost = $signed(saved_ahead) < $signed({16'd0, cur_gate_lead});

  // SUM STEP
  wire [TW-1:0] lead_slack = tail_lead_deadline_reg - now_snap_reg;

  // REACH STEP
  wire [TW-1:0] bound_over_sei = bound_reg - sei_reg;
  wire [TW-1:0] tail_over_bound = tail_end_reg - bound_reg;
  wire bound_later = bound_valid_reg & ~bound_over_sei[TW-1] & (bound_over_sei != {TW{1'b0}});

  // START STEP
  wire [TW-1:0] floor_diff = floor_reg - reach_reg;
  wire [TW-1:0] tail_diff = tail_end_reg - reach_reg;
  wire floor_later = ~floor_diff[TW-1] & (floor_diff != {TW{1'b0}});
  wire tail_reachable = ~tail_diff[TW-1];
  wire tail_later = tail_reachable & (tail_diff != {TW{1'b0}});
  wire can_follow = req_bundle_reg & (req_type_reg == `KD_GT_GATE) & tail_valid_reg &
      tail_gate_reg & (tail_onu_reg == req_onu_reg) & tail_reachable & lead_ok_reg &
      tail_bound_ok_reg;

  // END STEP
  // A follower is sent with its leader's round-trip time, because the ONU sends the
  // bundle as one burst and a drifted RTT_i would open a gap or an overlap inside it.
  wire [`KD_RTT_W-1:0] bundle_rtt = follower_reg ? tail_lead_rtt_reg : req_rtt_reg;
  wire [LEN_W-1:0] window_len = follower_reg ? data_len_reg : len_lead_reg;
  wire [TW-1:0] ahead = start_reg - now_snap_reg;
  wire [TW-1:0] gap_clear = start_reg - tail_clear_reg;
  wire [TW-1:0] gap_end = start_reg - tail_end_reg;
  wire too_far = $signed({ahead[TW-1], ahead}) > $signed({1'b0, lookahead_reg});
  wire gap_short = follower_reg ? gap_end[TW-1] : gap_clear[TW-1];

  // COMMIT STEP
  wire part_done;
  wire part_retake;
  wire part_hand;
  wire part_follower;
  wire placed_follower = (FRAMED != 0) ? part_follower : follower_reg;
  wire [TW-1:0] part_last_end;
  wire [TW-1:0] part_last_reach;
  wire [TW-1:0] place_end = (FRAMED != 0) ? part_last_end : end_reg;
  wire [TW-1:0] sei_new = place_end + {15'd0, clear_ovh_reg};
  wire [TW-1:0] own_deadline = xmit_reg - {16'd0, mac_margin_reg};
  wire [TW-1:0] deadline = (follower_reg & ~presented_reg) ? tail_lead_deadline_reg : own_deadline;
  wire commit_go = (state_reg == ST_COMMIT) & ~hold_reg & ~overlap_reg & ~mpcp_load;
  wire part_state = (state_reg == ST_PART);
  wire part_window_done = part_state & part_done & (req_type_reg != `KD_GT_REGISTER) &
      (req_type_reg != `KD_GT_DEREGISTER);
  wire place = (FRAMED != 0) ? part_window_done : commit_go;
  wire hand = (FRAMED != 0) & part_hand;

  // The guard waits while the previous OVERLAP event is still offered, so no event is lost.
  wire guard_wait = (state_reg == ST_COMMIT) & ~hold_reg & overlap_reg & evt_valid_reg;
  wire guard_fire = (state_reg == ST_COMMIT) & ~hold_reg & overlap_reg & ~evt_valid_reg &
      ~mpcp_load;

  // SEQUENCER
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
    end else begin
      case (state_reg)
        ST_IDLE: begin
          if (accept) begin
            if (in_message) state_reg <= (FRAMED != 0) ? ST_PART : ST_EMIT;
            else if (mpcp_load) state_reg <= ST_SNAP;
            else state_reg <= ST_SUM;
          end
        end
        ST_SNAP:  state_reg <= mpcp_load ? ST_SNAP : ST_SUM;
        ST_SUM:   state_reg <= mpcp_load ? ST_SNAP : ST_REACH;
        ST_REACH: state_reg <= mpcp_load ? ST_SNAP : ST_START;
        ST_START: state_reg <= mpcp_load ? ST_SNAP : ST_END;
        ST_END:   state_reg <= mpcp_load ? ST_SNAP : ST_COMMIT;
        ST_COMMIT: begin
          if (mpcp_load | hold_reg) state_reg <= ST_SNAP;
          else if (guard_wait) state_reg <= ST_COMMIT;
          else if (overlap_reg) state_reg <= ST_END;
          else state_reg <= (FRAMED != 0) ? ST_PART : ST_EMIT;
        end
        // A message survives a time load, a window part does not.
        ST_PART: begin
          if (part_done) state_reg <= ST_IDLE;
          else if (part_retake | (mpcp_load & ~req_message_reg)) state_reg <= ST_SNAP;
        end
        default: begin
          if (replace) state_reg <= ST_SNAP;
          else if (gq_fire) state_reg <= ST_IDLE;
        end
      endcase
    end
  end

  // REQUEST CAPTURE
  always @(posedge clk) begin
    if (accept) begin
      req_from_grant_reg <= grant_pick;
      req_message_reg <= in_message;
      req_type_reg <= in_type;
      req_link_reg <= in_data[`KD_GR_LINK];
      req_onu_reg <= in_data[`KD_GR_ONU];
      req_llid_reg <= in_data[`KD_GR_LLID];
      req_serial_reg <= in_data[`KD_GR_SERIAL];
      req_epoch_reg <= in_data[`KD_GR_EPOCH];
      req_cycle_reg <= in_data[`KD_GR_CYCLE];
      req_grant_reg <= in_data[`KD_GR_GRANT];
      req_rtt_reg <= in_data[`KD_GR_RTT];
      req_bundle_reg <= in_data[`KD_GR_BUNDLE];
      laser_on_reg <= in_op[`KD_OP_LON];
      sync_reg <= in_op[`KD_OP_SYNC];
      report_reg <= in_op[`KD_OP_RPT];
      laser_off_reg <= in_op[`KD_OP_LOFF];
      guard_reg <= in_op[`KD_OP_GUARD];
      gate_lead_reg <= `KD_GP(in_params, `KD_GP_GATE_LEAD, 16);
      mac_margin_reg <= `KD_GP(in_params, `KD_GP_MAC_MARGIN, 16);
      lookahead_reg <= `KD_GP(in_params, `KD_GP_LOOKAHEAD, 32);
    end
  end

  // PLACEMENT DATAPATH
  always @(posedge clk) begin
    if (accept | (state_reg == ST_SNAP)) begin
      now_snap_reg  <= now_reg;
      tolerance_reg <= cur_tolerance;
      rtt_max_reg   <= cur_rtt_max;
    end

    if (state_reg == ST_SUM) begin
      t_reg <= now_snap_reg + {16'd0, gate_lead_reg};
      presented_reg <= tail_lead_presented_reg;
      lead_ok_reg <= (FRAMED != 0) | tail_lead_presented_reg | ($signed(
          lead_slack
      ) >= $signed(
          OUT_LAT
      ));
      start_ovh_reg <= {1'b0, laser_on_reg} + {1'b0, sync_reg};
      data_len_reg <= {2'd0, req_grant_reg} + {10'd0, report_reg};
      clear_ovh_reg <= {1'b0, laser_off_reg} + {1'b0, guard_reg};
    end

    // The bound is folded into SEI a step ahead, so the start step keeps one compare.
    if (state_reg == ST_REACH) begin
      reach_reg <= t_reg + {16'd0, req_rtt_reg};
      len_lead_reg <= data_len_reg + {{(LEN_W - `KD_OH_W - 1) {1'b0}}, start_ovh_reg};
      floor_reg <= bound_later ? bound_reg : sei_reg;
      tail_bound_ok_reg <= ~bound_valid_reg | ~tail_over_bound[TW-1];
    end

    if (state_reg == ST_START) begin
      follower_reg   <= can_follow;
      lead_start_reg <= floor_later ? floor_reg : reach_reg;
      if (can_follow) begin
        start_reg <= tail_end_reg;
        timeline_set_reg <= tail_later;
      end else begin
        start_reg <= floor_later ? floor_reg : reach_reg;
        timeline_set_reg <= floor_later;
      end
    end else if (guard_fire) begin
      start_reg <= tail_clear_reg;
      lead_start_reg <= tail_clear_reg;
      follower_reg <= 1'b0;
      timeline_set_reg <= 1'b1;
    end

    if (state_reg == ST_END) begin
      end_reg <= start_reg + {{(TW - LEN_W) {1'b0}}, window_len};
      end_tol_reg <= start_reg + {{(TW - LEN_W) {1'b0}}, window_len} + {16'd0, tolerance_reg};
      xmit_reg <= start_reg - {16'd0, bundle_rtt};
      hold_reg <= timeline_set_reg & too_far;
      overlap_reg <= tail_valid_reg & gap_short;
    end
  end

  // TIMELINE UPDATE
  always @(posedge clk) begin
    if (!rst_n) begin
      sei_reg <= {TW{1'b0}};
      tail_valid_reg <= 1'b0;
      tail_gate_reg <= 1'b0;
      tail_onu_reg <= {`KD_ONU_W{1'b0}};
      tail_end_reg <= {TW{1'b0}};
      tail_clear_reg <= {TW{1'b0}};
      tail_lead_link_reg <= {`KD_LINK_W{1'b0}};
      tail_lead_serial_reg <= {`KD_SERIAL_W{1'b0}};
      tail_lead_deadline_reg <= {TW{1'b0}};
      tail_lead_rtt_reg <= {`KD_RTT_W{1'b0}};
      tail_lead_presented_reg <= 1'b0;
      last_valid_reg <= 1'b0;
      last_type_reg <= {`KD_GT_W{1'b0}};
      last_link_reg <= {`KD_LINK_W{1'b0}};
      last_serial_reg <= {`KD_SERIAL_W{1'b0}};
      saved_sei_reg <= {TW{1'b0}};
      saved_valid_reg <= 1'b0;
      saved_gate_reg <= 1'b0;
      saved_onu_reg <= {`KD_ONU_W{1'b0}};
      saved_end_reg <= {TW{1'b0}};
      saved_clear_reg <= {TW{1'b0}};
      saved_lead_link_reg <= {`KD_LINK_W{1'b0}};
      saved_lead_serial_reg <= {`KD_SERIAL_W{1'b0}};
      saved_lead_deadline_reg <= {TW{1'b0}};
      saved_lead_rtt_reg <= {`KD_RTT_W{1'b0}};
      saved_lead_presented_reg <= 1'b0;
    end else if (mpcp_load) begin
      tail_valid_reg  <= 1'b0;
      last_valid_reg  <= 1'b0;
      saved_valid_reg <= 1'b0;
    end else if (restart_reg) begin
      sei_reg <= now_reg + load_gap_reg;
    end else if (place) begin
      saved_sei_reg <= sei_reg;
      saved_valid_reg <= tail_valid_reg;
      saved_gate_reg <= tail_gate_reg;
      saved_onu_reg <= tail_onu_reg;
      saved_end_reg <= tail_end_reg;
      saved_clear_reg <= tail_clear_reg;
      saved_lead_link_reg <= tail_lead_link_reg;
      saved_lead_serial_reg <= tail_lead_serial_reg;
      saved_lead_deadline_reg <= tail_lead_deadline_reg;
      saved_lead_rtt_reg <= tail_lead_rtt_reg;
      saved_lead_presented_reg <= tail_lead_presented_reg | tail_pr_hit;
      last_valid_reg <= 1'b1;
      last_type_reg <= req_type_reg;
      last_link_reg <= req_link_reg;
      last_serial_reg <= req_serial_reg;

      sei_reg <= sei_new;
      tail_valid_reg <= 1'b1;
      tail_gate_reg <= (req_type_reg == `KD_GT_GATE);
      tail_onu_reg <= req_onu_reg;
      tail_end_reg <= place_end;
      tail_clear_reg <= sei_new;
      if (placed_follower) begin
        tail_lead_presented_reg <= tail_lead_presented_reg | tail_pr_hit;
      end else begin
        tail_lead_link_reg <= req_link_reg;
        tail_lead_serial_reg <= req_serial_reg;
        tail_lead_deadline_reg <= own_deadline;
        tail_lead_rtt_reg <= req_rtt_reg;
        tail_lead_presented_reg <= 1'b0;
      end
    end else if (hand) begin
      sei_reg <= sei_new;
    end else if (reclaim) begin
      sei_reg <= saved_sei_stale ? now_reg : saved_sei_reg;
      tail_valid_reg <= saved_valid_reg & ~saved_lost;
      tail_gate_reg <= saved_gate_reg;
      tail_onu_reg <= saved_onu_reg;
      tail_end_reg <= saved_end_reg;
      tail_clear_reg <= saved_clear_reg;
      tail_lead_link_reg <= saved_lead_link_reg;
      tail_lead_serial_reg <= saved_lead_serial_reg;
      tail_lead_deadline_reg <= saved_lead_deadline_reg;
      tail_lead_rtt_reg <= saved_lead_rtt_reg;
      tail_lead_presented_reg <= saved_lead_presented_reg | saved_pr_hit;
      last_valid_reg <= 1'b0;
      saved_valid_reg <= 1'b0;
    end else begin
      if (tail_pr_hit) tail_lead_presented_reg <= 1'b1;
      if (saved_pr_hit) saved_lead_presented_reg <= 1'b1;
      if (idle) begin
        if (sei_stale) sei_reg <= now_reg;
        if (saved_sei_stale) saved_sei_reg <= now_reg;
        if (tail_lost) tail_valid_reg <= 1'b0;
        if (saved_lost) saved_valid_reg <= 1'b0;
      end
    end
  end

  // TIME LOAD CARRY
  // SEI keeps its distance ahead of now through a load. The distance is taken in the
  // load clock and added to the loaded time in the next, so the add stays in a stage
  // of its own. A second load in that clock keeps the distance already taken.
  always @(posedge clk) begin
    if (mpcp_load & ~restart_reg) load_gap_reg <= sei_stale ? {TW{1'b0}} : sei_ahead;
  end

  // SPACING RING
  // Framed parts are entered as kd_map takes them, a placed window in the polling build
  // as it is placed. A load clears the ring in either case before the list sees them.
  // Each entry keeps the later of the window's E + T and the entry before it, because a
  // lowered tolerance can leave a younger window reaching less far than an older one.
  wire ring_push = (FRAMED != 0) ? hand : commit_go;
  wire [TW-1:0] own_reach = (FRAMED != 0) ? part_last_reach : end_tol_reg;
  wire [TW-1:0] newest_over_own = newest_reach_reg - own_reach;
  wire newest_later = ring_live_reg[ring_next_reg-3'd1] & ~newest_over_own[TW-1] &
      (newest_over_own != {TW{1'b0}});
  wire [TW-1:0] ring_in = newest_later ? newest_reach_reg : own_reach;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TW-1:0] sweep_behind = ring_reach_reg[ring_sweep_reg] - now_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  // An end 2^30 TQ behind now can no longer bind, and is dropped before it wraps. One
  // entry is checked per clock, far faster than time can pass through that band.
  always @(posedge clk) begin
    if (!rst_n | mpcp_load) begin
      ring_live_reg <= 8'd0;
    end else begin
      if (sweep_behind[TW-1:TW-2] == 2'b10) ring_live_reg[ring_sweep_reg] <= 1'b0;
      if (ring_push) ring_live_reg[ring_next_reg] <= 1'b1;
    end

    if (!rst_n) begin
      ring_next_reg  <= 3'd0;
      ring_sweep_reg <= 3'd0;
    end else begin
      ring_sweep_reg <= ring_sweep_reg + 1'b1;
      if (ring_push) ring_next_reg <= ring_next_reg + 1'b1;
    end

    if (ring_push) begin
      ring_reach_reg[ring_next_reg] <= ring_in;
      newest_reach_reg <= ring_in;
    end

    bound_reg <= ring_reach_reg[ring_next_reg] + {16'd0, tolerance_reg} + {{(TW - 1) {1'b0}}, 1'b1};
    bound_valid_reg <= rst_n & ~mpcp_load & ring_live_reg[ring_next_reg];
  end

  // OUTPUT RECORDS
  always @(posedge clk) begin
    if (!rst_n) begin
      pw_pending_reg <= 1'b0;
    end else if (accept & in_message) begin
      pw_pending_reg <= 1'b0;
    end else if (place) begin
      pw_pending_reg <= 1'b1;
    end else if (pw_fire) begin
      pw_pending_reg <= 1'b0;
    end

    if (accept & in_message) begin
      qg_reg <= {`KD_QG_W{1'b0}};
      qg_reg[`KD_QG_TYPE] <= in_type;
      qg_reg[`KD_QG_LINK] <= in_data[`KD_GR_LINK];
      qg_reg[`KD_QG_ONU] <= in_data[`KD_GR_ONU];
      qg_reg[`KD_QG_LLID] <= in_data[`KD_GR_LLID];
      qg_reg[`KD_QG_SERIAL] <= in_data[`KD_GR_SERIAL];
      qg_reg[`KD_QG_CYCLE] <= in_data[`KD_GR_CYCLE];
      qg_reg[`KD_QG_GRANT] <= in_data[`KD_GR_GRANT];
      qg_reg[`KD_QG_DEADLINE] <= now_reg;
    end else if (place) begin
      qg_reg[`KD_QG_TYPE] <= req_type_reg;
      qg_reg[`KD_QG_LINK] <= req_link_reg;
      qg_reg[`KD_QG_ONU] <= req_onu_reg;
      qg_reg[`KD_QG_LLID] <= req_llid_reg;
      qg_reg[`KD_QG_SERIAL] <= req_serial_reg;
      qg_reg[`KD_QG_CYCLE] <= req_cycle_reg;
      qg_reg[`KD_QG_GRANT] <= req_grant_reg;
      qg_reg[`KD_QG_BUNDLE] <= follower_reg;
      qg_reg[`KD_QG_SHOWN] <= follower_reg & (tail_lead_presented_reg | tail_pr_hit);
      qg_reg[`KD_QG_LEAD_LINK] <= follower_reg ? tail_lead_link_reg : req_link_reg;
      qg_reg[`KD_QG_LEAD_SERIAL] <= follower_reg ? tail_lead_serial_reg : req_serial_reg;
      qg_reg[`KD_QG_START] <= xmit_reg;
      qg_reg[`KD_QG_LENGTH] <= end_reg - start_reg;
      qg_reg[`KD_QG_DEADLINE] <= (req_type_reg == `KD_GT_DISC) ? now_reg : deadline;

      pw_reg[`KD_PW_TYPE] <= req_type_reg;
      pw_reg[`KD_PW_LINK] <= req_link_reg;
      pw_reg[`KD_PW_ONU] <= req_onu_reg;
      pw_reg[`KD_PW_SERIAL] <= req_serial_reg;
      pw_reg[`KD_PW_BUNDLE] <= follower_reg;
      pw_reg[`KD_PW_START] <= start_reg;
      pw_reg[`KD_PW_END] <= end_reg;
      pw_reg[`KD_PW_GRANT] <= req_grant_reg;
      pw_reg[`KD_PW_MORE] <= 1'b0;
      pw_reg[`KD_PW_TOL] <= tolerance_reg;
    end else if (tail_pr_hit & qg_reg[`KD_QG_BUNDLE]) begin
      qg_reg[`KD_QG_SHOWN] <= 1'b1;
    end
  end

  // FRAMED PLACEMENT
  wire part_mq_valid;
  wire [`KD_MQ_W-1:0] part_mq_data;
  wire part_pw_valid;
  wire [`KD_PW_W-1:0] part_pw_data;
  wire part_lw_valid;
  wire [`KD_PW_W-1:0] part_lw_data;
  wire part_close_hold;
  wire [TW-1:0] part_wr_frame;
  wire part_map_full;
  wire part_frame_split;
  wire part_go = (FRAMED != 0) & (commit_go | (accept & in_message));

  kd_tl_part u_part (
      .clk            (clk),
      .rst_n          (rst_n),
      .mpcp_load      (mpcp_load),
      .tl_restart     (tl_restart),
      .ft_run         (ft_run),
      .ft             (ft),
      .close_hold     (part_close_hold),
      .wr_frame       (part_wr_frame),
      .go             (part_go),
      .go_message     (idle),
      .go_type        (idle ? in_type : req_type_reg),
      .go_link        (idle ? in_data[`KD_GR_LINK] : req_link_reg),
      .go_onu         (idle ? in_data[`KD_GR_ONU] : req_onu_reg),
      .go_llid        (idle ? in_data[`KD_GR_LLID] : req_llid_reg),
      .go_serial      (idle ? in_data[`KD_GR_SERIAL] : req_serial_reg),
      .go_grant       (req_grant_reg),
      .go_rtt         (req_rtt_reg),
      .go_lead_rtt    (tail_lead_rtt_reg),
      .go_follower    (follower_reg),
      .go_start       (start_reg),
      .go_lead_start  (lead_start_reg),
      .go_sei         (sei_reg),
      .bound_valid    (bound_valid_reg),
      .bound          (bound_reg),
      .go_start_ovh   (start_ovh_reg),
      .go_len_lead    (len_lead_reg),
      .go_len_follow  (data_len_reg),
      .go_report      (report_reg),
      .go_tolerance   (tolerance_reg),
      .m_mq_valid     (part_mq_valid),
      .m_mq_ready     (m_mq_ready),
      .m_mq_data      (part_mq_data),
      .pw_valid       (part_pw_valid),
      .pw_ready       (pw_ready),
      .pw_data        (part_pw_data),
      .lw_valid       (part_lw_valid),
      .lw_data        (part_lw_data),
      .retake         (part_retake),
      .hand           (part_hand),
      .done           (part_done),
      .placed_follower(part_follower),
      .last_end       (part_last_end),
      .last_reach     (part_last_reach),
      .cnt_map_full   (part_map_full),
      .cnt_frame_split(part_frame_split)
  );


  // OUTPUT SELECT
  assign m_gq_valid = (FRAMED != 0) ? 1'b0 : poll_gq_valid;
  assign m_gq_data  = qg_reg;
  assign pw_valid   = (FRAMED != 0) ? part_pw_valid : poll_pw_valid;
  assign pw_data    = (FRAMED != 0) ? part_pw_data : pw_reg;
  assign pw_rtt_max = rtt_max_reg;
  assign lw_valid   = (FRAMED != 0) ? part_lw_valid : pw_fire;
  assign lw_data    = (FRAMED != 0) ? part_lw_data : pw_reg;
  assign m_mq_valid = (FRAMED != 0) & part_mq_valid;
  assign m_mq_data  = part_mq_data;
  assign close_hold = (FRAMED != 0) & part_close_hold;
  assign wr_frame   = (FRAMED != 0) ? part_wr_frame : {TW{1'b0}};

  // STATUS PULSES
  always @(posedge clk) begin
    if (!rst_n) begin
      restart_reg <= 1'b0;
      overlap_pulse_reg <= 1'b0;
      evt_valid_reg <= 1'b0;
    end else begin
      restart_reg <= mpcp_load;
      overlap_pulse_reg <= guard_fire;
      if (guard_fire) evt_valid_reg <= 1'b1;
      else if (evt_ready) evt_valid_reg <= 1'b0;
    end
    if (!rst_n) evt_link_reg <= {`KD_LINK_W{1'b0}};
    else if (guard_fire) evt_link_reg <= req_link_reg;
  end

  // RECLAIM NOTICE
  // The burst monitor drops the reclaimed window from the tail of its list.
  always @(posedge clk) begin
    if (!rst_n) rc_valid_reg <= 1'b0;
    else rc_valid_reg <= reclaim & ~mpcp_load;
    if (reclaim) rc_reg <= cx_data;
  end

  assign rc_valid = rc_valid_reg;
  assign rc_data = rc_reg;

  // The restart is also raised in the load clock itself, so that the GATE queue holds its
  // head there and no cancel from the old timeline arrives after the load.
  assign tl_restart = mpcp_load | restart_reg;
  assign irq_overlap = overlap_pulse_reg;
  assign evt_valid = evt_valid_reg;
  assign evt_data = {`KD_EVC_OVERLAP, 20'd0, evt_link_reg};
  assign rq_end_valid = (FRAMED != 0) ? (part_state & part_done & req_from_grant_reg) :
      (emit & gq_fire & req_from_grant_reg);
  assign rq_end_epoch = req_epoch_reg;

  reg [`KD_NCNT-1:0] cnt_inc_w;
  always @(*) begin
    cnt_inc_w = {`KD_NCNT{1'b0}};
    cnt_inc_w[`KD_C_OVERLAP] = overlap_pulse_reg;
    cnt_inc_w[`KD_C_TIME_LOAD] = restart_reg;
    cnt_inc_w[`KD_C_MAP_FULL] = part_map_full;
    cnt_inc_w[`KD_C_FRAME_SPLIT] = part_frame_split;
  end
  assign cnt_inc = cnt_inc_w;

endmodule
