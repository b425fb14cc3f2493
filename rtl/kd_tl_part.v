// Framed placement: fits a placed window into the frame grid, one part at a time.
`include "kd_defs.vh"

module kd_tl_part #(
    parameter DEPTH = `KD_MAP_DEPTH
) (
    input wire clk,
    input wire rst_n,

    input wire mpcp_load,
    input wire tl_restart,

    // FRAMES
    input  wire                  ft_run,
    input  wire [  `KD_FT_W-1:0] ft,
    output wire                  close_hold,
    output wire [`KD_TIME_W-1:0] wr_frame,

    // WINDOW FROM THE TIMELINE
    input wire                    go,
    input wire                    go_message,
    input wire [    `KD_GT_W-1:0] go_type,
    input wire [  `KD_LINK_W-1:0] go_link,
    input wire [   `KD_ONU_W-1:0] go_onu,
    input wire [  `KD_LLID_W-1:0] go_llid,
    input wire [`KD_SERIAL_W-1:0] go_serial,
    input wire [     `KD_Q_W-1:0] go_grant,
    input wire [   `KD_RTT_W-1:0] go_rtt,
    input wire [   `KD_RTT_W-1:0] go_lead_rtt,    // RTT_lead of the tail's bundle
    input wire                    go_follower,
    input wire [  `KD_TIME_W-1:0] go_start,       // S of the timeline rule
    input wire [  `KD_TIME_W-1:0] go_lead_start,  // S had the window been a leader
    input wire [  `KD_TIME_W-1:0] go_sei,
    input wire                    bound_valid,    // spacing bound, kept up to date by kd_tl
    input wire [  `KD_TIME_W-1:0] bound,
    input wire [      `KD_OH_W:0] go_start_ovh,   // laser-on plus sync
    input wire [     `KD_Q_W+1:0] go_len_lead,    // laser-on, sync, grant and report
    input wire [     `KD_Q_W+1:0] go_len_follow,  // grant and report
    input wire [    `KD_OH_W-1:0] go_report,
    input wire [            15:0] go_tolerance,   // RX_TOLERANCE of the placement clock

    // OUTPUTS
    output wire                  m_mq_valid,
    input  wire                  m_mq_ready,
    output wire [  `KD_MQ_W-1:0] m_mq_data,
    output wire                  pw_valid,
    input  wire                  pw_ready,
    output wire [  `KD_PW_W-1:0] pw_data,
    output wire                  lw_valid,
    output wire [  `KD_PW_W-1:0] lw_data,
    output wire                  retake,
    output wire                  hand,
    output wire                  done,
    output wire                  placed_follower,
    output wire [`KD_TIME_W-1:0] last_end,
    output wire [`KD_TIME_W-1:0] last_reach,       // last_end plus the tolerance
    output wire                  cnt_map_full,
    output wire                  cnt_frame_split
);

  localparam TW = `KD_TIME_W;
  localparam QW = `KD_Q_W;
  localparam LEN_W = `KD_Q_W + 2;
  localparam HW = `KD_OH_W + 1;
  localparam CW = 9;  // parts in the write frame, up to DEPTH
  localparam [CW-1:0] FULL_COUNT = DEPTH;

  // SEQUENCER STATES
  localparam [3:0] PS_IDLE = 4'd0;
  localparam [3:0] PS_ENTRY = 4'd1;
  localparam [3:0] PS_STEP_A = 4'd2;
  localparam [3:0] PS_STEP_B = 4'd3;
  localparam [3:0] PS_STEP_C = 4'd4;
  localparam [3:0] PS_SETTLE = 4'd5;
  localparam [3:0] PS_BOUND = 4'd6;
  localparam [3:0] PS_FIT = 4'd7;
  localparam [3:0] PS_DECIDE = 4'd8;
  localparam [3:0] PS_HAND = 4'd9;
  localparam [3:0] PS_ANNOUNCE = 4'd10;
  localparam [3:0] PS_WAIT = 4'd11;
  localparam [3:0] PS_MESSAGE = 4'd12;
  localparam [3:0] PS_JUMP = 4'd13;
  localparam [3:0] PS_GROW = 4'd14;
  localparam [3:0] PS_HALVE = 4'd15;

  wire [TW-1:0] frame_c = ft[`KD_FT_NUMBER];
  wire [TW-1:0] frame_start = ft[`KD_FT_START];

  // WINDOW
  reg [3:0] state_reg;
  reg hold_reg;
  reg handed_reg;  // the part was taken in the previous clock
  reg [`KD_GT_W-1:0] type_reg;
  reg [`KD_LINK_W-1:0] link_reg;
  reg [`KD_ONU_W-1:0] onu_reg;
  reg [`KD_LLID_W-1:0] llid_reg;
  reg [`KD_SERIAL_W-1:0] serial_reg;
  reg [`KD_RTT_W-1:0] rtt_reg;
  reg [`KD_RTT_W-1:0] lead_rtt_reg;
  reg [`KD_OH_W:0] start_ovh_reg;
  reg [`KD_OH_W-1:0] report_reg;
  reg [15:0] tolerance_reg;
  reg [TW-1:0] lead_start_reg;
  reg [TW-1:0] sei_reg;
  reg first_reg;
  reg follower_reg;
  reg window_follower_reg;
  reg part_moved_reg;  // moved on from a full frame
  reg split_reg;
  reg [TW-1:0] first_start_reg;

  // WRITE FRAME
  reg w_valid_reg;
  reg [TW-1:0] w_number_reg;
  reg [TW-1:0] w_start_reg;
  reg [CW-1:0] w_count_reg;

  // PART
  reg [TW-1:0] part_start_reg;
  reg [HW-1:0] head_reg;
  reg [QW-1:0] data_left_reg;
  reg [LEN_W-1:0] len_lead_reg;
  reg [LEN_W-1:0] len_reg;
  reg [LEN_W-1:0] data_report_reg;
  reg [TW-1:0] next_start_reg;

  // FRAME SEARCH
  reg [TW-1:0] q_number_reg;
  reg [TW-1:0] q_start_reg;
  reg [TW-1:0] q_len_reg;
  reg [TW-1:0] q_end_reg;

  // FRAME JUMPS
  reg [TW-1:0] jump_left_reg;  // distance from the frame under test to the start
  reg [TW-1:0] jump_len_reg;  // length of the step being tried
  reg [TW-1:0] jump_count_reg;  // frames in that step, a power of two
  reg [TW-1:0] jump_room_reg;  // frames left before CHANGE
  reg jump_capped_reg;  // steps stop at CHANGE
  reg jumped_reg;
  reg [TW-1:0] grid_len_reg;  // NEXT_LEN and CHANGE when the first jump was set up
  reg [TW-1:0] grid_change_reg;

  // DECISION
  reg [TW-1:0] part_end_reg;
  reg [TW-1:0] part_head_end_reg;
  reg at_start_reg;
  reg too_long_reg;
  reg closed_reg;
  reg tail_bad_reg;
  reg full_reg;
  reg fits_reg;
  reg [TW-1:0] room_reg;
  reg [TW-1:0] data_end_reg;  // end of the part had it carried all data left
  reg [TW-1:0] q_end_tol_reg;  // each candidate end plus the tolerance
  reg [TW-1:0] part_end_tol_reg;
  reg [TW-1:0] data_end_tol_reg;
  reg sei_after_reg;

  // RECORDS
  reg [`KD_MQ_W-1:0] mq_reg;
  reg [`KD_PW_W-1:0] pw_reg;
  reg [TW-1:0] reach_reg;
  reg last_reg;
  reg moved_count_reg;
  reg full_count_reg;
  reg split_count_reg;

  wire gate = (type_reg == `KD_GT_GATE);
  wire window_state = (state_reg != PS_IDLE) & (state_reg != PS_MESSAGE);

  // HANDSHAKES
  assign m_mq_valid = ((state_reg == PS_HAND) | (state_reg == PS_MESSAGE)) & ~tl_restart;
  assign pw_valid   = (state_reg == PS_ANNOUNCE) & ~mpcp_load;

  wire mq_fire = m_mq_valid & m_mq_ready;
  wire pw_fire = pw_valid & pw_ready;

  // ENTRY STEP
  // The store is checked before the search, so a part is taken in the clock it is
  // offered. kd_tl alone fills the store and nothing but a close drains it. The type
  // of the record is set at the start, because kd_map's ready depends on it.
  wire entry = (state_reg == PS_ENTRY);
  wire entry_wait = ~ft_run | ~m_mq_ready;
  wire [TW-1:0] c_past_w = frame_c - w_number_reg;
  wire w_stale = ~w_valid_reg | (~c_past_w[TW-1] & (c_past_w != {TW{1'b0}}));
  wire [TW-1:0] start_after_c = part_start_reg - frame_start;
  wire keep_start = (first_reg & follower_reg) | ~start_after_c[TW-1];

  // SEARCH STEPS
  wire [TW-1:0] q_change_gap = q_number_reg - ft[`KD_FT_CHANGE];
  wire [TW-1:0] q_end_gap = part_start_reg - q_end_reg;
  wire in_q = q_end_gap[TW-1];

  // A change of the grid while jumping can move every frame start the jumps were summed
  // from, so the search then starts again from W. Once the frame is found the hold
  // keeps the grid still, and the compare ends.
  wire grid_moved = jumped_reg &
      ((ft[`KD_FT_NEXT_LEN] != grid_len_reg) | (ft[`KD_FT_CHANGE] != grid_change_reg));
  wire step_c = (state_reg == PS_STEP_C) & ~grid_moved;

  // JUMP STEPS
  // The step doubles while twice it still fits, then halves down to one frame, taking
  // each step that fits. Before CHANGE a step must also fit in the frames left.
  wire [TW:0] grow_left = {1'b0, jump_left_reg} - {jump_len_reg, 1'b0};
  wire [TW:0] grow_room = {1'b0, jump_room_reg} - {jump_count_reg, 1'b0};
  wire grow_ok = ~grow_left[TW] & (~jump_capped_reg | ~grow_room[TW]);
  wire [TW:0] halve_left = {1'b0, jump_left_reg} - {1'b0, jump_len_reg};
  wire [TW:0] halve_room = {1'b0, jump_room_reg} - {1'b0, jump_count_reg};
  wire halve_ok = ~halve_left[TW] & (~jump_capped_reg | ~halve_room[TW]);
  wire jump_take = (state_reg == PS_HALVE) & halve_ok;
  wire jump_last = (jump_count_reg == {{(TW - 1) {1'b0}}, 1'b1});

  // BOUND STEP
  wire [TW-1:0] q_past_c = q_number_reg - frame_c;
  wire tail_open = ~start_after_c[TW-1] & (start_after_c != {TW{1'b0}});

  // FIT STEP
  wire [TW-1:0] fit_gap = q_end_reg - part_end_reg;
  wire [TW-1:0] room = q_end_reg - part_head_end_reg;
  wire [TW-1:0] sei_gap = q_end_reg - sei_reg;

  // WAIT STEP
  // The bound already holds the end of the part just handed over.
  wire [TW-1:0] bound_over_next = bound - next_start_reg;
  wire bound_after_next = bound_valid & ~bound_over_next[TW-1] & (bound_over_next != {TW{1'b0}});

  // DECIDE STEP
  wire decide = (state_reg == PS_DECIDE);
  wire room_left = ~room_reg[TW-1] & (room_reg != {TW{1'b0}});
  wire [TW:0] data_over = {{(TW - QW + 1) {1'b0}}, data_left_reg} - {1'b0, room_reg};
  wire data_exceeds = ~data_over[TW] & (data_over != {(TW + 1) {1'b0}});
  wire [QW-1:0] part_data = data_exceeds ? room_reg[QW-1:0] : data_left_reg;
  wire [QW-1:0] data_after = data_exceeds ? data_over[QW-1:0] : {QW{1'b0}};
  wire no_data = (data_left_reg == {QW{1'b0}}) | ~room_left;

  // Only a first part or a later part moved to the spacing bound can start off a frame start.
  wire restart_search = closed_reg | tail_bad_reg;
  wire part_skip = gate & ~at_start_reg & no_data;
  wire window_skip = ~gate & ~too_long_reg;
  wire last_anyway = at_start_reg & no_data;
  wire move_full = ~restart_search & full_reg;
  wire move_on = ~restart_search & ~full_reg & ~fits_reg & (part_skip | window_skip);
  wire place_last = ~restart_search & ~full_reg & (fits_reg | (gate ? last_anyway : ~window_skip));
  wire place_split = ~restart_search & ~full_reg & ~fits_reg & gate & ~last_anyway & ~part_skip;
  wire place = place_last | place_split;

  // A follower moved on to a SEI past the frame end can land many short frames later. The
  // walk there is done with the hold dropped, so that the hold stays within
  // KD_MAP_CLOSE_LAT. A later part skipped on from the bound keeps to the frame grid.
  wire to_sei = follower_reg & sei_after_reg & (first_reg | full_reg);
  wire move_far = (move_full | move_on) & to_sei;
  wire search_again = restart_search | move_far;
  wire q_step = (step_c & ~in_q) | (decide & (move_full | move_on));

  // SEQUENCER
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= PS_IDLE;
    end else if (mpcp_load & window_state) begin
      state_reg <= PS_IDLE;
    end else begin
      case (state_reg)
        PS_IDLE: begin
          if (go) state_reg <= go_message ? PS_MESSAGE : PS_ENTRY;
        end
        PS_ENTRY: begin
          if (entry_wait) state_reg <= first_reg ? PS_IDLE : PS_WAIT;
          else state_reg <= PS_STEP_A;
        end
        // A frame that closed during the search has left the grid, so the search
        // starts again from C.
        PS_STEP_A: state_reg <= q_past_c[TW-1] ? PS_ENTRY : PS_STEP_B;
        PS_STEP_B: state_reg <= PS_STEP_C;
        PS_STEP_C: begin
          if (grid_moved) state_reg <= PS_ENTRY;
          else if (~in_q) state_reg <= PS_JUMP;
          else state_reg <= hold_reg ? PS_BOUND : PS_SETTLE;
        end
        PS_JUMP: state_reg <= PS_GROW;
        PS_GROW: begin
          if (halve_left[TW]) state_reg <= PS_STEP_A;
          else if (~grow_ok) state_reg <= PS_HALVE;
        end
        PS_HALVE: begin
          if (jump_last) state_reg <= PS_STEP_A;
        end
        PS_SETTLE: state_reg <= PS_BOUND;
        PS_BOUND: state_reg <= PS_FIT;
        PS_FIT: state_reg <= PS_DECIDE;
        PS_DECIDE: begin
          if (search_again) state_reg <= PS_ENTRY;
          else if (move_full | move_on) state_reg <= PS_STEP_A;
          else state_reg <= PS_HAND;
        end
        PS_HAND: begin
          if (mq_fire) state_reg <= PS_ANNOUNCE;
        end
        PS_ANNOUNCE: begin
          if (pw_fire) state_reg <= last_reg ? PS_IDLE : PS_WAIT;
        end
        PS_WAIT: state_reg <= PS_ENTRY;
        default: begin
          if (mq_fire) state_reg <= PS_IDLE;
        end
      endcase
    end
  end

  // CLOSE HOLD
  // Raised for the decision on the part's own frame and dropped after the hand-over.
  // The search before it runs with the hold low, because the write frame it reports
  // keeps the lengths of every frame it has looked at.
  always @(posedge clk) begin
    if (!rst_n) begin
      hold_reg   <= 1'b0;
      handed_reg <= 1'b0;
    end else begin
      handed_reg <= mq_fire & (state_reg == PS_HAND);
      if (mpcp_load) hold_reg <= 1'b0;
      else if (step_c & in_q) hold_reg <= 1'b1;
      else if ((state_reg == PS_STEP_C) & (grid_moved | ~in_q)) hold_reg <= 1'b0;
      else if (decide & search_again) hold_reg <= 1'b0;
      else if (mq_fire) hold_reg <= 1'b0;
    end
  end

  assign close_hold = hold_reg | handed_reg;

  // WINDOW CAPTURE
  always @(posedge clk) begin
    if (!rst_n) begin
      first_reg <= 1'b0;
      follower_reg <= 1'b0;
      window_follower_reg <= 1'b0;
      part_moved_reg <= 1'b0;
      split_reg <= 1'b0;
    end else if (go) begin
      first_reg <= 1'b1;
      follower_reg <= go_follower;
      window_follower_reg <= 1'b0;
      part_moved_reg <= 1'b0;
      split_reg <= 1'b0;
    end else begin
      if (state_reg == PS_WAIT) part_moved_reg <= 1'b0;
      if (decide & (tail_bad_reg | move_full | move_on)) follower_reg <= 1'b0;
      if (decide & move_full) part_moved_reg <= 1'b1;
      if (decide & place_split) split_reg <= 1'b1;
      if (decide & place & first_reg) window_follower_reg <= follower_reg;
      if ((state_reg == PS_ANNOUNCE) & pw_fire) first_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (go) begin
      type_reg <= go_type;
      link_reg <= go_link;
      onu_reg <= go_onu;
      llid_reg <= go_llid;
      serial_reg <= go_serial;
      rtt_reg <= go_rtt;
      lead_rtt_reg <= go_lead_rtt;
      start_ovh_reg <= go_start_ovh;
      report_reg <= go_report;
      tolerance_reg <= go_tolerance;
      lead_start_reg <= go_lead_start;
      sei_reg <= go_sei;
    end
  end

  // WRITE FRAME
  // The frame of the last part taken, moved up to C when C has passed it.
  always @(posedge clk) begin
    if (!rst_n) begin
      w_valid_reg  <= 1'b0;
      w_number_reg <= {TW{1'b0}};
      w_start_reg  <= {TW{1'b0}};
      w_count_reg  <= {CW{1'b0}};
      q_number_reg <= {TW{1'b0}};
    end else if (tl_restart | ~ft_run) begin
      w_valid_reg  <= 1'b0;
      q_number_reg <= frame_c;
    end else begin
      if (entry & ~entry_wait) begin
        if (w_stale) begin
          w_valid_reg  <= 1'b1;
          w_number_reg <= frame_c;
          w_start_reg  <= frame_start;
          w_count_reg  <= {CW{1'b0}};
          q_number_reg <= frame_c;
        end else begin
          q_number_reg <= w_number_reg;
        end
      end

      if (q_step) q_number_reg <= q_number_reg + 1'b1;
      else if (jump_take) q_number_reg <= q_number_reg + jump_count_reg;

      if ((state_reg == PS_HAND) & mq_fire) begin
        w_number_reg <= q_number_reg;
        w_start_reg  <= q_start_reg;
        if (q_number_reg == w_number_reg) w_count_reg <= w_count_reg + 1'b1;
        else w_count_reg <= {{(CW - 1) {1'b0}}, 1'b1};
      end
    end
  end

  // The reported write frame covers every frame a window's searches have read, so no
  // length they depend on can change before the hand-over. It steps up with the
  // search in the same clock, falls back to W between windows and parts, and catches
  // up after a jump before the frame's length is read. A change that lands during the
  // jumps is caught by the grid compare instead.
  reg  [TW-1:0] reported_reg;
  reg  [TW-1:0] floor_reg;  // reported in the last decision that started the search again
  reg           floor_valid_reg;
  wire [TW-1:0] q_past_reported = q_number_reg - reported_reg;
  wire jumped_past = ~q_past_reported[TW-1] & (q_past_reported != {TW{1'b0}});

  // A search started again by a decision keeps the frames that decision read, up to
  // the hand-over. A follower that failed the frame test or moved on to SEI is not
  // tested again, so a length change to those frames would leave it placed against a
  // grid that no longer holds. A restart from the jumps or from a close adds nothing to
  // the floor, since the jumps may have caught up on a grid that has since moved. A
  // later part that waits for room takes its start afresh, so it drops the floor.
  wire [TW-1:0] c_past_floor = frame_c - floor_reg;
  wire floor_closed = ~c_past_floor[TW-1] & (c_past_floor != {TW{1'b0}});
  wire keep_floor = floor_valid_reg & ~floor_closed;
  wire entry_at_c = floor_valid_reg | w_stale;

  always @(posedge clk) begin
    if (!rst_n) floor_valid_reg <= 1'b0;
    else if (go | hand | (state_reg == PS_WAIT)) floor_valid_reg <= 1'b0;
    else if (decide & search_again) floor_valid_reg <= 1'b1;
  end

  always @(posedge clk) if (decide & search_again) floor_reg <= reported_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      reported_reg <= {TW{1'b0}};
    end else if (tl_restart | ~ft_run) begin
      reported_reg <= frame_c;
    end else if (~window_state) begin
      reported_reg <= q_number_reg;
    end else if (entry & ~entry_wait) begin
      reported_reg <= keep_floor ? floor_reg : entry_at_c ? frame_c : w_number_reg;
    end else if (q_step & (q_number_reg == reported_reg)) begin
      reported_reg <= reported_reg + 1'b1;
    end else if ((state_reg == PS_STEP_A) & jumped_past) begin
      reported_reg <= q_number_reg;
    end
  end

  assign wr_frame = reported_reg;

  // PART DATAPATH
  always @(posedge clk) begin
    if (go) begin
      part_start_reg <= go_start;
      head_reg <= go_follower ? {HW{1'b0}} : go_start_ovh;
      len_reg <= go_follower ? go_len_follow : go_len_lead;
      data_left_reg <= go_grant;
      len_lead_reg <= go_len_lead;
    end

    if (entry) begin
      if (~keep_start) part_start_reg <= frame_start;
      q_start_reg <= w_stale ? frame_start : w_start_reg;
    end

    // The length is read in one clock, because a change can land between two clocks.
    if (state_reg == PS_STEP_A)
      q_len_reg <= q_change_gap[TW-1] ? ft[`KD_FT_LEN] : ft[`KD_FT_NEXT_LEN];
    if (state_reg == PS_STEP_B) q_end_reg <= q_start_reg + q_len_reg;
    if (step_c & ~in_q) q_start_reg <= q_end_reg;
    else if (jump_take) q_start_reg <= q_start_reg + jump_len_reg;

    if (state_reg == PS_BOUND) begin
      part_end_reg <= part_start_reg + {{(TW - LEN_W) {1'b0}}, len_reg};
      part_head_end_reg <= part_start_reg + {{(TW - HW) {1'b0}}, head_reg};
      at_start_reg <= (part_start_reg == q_start_reg);
      too_long_reg <= {{(TW - LEN_W) {1'b0}}, len_reg} > q_len_reg;
      closed_reg <= q_past_c[TW-1];
      tail_bad_reg <= first_reg & follower_reg & ((part_start_reg == q_start_reg) | ~tail_open);
      full_reg <= w_valid_reg & (q_number_reg == w_number_reg) & (w_count_reg >= FULL_COUNT);
    end

    if (state_reg == PS_FIT) begin
      fits_reg <= ~fit_gap[TW-1];
      room_reg <= room;
      data_end_reg <= part_head_end_reg + {{(TW - QW) {1'b0}}, data_left_reg};
      q_end_tol_reg <= q_end_reg + {16'd0, tolerance_reg};
      part_end_tol_reg <= part_end_reg + {16'd0, tolerance_reg};
      data_end_tol_reg <= part_head_end_reg + {{(TW - QW) {1'b0}}, data_left_reg} +
          {16'd0, tolerance_reg};
      sei_after_reg <= sei_gap[TW-1];
    end

    // A follower that fails the frame test is placed as the leader it would have been.
    // A move is decided again on the same frames with the hold kept up. A follower
    // moved on to a later frame keeps clear of its tail's laser-off and guard.
    if (decide) begin
      if (tail_bad_reg) begin
        part_start_reg <= lead_start_reg;
        head_reg <= start_ovh_reg;
        len_reg <= len_lead_reg;
      end else if (move_full | move_on) begin
        part_start_reg <= to_sei ? sei_reg : q_end_reg;
        q_start_reg <= q_end_reg;
        head_reg <= start_ovh_reg;
        len_reg <= len_lead_reg;
      end else if (place_split) begin
        data_left_reg  <= data_after;
        next_start_reg <= q_end_reg;
      end
    end

    // The next part's length is summed over the hand-over and announce clocks.
    if (state_reg == PS_HAND)
      data_report_reg <= {2'd0, data_left_reg} + {{(LEN_W - `KD_OH_W) {1'b0}}, report_reg};
    if (state_reg == PS_ANNOUNCE)
      len_lead_reg <= data_report_reg + {{(LEN_W - HW) {1'b0}}, start_ovh_reg};
    if (state_reg == PS_WAIT) begin
      part_start_reg <= bound_after_next ? bound : next_start_reg;
      head_reg <= start_ovh_reg;
      len_reg <= len_lead_reg;
    end
  end

  // JUMP DATAPATH
  always @(posedge clk) begin
    if (!rst_n) jumped_reg <= 1'b0;
    else if (entry | (step_c & in_q)) jumped_reg <= 1'b0;
    else if (state_reg == PS_JUMP) jumped_reg <= 1'b1;
  end

  always @(posedge clk) begin
    if ((state_reg == PS_JUMP) & ~jumped_reg) begin
      grid_len_reg <= ft[`KD_FT_NEXT_LEN];
      grid_change_reg <= ft[`KD_FT_CHANGE];
    end

    if (state_reg == PS_JUMP) begin
      jump_left_reg <= part_start_reg - q_start_reg;
      jump_len_reg <= q_change_gap[TW-1] ? ft[`KD_FT_LEN] : ft[`KD_FT_NEXT_LEN];
      jump_count_reg <= {{(TW - 1) {1'b0}}, 1'b1};
      jump_room_reg <= ft[`KD_FT_CHANGE] - q_number_reg;
      jump_capped_reg <= q_change_gap[TW-1];
    end

    if ((state_reg == PS_GROW) & ~halve_left[TW] & grow_ok) begin
      jump_len_reg   <= {jump_len_reg[TW-2:0], 1'b0};
      jump_count_reg <= {jump_count_reg[TW-2:0], 1'b0};
    end

    if (state_reg == PS_HALVE) begin
      if (halve_ok) begin
        jump_left_reg <= halve_left[TW-1:0];
        jump_room_reg <= halve_room[TW-1:0];
      end
      jump_len_reg   <= {1'b0, jump_len_reg[TW-1:1]};
      jump_count_reg <= {1'b0, jump_count_reg[TW-1:1]};
    end
  end

  // PART RECORDS
  // A split part ends where its data ends, so its data quanta follow from S and E.
  wire [TW-1:0] split_stop = data_exceeds ? q_end_reg : data_end_reg;
  wire [TW-1:0] part_stop = place_split ? split_stop : part_end_reg;

  // The reach is picked from sums taken in the fit step, so the decision adds no adder.
  wire [TW-1:0] split_reach = data_exceeds ? q_end_tol_reg : data_end_tol_reg;
  wire [TW-1:0] part_reach = place_split ? split_reach : part_end_tol_reg;
  wire [QW-1:0] part_grant = place_split ? part_data : data_left_reg;
  wire part_bundle = first_reg & follower_reg;
  wire window_bundle = first_reg ? follower_reg : window_follower_reg;
  wire [`KD_RTT_W-1:0] part_rtt = window_bundle ? lead_rtt_reg : rtt_reg;

  always @(posedge clk) begin
    if (go & go_message) begin
      mq_reg <= {`KD_MQ_W{1'b0}};
      mq_reg[`KD_MQ_TYPE] <= go_type;
      mq_reg[`KD_MQ_LINK] <= go_link;
      mq_reg[`KD_MQ_ONU] <= go_onu;
      mq_reg[`KD_MQ_LLID] <= go_llid;
      mq_reg[`KD_MQ_SERIAL] <= go_serial;
    end else if (go) begin
      mq_reg[`KD_MQ_TYPE] <= go_type;
    end else if (decide & place) begin
      mq_reg[`KD_MQ_TYPE] <= type_reg;
      mq_reg[`KD_MQ_LINK] <= link_reg;
      mq_reg[`KD_MQ_ONU] <= onu_reg;
      mq_reg[`KD_MQ_LLID] <= llid_reg;
      mq_reg[`KD_MQ_SERIAL] <= serial_reg;
      mq_reg[`KD_MQ_GRANT] <= part_grant;
      mq_reg[`KD_MQ_BUNDLE] <= part_bundle;
      mq_reg[`KD_MQ_MORE] <= place_split;
      mq_reg[`KD_MQ_CONT] <= ~first_reg;
      mq_reg[`KD_MQ_START] <= part_start_reg;
      mq_reg[`KD_MQ_STOP] <= part_stop;
      mq_reg[`KD_MQ_RTT] <= part_rtt;
      mq_reg[`KD_MQ_FRAME] <= q_number_reg;

      pw_reg[`KD_PW_TYPE] <= type_reg;
      pw_reg[`KD_PW_LINK] <= link_reg;
      pw_reg[`KD_PW_ONU] <= onu_reg;
      pw_reg[`KD_PW_SERIAL] <= serial_reg;
      pw_reg[`KD_PW_BUNDLE] <= part_bundle;
      pw_reg[`KD_PW_START] <= part_start_reg;
      pw_reg[`KD_PW_END] <= part_stop;
      pw_reg[`KD_PW_GRANT] <= part_grant;
      pw_reg[`KD_PW_MORE] <= place_split;
      pw_reg[`KD_PW_TOL] <= tolerance_reg;
      reach_reg <= part_reach;

      last_reg <= place_last;
      if (first_reg) first_start_reg <= part_start_reg;
    end
  end

  assign m_mq_data = mq_reg;
  assign pw_data   = pw_reg;

  // The link's window for the REPORT check spans every part, and is written once.
  reg [`KD_PW_W-1:0] lw_word;

  always @(*) begin
    lw_word = pw_reg;
    lw_word[`KD_PW_START] = first_start_reg;
  end

  assign lw_valid = pw_fire & last_reg;
  assign lw_data  = lw_word;

  // COMPLETION
  always @(posedge clk) begin
    if (!rst_n) begin
      moved_count_reg <= 1'b0;
      full_count_reg  <= 1'b0;
      split_count_reg <= 1'b0;
    end else begin
      if (decide & place) moved_count_reg <= part_moved_reg;
      full_count_reg  <= (state_reg == PS_HAND) & mq_fire & moved_count_reg;
      split_count_reg <= (state_reg == PS_ANNOUNCE) & pw_fire & last_reg & split_reg;
    end
  end

  // Both are seen by the timeline in the clock they happen. A fire never falls in a
  // load clock, so a finished window is never placed again.
  assign retake = entry & entry_wait & first_reg;
  assign hand = (state_reg == PS_HAND) & mq_fire;
  assign done = ((state_reg == PS_ANNOUNCE) & pw_fire & last_reg) |
      ((state_reg == PS_MESSAGE) & mq_fire);
  assign placed_follower = window_follower_reg;
  assign last_end = pw_reg[`KD_PW_END];
  assign last_reach = reach_reg;
  assign cnt_map_full = full_count_reg;
  assign cnt_frame_split = split_count_reg;

endmodule
