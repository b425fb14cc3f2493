// Framed placement: fits a placed window into the open frames, one part at a time.
`include "kd_defs.vh"

module kd_tl_part (
    input wire clk,
    input wire rst_n,

    input wire mpcp_load,
    input wire tl_restart,

    // FRAMES
    input  wire                ft_run,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`KD_FT_W-1:0] ft,          // number not read
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                close_hold,
    input  wire [         1:0] frame_full,
    input  wire                next_free,

    // WINDOW FROM THE TIMELINE
    input wire                    go,
    input wire                    go_message,
    input wire [    `KD_GT_W-1:0] go_type,
    input wire [  `KD_LINK_W-1:0] go_link,
    input wire [   `KD_ONU_W-1:0] go_onu,
    input wire [  `KD_LLID_W-1:0] go_llid,
    input wire [`KD_SERIAL_W-1:0] go_serial,
    input wire [     `KD_Q_W-1:0] go_grant,
    input wire                    go_follower,
    input wire [  `KD_TIME_W-1:0] go_start,       // S of the timeline rule
    input wire [  `KD_TIME_W-1:0] go_lead_start,  // S had the window been a leader
    input wire [  `KD_TIME_W-1:0] go_sei,
    input wire [      `KD_OH_W:0] go_start_ovh,   // laser-on plus sync
    input wire [     `KD_Q_W+1:0] go_len_lead,    // laser-on, sync, grant and report
    input wire [     `KD_Q_W+1:0] go_len_follow,  // grant and report
    input wire [    `KD_OH_W-1:0] go_report,
    input wire [  `KD_TIME_W-1:0] go_frame_len,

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
    output wire                  done,
    output wire [`KD_TIME_W-1:0] last_end,
    output wire                  cnt_map_full,
    output wire                  cnt_frame_split
);

  localparam TW = `KD_TIME_W;
  localparam QW = `KD_Q_W;
  localparam LEN_W = `KD_Q_W + 2;
  localparam HW = `KD_OH_W + 1;

  // SEQUENCER STATES
  localparam [3:0] PS_IDLE = 4'd0;
  localparam [3:0] PS_SETTLE = 4'd1;
  localparam [3:0] PS_ANCHOR = 4'd2;
  localparam [3:0] PS_BOUND = 4'd3;
  localparam [3:0] PS_FIT = 4'd4;
  localparam [3:0] PS_DECIDE = 4'd5;
  localparam [3:0] PS_HAND = 4'd6;
  localparam [3:0] PS_ANNOUNCE = 4'd7;
  localparam [3:0] PS_WAIT = 4'd8;
  localparam [3:0] PS_MESSAGE = 4'd9;

  // FRAME BOUNDARIES
  // Both ends are registered from the timer, so they lag it by a clock. The hold is
  // raised a clock before they are read to cover that.
  wire [TW-1:0] frame_start = ft[`KD_FT_START];
  reg  [TW-1:0] bound1_reg;  // start of frame C + 1
  reg  [TW-1:0] bound2_reg;  // start of frame C + 2

  always @(posedge clk) begin
    bound1_reg <= ft[`KD_FT_START] + ft[`KD_FT_LEN];
    bound2_reg <= ft[`KD_FT_START] + ft[`KD_FT_LEN] + ft[`KD_FT_NEXT_LEN];
  end

  // WINDOW
  reg [3:0] state_reg;
  reg hold_reg;
  reg handed_reg;  // the part was taken in the previous clock
  reg message_reg;
  reg [`KD_GT_W-1:0] type_reg;
  reg [`KD_LINK_W-1:0] link_reg;
  reg [`KD_ONU_W-1:0] onu_reg;
  reg [`KD_LLID_W-1:0] llid_reg;
  reg [`KD_SERIAL_W-1:0] serial_reg;
  reg [`KD_OH_W:0] start_ovh_reg;
  reg [`KD_OH_W-1:0] report_reg;
  reg [TW-1:0] frame_len_reg;
  reg [TW-1:0] lead_start_reg;
  reg [TW-1:0] sei_reg;
  reg [LEN_W-1:0] len_follow_reg;
  reg first_reg;
  reg follower_reg;
  reg part_moved_reg;  // moved on from a full frame in this attempt
  reg full_moved_reg;
  reg split_reg;
  reg [TW-1:0] first_start_reg;

  // PART
  reg [TW-1:0] part_start_reg;
  reg [HW-1:0] head_reg;
  reg [QW-1:0] data_left_reg;
  reg [LEN_W-1:0] len_lead_reg;
  reg [LEN_W-1:0] len_reg;
  reg [LEN_W-1:0] data_report_reg;

  // DECISION PIPELINE
  reg [TW-1:0] part_end_reg;
  reg [TW-1:0] part_head_end_reg;
  reg before1_reg;
  reg before2_reg;
  reg at_start_reg;
  reg sei_after1_reg;
  reg sei_after2_reg;
  reg too_long_reg;
  reg [TW-1:0] bound_reg;
  reg [TW-1:0] room_reg;
  reg fits_reg;
  reg wait_reg;
  reg full_reg;
  reg next_reg;
  reg sei_after_reg;

  // RECORDS
  reg [`KD_MQ_W-1:0] mq_reg;
  reg [`KD_PW_W-1:0] pw_reg;
  reg last_reg;
  reg [TW-1:0] next_start_reg;
  reg full_count_reg;
  reg split_count_reg;

  wire gate = (type_reg == `KD_GT_GATE);
  wire window_state = (state_reg != PS_IDLE) & (state_reg != PS_MESSAGE);

  // HANDSHAKES
  assign m_mq_valid = ((state_reg == PS_HAND) | (state_reg == PS_MESSAGE)) & ~tl_restart;
  assign pw_valid   = (state_reg == PS_ANNOUNCE) & ~mpcp_load;

  wire mq_fire = m_mq_valid & m_mq_ready;
  wire pw_fire = pw_valid & pw_ready;

  // ANCHOR STEP
  // A follower needs its tail inside an open frame, after F_C and not on a frame
  // start. Otherwise it is placed as the leader it would have been. A later part
  // whose frame closed while the part before it was announced moves up to F_C.
  wire [TW-1:0] start_after_c = part_start_reg - frame_start;
  wire [TW-1:0] start_before2 = part_start_reg - bound2_reg;
  wire tail_inside = ~start_after_c[TW-1] & (start_after_c != {TW{1'b0}}) & start_before2[TW-1] &
      (part_start_reg != bound1_reg);
  wire [TW-1:0] lead_after_c = lead_start_reg - frame_start;
  wire [TW-1:0] lead_anchor = lead_after_c[TW-1] ? frame_start : lead_start_reg;
  wire [TW-1:0] own_anchor = start_after_c[TW-1] ? frame_start : part_start_reg;
  wire keep_follower = follower_reg & tail_inside;

  // BOUND STEP
  wire [TW-1:0] before1_diff = part_start_reg - bound1_reg;
  wire [TW-1:0] before2_diff = part_start_reg - bound2_reg;
  wire [TW-1:0] sei_after1_diff = bound1_reg - sei_reg;
  wire [TW-1:0] sei_after2_diff = bound2_reg - sei_reg;

  // FIT STEP
  wire [TW-1:0] bound = before1_reg ? bound1_reg : bound2_reg;
  wire [TW-1:0] fit_gap = bound - part_end_reg;
  wire [TW-1:0] room = bound - part_head_end_reg;

  // DECIDE STEP
  wire room_left = ~room_reg[TW-1] & (room_reg != {TW{1'b0}});
  wire [TW:0] data_over = {{(TW - QW + 1) {1'b0}}, data_left_reg} - {1'b0, room_reg};
  wire data_exceeds = ~data_over[TW] & (data_over != {(TW + 1) {1'b0}});
  wire [QW-1:0] part_data = data_exceeds ? room_reg[QW-1:0] : data_left_reg;
  wire [QW-1:0] data_after = data_exceeds ? data_over[QW-1:0] : {QW{1'b0}};
  wire no_data = (data_left_reg == {QW{1'b0}}) | ~room_left;
  wire decide = (state_reg == PS_DECIDE);

  wire leader_skip = gate & first_reg & ~follower_reg & ~at_start_reg & ~room_left;
  wire window_skip = ~gate & ~at_start_reg & ~too_long_reg;
  wire last_anyway = at_start_reg & no_data;
  wire move_full = ~wait_reg & full_reg;
  wire move_on = ~wait_reg & ~full_reg & ~fits_reg & (leader_skip | window_skip);
  wire place_last = ~wait_reg & ~full_reg & (fits_reg | (gate ? last_anyway : ~window_skip));
  wire place_split = ~wait_reg & ~full_reg & ~fits_reg & gate & ~last_anyway & ~leader_skip;
  wire [TW-1:0] moved_start = (follower_reg & sei_after_reg) ? sei_reg : bound_reg;

  // SEQUENCER
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= PS_IDLE;
    end else if (mpcp_load & window_state) begin
      state_reg <= PS_IDLE;
    end else begin
      case (state_reg)
        PS_IDLE: begin
          if (go) state_reg <= go_message ? PS_MESSAGE : PS_SETTLE;
        end
        PS_SETTLE: state_reg <= PS_ANCHOR;
        PS_ANCHOR: state_reg <= PS_BOUND;
        PS_BOUND: state_reg <= PS_FIT;
        PS_FIT: state_reg <= PS_DECIDE;
        PS_DECIDE: begin
          if (wait_reg) state_reg <= first_reg ? PS_IDLE : PS_WAIT;
          else if (move_full | move_on) state_reg <= PS_BOUND;
          else state_reg <= PS_HAND;
        end
        PS_HAND: begin
          if (mq_fire) state_reg <= PS_ANNOUNCE;
        end
        PS_ANNOUNCE: begin
          if (pw_fire) state_reg <= last_reg ? PS_IDLE : PS_WAIT;
        end
        PS_WAIT: state_reg <= PS_SETTLE;
        default: begin
          if (mq_fire) state_reg <= PS_IDLE;
        end
      endcase
    end
  end

  // CLOSE HOLD
  // Raised on entry to the settle step and dropped after the hand-over, so a close
  // never falls between the decision on a part and kd_map taking it. The wait step
  // between two parts keeps it low for a clock, which lets a due close in.
  always @(posedge clk) begin
    if (!rst_n) begin
      hold_reg   <= 1'b0;
      handed_reg <= 1'b0;
    end else begin
      handed_reg <= mq_fire & ~message_reg;
      if (mpcp_load) hold_reg <= 1'b0;
      else if ((go & ~go_message) | (state_reg == PS_WAIT)) hold_reg <= 1'b1;
      else if (decide & wait_reg) hold_reg <= 1'b0;
      else if (mq_fire) hold_reg <= 1'b0;
    end
  end

  assign close_hold = hold_reg | handed_reg;

  // WINDOW CAPTURE
  always @(posedge clk) begin
    if (!rst_n) begin
      message_reg <= 1'b0;
      first_reg <= 1'b0;
      follower_reg <= 1'b0;
      part_moved_reg <= 1'b0;
      full_moved_reg <= 1'b0;
      split_reg <= 1'b0;
    end else if (go) begin
      message_reg <= go_message;
      first_reg <= 1'b1;
      follower_reg <= go_follower;
      part_moved_reg <= 1'b0;
      full_moved_reg <= 1'b0;
      split_reg <= 1'b0;
    end else begin
      if (state_reg == PS_ANCHOR) follower_reg <= first_reg & keep_follower;
      if (state_reg == PS_WAIT) part_moved_reg <= 1'b0;
      if (decide & move_full) part_moved_reg <= 1'b1;
      if (decide & (place_last | place_split) & part_moved_reg) full_moved_reg <= 1'b1;
      if (decide & (move_full | move_on)) follower_reg <= 1'b0;
      if (decide & place_split) split_reg <= 1'b1;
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
      start_ovh_reg <= go_start_ovh;
      report_reg <= go_report;
      frame_len_reg <= go_frame_len;
      lead_start_reg <= go_lead_start;
      sei_reg <= go_sei;
      len_follow_reg <= go_len_follow;
    end
  end

  // PART DATAPATH
  always @(posedge clk) begin
    if (go) begin
      part_start_reg <= go_start;
      head_reg <= go_follower ? {HW{1'b0}} : go_start_ovh;
      data_left_reg <= go_grant;
      len_lead_reg <= go_len_lead;
    end

    if (state_reg == PS_ANCHOR) begin
      if (first_reg & keep_follower) begin
        head_reg <= {HW{1'b0}};
        len_reg  <= len_follow_reg;
      end else begin
        head_reg <= start_ovh_reg;
        len_reg <= len_lead_reg;
        part_start_reg <= (first_reg & follower_reg) ? lead_anchor : own_anchor;
      end
    end

    if (state_reg == PS_BOUND) begin
      part_end_reg <= part_start_reg + {{(TW - LEN_W) {1'b0}}, len_reg};
      part_head_end_reg <= part_start_reg + {{(TW - HW) {1'b0}}, head_reg};
      before1_reg <= before1_diff[TW-1];
      before2_reg <= before2_diff[TW-1];
      at_start_reg <= (part_start_reg == frame_start) | (part_start_reg == bound1_reg);
      sei_after1_reg <= sei_after1_diff[TW-1];
      sei_after2_reg <= sei_after2_diff[TW-1];
      too_long_reg <= {{(TW - LEN_W) {1'b0}}, len_reg} > frame_len_reg;
    end

    if (state_reg == PS_FIT) begin
      bound_reg <= bound;
      room_reg <= room;
      fits_reg <= ~fit_gap[TW-1];
      wait_reg <= ~ft_run | ~before2_reg | (~before1_reg & ~next_free);
      full_reg <= before1_reg ? frame_full[0] : frame_full[1];
      next_reg <= ~before1_reg;
      sei_after_reg <= before1_reg ? sei_after1_reg : sei_after2_reg;
    end

    // A move is decided again on the same frames, with the hold kept up, so that a
    // close cannot fall between a move and the placement it leads to.
    if (decide) begin
      if (move_full | move_on) begin
        part_start_reg <= move_full ? moved_start : bound_reg;
        head_reg <= start_ovh_reg;
        len_reg <= len_lead_reg;
      end else if (place_split) begin
        data_left_reg  <= data_after;
        next_start_reg <= bound_reg;
      end
    end

    // The next part's length is summed over the hand-over and announce clocks.
    if (state_reg == PS_HAND)
      data_report_reg <= {2'd0, data_left_reg} + {{(LEN_W - `KD_OH_W) {1'b0}}, report_reg};
    // A later part that waited is taken up again from where the part before it ended.
    if (state_reg == PS_WAIT) part_start_reg <= next_start_reg;
    if (state_reg == PS_ANNOUNCE) begin
      len_lead_reg <= data_report_reg + {{(LEN_W - HW) {1'b0}}, start_ovh_reg};
      if (pw_fire & ~last_reg) begin
        part_start_reg <= next_start_reg;
        head_reg <= start_ovh_reg;
      end
    end
  end

  // PART RECORDS
  wire [TW-1:0] part_stop = place_split ? bound_reg : part_end_reg;
  wire [QW-1:0] part_grant = place_split ? part_data : data_left_reg;

  always @(posedge clk) begin
    if (go & go_message) begin
      mq_reg <= {`KD_MQ_W{1'b0}};
      mq_reg[`KD_MQ_TYPE] <= go_type;
      mq_reg[`KD_MQ_LINK] <= go_link;
      mq_reg[`KD_MQ_ONU] <= go_onu;
      mq_reg[`KD_MQ_LLID] <= go_llid;
      mq_reg[`KD_MQ_SERIAL] <= go_serial;
    end else if (decide & (place_last | place_split)) begin
      mq_reg[`KD_MQ_TYPE] <= type_reg;
      mq_reg[`KD_MQ_LINK] <= link_reg;
      mq_reg[`KD_MQ_ONU] <= onu_reg;
      mq_reg[`KD_MQ_LLID] <= llid_reg;
      mq_reg[`KD_MQ_SERIAL] <= serial_reg;
      mq_reg[`KD_MQ_GRANT] <= part_grant;
      mq_reg[`KD_MQ_BUNDLE] <= first_reg & follower_reg;
      mq_reg[`KD_MQ_MORE] <= place_split;
      mq_reg[`KD_MQ_CONT] <= ~first_reg;
      mq_reg[`KD_MQ_NEXT] <= next_reg;
      mq_reg[`KD_MQ_START] <= part_start_reg;
      mq_reg[`KD_MQ_STOP] <= part_stop;

      pw_reg[`KD_PW_TYPE] <= type_reg;
      pw_reg[`KD_PW_LINK] <= link_reg;
      pw_reg[`KD_PW_ONU] <= onu_reg;
      pw_reg[`KD_PW_SERIAL] <= serial_reg;
      pw_reg[`KD_PW_BUNDLE] <= first_reg & follower_reg;
      pw_reg[`KD_PW_START] <= part_start_reg;
      pw_reg[`KD_PW_END] <= part_stop;
      pw_reg[`KD_PW_GRANT] <= part_grant;
      pw_reg[`KD_PW_MORE] <= place_split;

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
      full_count_reg  <= 1'b0;
      split_count_reg <= 1'b0;
    end else begin
      full_count_reg  <= (state_reg == PS_ANNOUNCE) & pw_fire & last_reg & full_moved_reg;
      split_count_reg <= (state_reg == PS_ANNOUNCE) & pw_fire & last_reg & split_reg;
    end
  end

  // Both are seen by the timeline in the clock they happen. A fire never falls in a
  // load clock, so a finished window is never placed again.
  assign retake = decide & wait_reg & first_reg;
  assign done = ((state_reg == PS_ANNOUNCE) & pw_fire & last_reg) |
      ((state_reg == PS_MESSAGE) & mq_fire);
  assign last_end = pw_reg[`KD_PW_END];
  assign cnt_map_full = full_count_reg;
  assign cnt_frame_split = split_count_reg;

endmodule
