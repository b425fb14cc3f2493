// Unit testbench of the frame timer and of kd_tl's framed placement against models of their rules.
`include "kd_defs.vh"

/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */

module kd_frame_tb;

  typedef bit [31:0] tq_t;

  function automatic bit later(tq_t a, tq_t b);  // a strictly after b
    return $signed(a - b) > 0;
  endfunction

  function automatic bit earlier(tq_t a, tq_t b);
    return $signed(a - b) < 0;
  endfunction

  logic clk;
  initial clk = 0;
  always #5 clk = ~clk;

  `include "kd_unit_util.svh"

  // ---------------------------------------------------------------------------
  // FRAME TIMER
  // ---------------------------------------------------------------------------

  logic rst_n = 0;
  logic [`KD_TIME_W-1:0] f_now = 0;
  logic f_enable = 0;
  logic f_restart = 0;
  logic [`KD_EPOCH_W-1:0] f_epoch = 0;
  logic [`KD_GP_VW-1:0] f_bank0 = '0;
  logic [`KD_GP_VW-1:0] f_bank1 = '0;
  logic [`KD_GP_VW-1:0] f_shadow = '0;
  logic f_swap = 0;
  logic f_hold = 0;
  logic f_ready = 1;
  logic [`KD_TIME_W-1:0] f_write = 0;
  wire f_run;
  wire [`KD_FT_W-1:0] f_ft;
  wire f_close_valid;
  wire [`KD_FT_W-1:0] f_close_data;

  kd_frame u_frame (
      .clk        (clk),
      .rst_n      (rst_n),
      .now        (f_now),
      .ctrl_enable(f_enable),
      .restart    (f_restart),
      .epoch      (f_epoch),
      .gp_bank0   (f_bank0),
      .gp_bank1   (f_bank1),
      .gp_shadow  (f_shadow),
      .commit_swap(f_swap),
      .close_hold (f_hold),
      .close_ready(f_ready),
      .wr_frame   (f_write),
      .ft_run     (f_run),
      .ft         (f_ft),
      .close_valid(f_close_valid),
      .close_data (f_close_data)
  );

  // Timer model. A start, time load or close takes MAP_LEAD and FRAME_LEN of its own clock,
  // and a commit's values are active from the clock after its swap clock. Two grid changes
  // are at least two clocks apart, as in the RTL.
  bit ft_m_run = 0;
  tq_t ft_m_number, ft_m_start, ft_m_len, ft_m_next_len, ft_m_change;
  bit ft_m_settle = 0;
  int ft_closes = 0, ft_restarts = 0, ft_held_closes = 0, ft_commits = 0, ft_regrids = 0;
  int ft_deferred = 0, ft_stalled = 0;
  bit ft_due_held = 0;

  function automatic tq_t param(logic [`KD_GP_VW-1:0] bank, int index);
    return bank[32*index+:32];
  endfunction

  function automatic void frame_timer_step();
    tq_t lead, flen;
    bit [`KD_FT_W-1:0] ft_expect;
    bit due, valid, pending;
    lead = param(f_epoch[0] ? f_bank1 : f_bank0, `KD_GP_MAP_LEAD);
    flen = param(f_epoch[0] ? f_bank1 : f_bank0, `KD_GP_FRAME_LEN);
    ft_expect = ft_m_run ? {ft_m_change, ft_m_next_len, ft_m_len, ft_m_start, ft_m_number} : '0;
    due = ft_m_run && !earlier(f_now, ft_m_start - lead);
    valid = due && !ft_m_settle && !f_hold && !f_restart && !(!ft_m_run && f_enable);

    if (!rst_n) begin
      ft_m_run = 0;
      ft_m_settle = 0;
      return;
    end
    if (f_run !== ft_m_run) fail("ft_run differs from the timer model");
    if (ft_lead_check) begin
      if (valid != ft_lead_raised) fail("MAP_LEAD case set up wrongly");
      else if (ft_lead_raised) ft_lead_raises++;
      else ft_lead_lowers++;
      if (f_close_valid !== valid) ft_lead_wrong++;
      ft_lead_check = 0;
    end
    if (f_ft !== ft_expect) fail($sformatf("ft %h expected %h", f_ft, ft_expect));
    if (f_close_valid !== valid)
      fail($sformatf("close_valid %b expected %b (now %h start %h lead %h settle %b hold %b)",
                     f_close_valid, valid, f_now, ft_m_start, lead, ft_m_settle, f_hold));
    else if (valid && f_close_data !== {64'd0, ft_m_len, ft_m_start, ft_m_number})
      fail("close_data differs from the timer model");

    pending = later(ft_m_change, ft_m_number);
    if (!ft_m_run && f_enable) begin
      ft_m_run = 1;
      ft_m_number = 0;
      ft_m_start = f_now + lead + flen;
      ft_m_len = flen;
      ft_m_next_len = flen;
      ft_m_change = 0;
      ft_m_settle = 1;
    end else if (ft_m_run && f_restart) begin
      ft_m_start = f_now + lead + flen;
      ft_m_len = flen;
      ft_m_next_len = flen;
      ft_m_change = ft_m_number;
      ft_m_settle = 1;
      ft_restarts++;
    end else if (ft_m_settle || !ft_m_run) begin
      ft_m_settle = 0;
    end else if (f_hold) begin
      if (due) ft_due_held = 1;
    end else if (valid && f_ready) begin
      ft_m_start += ft_m_len;
      ft_m_number += 1;
      if (!later(ft_m_change, ft_m_number)) ft_m_len = ft_m_next_len;
      ft_m_settle = 1;
      ft_closes++;
      if (ft_due_held) ft_held_closes++;
      ft_due_held = 0;
    end else if (flen != ft_m_next_len) begin
      if (valid) ft_stalled++;
      if (!pending || earlier(f_write, ft_m_change)) begin
        ft_m_next_len = flen;
        if (earlier(f_write, ft_m_number)) begin
          ft_m_len = flen;
          ft_m_change = ft_m_number;
        end else begin
          ft_m_change = f_write + 1;
        end
        ft_regrids++;
      end else begin
        ft_deferred++;
      end
    end else if (valid) begin
      ft_stalled++;
    end
  endfunction

  // MAP_LEAD CHANGE AT A CLOSE
  // A commit changes only MAP_LEAD so that frame C is due in the first clock of the new
  // epoch with one value and not with the other. A raised value makes it due, while a
  // lowered one takes a close that was due and held in the swap clock back. The close must
  // follow the new value. These commits run after the timeline phases, so that they leave
  // the random stimulus of those phases as it was.
  bit ft_lead_on = 0;
  int ft_lead_wait = 0;
  bit ft_lead_raise_next = 1;
  bit ft_lead_raised;
  bit ft_lead_after = 0;  // the next clock is the first of the new epoch
  bit ft_lead_check = 0;
  int ft_lead_raises = 0, ft_lead_lowers = 0, ft_lead_wrong = 0;

  // Timer stimulus, driven at the falling edge for the next rising edge.
  int ft_hold_left = 0;
  int ft_restart_left = 0;
  bit ft_load_next = 0;
  tq_t ft_load_value;

  // DIRECTED STARTS
  // The timer start and two time loads come in the first clock of an epoch whose commit
  // changed MAP_LEAD and FRAME_LEN, only MAP_LEAD, or only FRAME_LEN. Frame C is then
  // checked against the new values, apart from the timer model.
  longint ft_edge_at[3] = '{300, 3000, 6000};
  int ft_edge = 0;
  int ft_edges_checked = 0;
  tq_t ft_edge_lead, ft_edge_len, ft_edge_start;

  function automatic tq_t shifted(tq_t value, tq_t middle);
    tq_t step = tq_t'($urandom_range(100, 1));
    return value > middle ? value - step : value + step;
  endfunction

  // With g the TQ from now to F_C - MAP_LEAD in the swap clock, a raise needs g >= 2, so
  // that no close is due before the new epoch, and a lowering needs a close already due
  // (g <= 0) with F_C at least 2 TQ ahead.
  function automatic int lead_gap();
    return $signed(ft_m_start - f_now - param(f_epoch[0] ? f_bank1 : f_bank0, `KD_GP_MAP_LEAD));
  endfunction

  function automatic bit lead_case_ready();
    if (ft_lead_raise_next) return lead_gap() >= 2;
    return lead_gap() <= 0 && $signed(ft_m_start - f_now) >= 2;
  endfunction

  // F_C less the new MAP_LEAD is now in the swap clock for a raise, and 2 TQ after it for
  // a lowering, when now has moved at most 1 TQ.
  function automatic tq_t lead_case_value();
    return ft_lead_raise_next ? ft_m_start - f_now : ft_m_start - f_now - 2;
  endfunction

  task automatic frame_timer_drive(longint cycle);
    longint edge_at = ft_edge < 3 ? ft_edge_at[ft_edge] : -100;
    bit edge_quiet = cycle >= edge_at - 6 && cycle <= edge_at + 1;

    if (ft_lead_wait > 0) ft_lead_wait--;

    if (cycle == edge_at + 1) begin
      string what = "time load";
      if (ft_edge == 0) what = "timer start";
      if (f_ft[`KD_FT_START] != ft_edge_start || f_ft[`KD_FT_LEN] != ft_edge_len ||
          f_ft[`KD_FT_NEXT_LEN] != ft_edge_len)
        fail($sformatf({"%s in the first clock after a commit: frame C at %h length %0d, ",
                        "expected %h length %0d"}, what, f_ft[`KD_FT_START], f_ft[`KD_FT_LEN],
                       ft_edge_start, ft_edge_len));
      ft_edges_checked++;
      ft_edge++;
    end

    if (ft_load_next) begin
      f_now = ft_load_value;
      ft_load_next = 0;
    end else if ($urandom_range(3, 0) != 0) begin
      f_now = f_now + 1;
    end

    if (cycle == ft_edge_at[0]) f_enable = 1;
    else if (cycle > ft_edge_at[0] && $urandom_range(200, 0) == 0) f_enable = ~f_enable;

    // A time load raises restart in the load clock and the next, which starts frame C
    // from the loaded now.
    if (ft_restart_left > 0) ft_restart_left--;
    else if (ft_edge > 0 && cycle == edge_at - 1) begin
      ft_restart_left = 2;
      ft_load_next = 1;
      ft_load_value = $urandom;
    end else if (!edge_quiet && !ft_lead_after && cycle > 100 &&
                 $urandom_range(1500, 0) == 0) begin
      ft_restart_left = 2;
      ft_load_next = 1;
      ft_load_value = $urandom_range(1, 0) != 0 ? $urandom : f_now + $urandom_range(100, 0);
    end
    f_restart = ft_restart_left > 0;

    if (ft_hold_left > 0) ft_hold_left--;
    else if ($urandom_range(6, 0) == 0) ft_hold_left = $urandom_range(`KD_MAP_CLOSE_LAT, 1);
    if (ft_lead_after) ft_hold_left = 0;
    f_hold = ft_hold_left > 0;
    f_ready = $urandom_range(3, 0) != 0;

    // The write frame wanders a few frames around C, as kd_tl's does.
    if ($urandom_range(7, 0) == 0) f_write = f_ft[`KD_FT_NUMBER] + $urandom_range(4, 0) - 1;

    // A commit shows its values in the shadow during the swap clock, and the bank not
    // selected by the old epoch takes them at its end, as in kd_reg. Software may write
    // the shadow at other times.
    if (f_swap) begin
      if (f_epoch[0]) f_bank0 = f_shadow;
      else f_bank1 = f_shadow;
      f_epoch = f_epoch + 1;
      f_swap = 0;
      ft_commits++;
      if (cycle == edge_at) ft_edge_start = f_now + ft_edge_lead + ft_edge_len;
      ft_lead_check = ft_lead_after;
      ft_lead_after = 0;
    end else if (ft_lead_on && ft_lead_wait == 0 && !edge_quiet && ft_m_run && !ft_m_settle &&
                 ft_restart_left == 0 && !ft_load_next && lead_case_ready()) begin
      f_shadow = f_epoch[0] ? f_bank1 : f_bank0;
      f_shadow[32*`KD_GP_MAP_LEAD+:32] = lead_case_value();
      if (!ft_lead_raise_next) begin
        ft_hold_left = 1;
        f_hold = 1;
      end
      ft_lead_raised = ft_lead_raise_next;
      ft_lead_raise_next = !ft_lead_raise_next;
      ft_lead_after = 1;
      ft_lead_wait = $urandom_range(600, 300);
      f_swap = 1;
    end else if (cycle == edge_at - 1) begin
      f_shadow = f_epoch[0] ? f_bank1 : f_bank0;
      ft_edge_lead = param(f_shadow, `KD_GP_MAP_LEAD);
      ft_edge_len = param(f_shadow, `KD_GP_FRAME_LEN);
      if (ft_edge != 2) ft_edge_lead = shifted(ft_edge_lead, 100);
      if (ft_edge != 1) ft_edge_len = shifted(ft_edge_len, 150);
      f_shadow[32*`KD_GP_MAP_LEAD+:32] = ft_edge_lead;
      f_shadow[32*`KD_GP_FRAME_LEN+:32] = ft_edge_len;
      f_swap = 1;
    end else if (!edge_quiet && $urandom_range(400, 0) == 0) begin
      f_shadow = f_epoch[0] ? f_bank1 : f_bank0;
      f_shadow[32*`KD_GP_FRAME_LEN+:32] = 32'($urandom_range(300, 16));
      f_shadow[32*`KD_GP_MAP_LEAD+:32] = 32'($urandom_range(200, 0));
      f_swap = 1;
    end else if ($urandom_range(3, 0) == 0) begin
      f_shadow[32*`KD_GP_FRAME_LEN+:32] = $urandom;
      f_shadow[32*`KD_GP_MAP_LEAD+:32] = $urandom;
    end
  endtask

  // ---------------------------------------------------------------------------
  // FRAMED TIMELINE
  // ---------------------------------------------------------------------------

  logic mpcp_tick = 0;
  logic mpcp_load = 0;
  logic [`KD_TIME_W-1:0] mpcp_load_time = 0;
  wire [`KD_TIME_W-1:0] now;
  logic [`KD_EPOCH_W-1:0] epoch = 0;
  logic [`KD_GP_VW-1:0] gp_bank0 = '0;
  logic [`KD_GP_VW-1:0] gp_bank1 = '0;
  logic s_grant_valid = 0;
  wire s_grant_ready;
  logic [`KD_GR_W-1:0] s_grant_data = '0;
  logic s_disc_valid = 0;
  wire s_disc_ready;
  logic [`KD_GR_W-1:0] s_disc_data = '0;
  wire m_gq_valid;
  wire [`KD_QG_W-1:0] m_gq_data;
  wire pw_valid;
  logic pw_ready = 1;
  wire [`KD_PW_W-1:0] pw_data;
  wire [15:0] pw_rtt_max;
  wire rc_valid;
  wire [`KD_CX_W-1:0] rc_data;
  logic ft_run = 0;
  logic [`KD_FT_W-1:0] ft = '0;
  wire close_hold;
  wire [`KD_TIME_W-1:0] wr_frame;
  logic msg_room = 1;
  wire m_mq_valid;
  logic m_mq_ready = 1;
  wire [`KD_MQ_W-1:0] m_mq_data;
  wire lw_valid;
  wire [`KD_PW_W-1:0] lw_data;
  wire tl_restart;
  wire rq_end_valid;
  wire [`KD_EPOCH_W-1:0] rq_end_epoch;
  wire evt_valid;
  wire [31:0] evt_data;
  wire irq_overlap;
  wire [`KD_NCNT-1:0] cnt_inc;

  kd_tl #(
      .FRAMED(1)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .mpcp_tick     (mpcp_tick),
      .mpcp_load     (mpcp_load),
      .mpcp_load_time(mpcp_load_time),
      .now           (now),
      .epoch         (epoch),
      .gp_bank0      (gp_bank0),
      .gp_bank1      (gp_bank1),
      .s_grant_valid (s_grant_valid),
      .s_grant_ready (s_grant_ready),
      .s_grant_data  (s_grant_data),
      .s_disc_valid  (s_disc_valid),
      .s_disc_ready  (s_disc_ready),
      .s_disc_data   (s_disc_data),
      .m_gq_valid    (m_gq_valid),
      .m_gq_ready    (1'b1),
      .m_gq_data     (m_gq_data),
      .pw_valid      (pw_valid),
      .pw_ready      (pw_ready),
      .pw_data       (pw_data),
      .pw_rtt_max    (pw_rtt_max),
      .cx_valid      (1'b0),
      .cx_data       ({`KD_CX_W{1'b0}}),
      .pr_valid      (1'b0),
      .pr_data       ({`KD_PR_W{1'b0}}),
      .rc_valid      (rc_valid),
      .rc_data       (rc_data),
      .ft_run        (ft_run),
      .ft            (ft),
      .close_hold    (close_hold),
      .wr_frame      (wr_frame),
      .msg_room      (msg_room),
      .m_mq_valid    (m_mq_valid),
      .m_mq_ready    (m_mq_ready),
      .m_mq_data     (m_mq_data),
      .lw_valid      (lw_valid),
      .lw_data       (lw_data),
      .tl_restart    (tl_restart),
      .rq_end_valid  (rq_end_valid),
      .rq_end_epoch  (rq_end_epoch),
      .evt_valid     (evt_valid),
      .evt_ready     (1'b1),
      .evt_data      (evt_data),
      .irq_overlap   (irq_overlap),
      .cnt_inc       (cnt_inc)
  );

  // STIMULUS SETTINGS
  int grant_max = 2000;
  int ovh_max = 30;
  int len_min = 600;
  int len_max = 3000;
  int store_size = 512;
  int close_rate = 300;  // closes per 10000 clocks
  int regrid_permille = 10;  // grid changes come from commits, tens of clocks apart at most
  int bundle_pct = 30;
  int onu_count = 4;
  int disc_pct = 10;
  int message_pct = 5;
  int room_pct = 80;
  int load_permille = 0;
  int pw_stall_pct = 20;
  int gap_max = 6;
  bit [15:0] gate_lead = 40;
  bit [15:0] tolerance = 0;  // RX_TOLERANCE

  // BENCH FRAMES
  // The part of kd_frame and kd_map that the timeline sees: the grid, the closes and
  // the window store. Changes are decided in one clock and seen after the next edge.
  tq_t fr_number = 0;
  tq_t fr_start = 0;
  tq_t fr_len = 0;
  tq_t fr_next_len = 0;
  tq_t fr_change = 0;
  bit fr_run = 0;
  bit fr_close_due = 0;
  bit fr_restart_due = 0;
  bit fr_regrid_due = 0;
  tq_t fr_regrid_len;
  tq_t fr_regrid_write;
  int store_used = 0;
  int part_count[tq_t];  // parts per frame number since the last load

  function automatic tq_t frame_len_of(tq_t k);
    return later(fr_change, k) ? fr_len : fr_next_len;
  endfunction

  // Start of frame k, which is at or after C.
  function automatic tq_t frame_start_of(tq_t k);
    tq_t start = fr_start;
    for (tq_t j = fr_number; j != k; j++) start += frame_len_of(j);
    return start;
  endfunction

  // Frame that holds time t, at or after F_C.
  function automatic tq_t frame_of(tq_t t);
    tq_t k = fr_number;
    tq_t start = fr_start;
    while (!earlier(t, start + frame_len_of(k))) begin
      start += frame_len_of(k);
      k++;
    end
    return k;
  endfunction

  task automatic frames_apply();
    if (fr_restart_due) begin
      fr_start = now + tq_t'($urandom_range(3000, 0));
      fr_len = tq_t'($urandom_range(len_max, len_min));
      fr_next_len = fr_len;
      fr_change = fr_number;
      store_used = 0;
      part_count.delete();
    end else if (fr_close_due) begin
      if (part_count.exists(fr_number)) store_used -= part_count[fr_number];
      fr_start += fr_len;
      fr_number += 1;
      if (!later(fr_change, fr_number)) fr_len = fr_next_len;
    end else if (fr_regrid_due) begin
      fr_next_len = fr_regrid_len;
      if (earlier(fr_regrid_write, fr_number)) begin
        fr_len = fr_regrid_len;
        fr_change = fr_number;
      end else begin
        fr_change = fr_regrid_write + 1;
      end
    end
    fr_close_due = 0;
    fr_restart_due = 0;
    fr_regrid_due = 0;
    ft_run = fr_run;
    ft = fr_run ? {fr_change, fr_next_len, fr_len, fr_start, fr_number} : '0;
  endtask

  // REQUESTS
  typedef struct {
    bit [3:0] kind;
    bit [7:0] link;
    bit [6:0] onu;
    bit [14:0] llid;
    bit [7:0] serial;
    int unsigned grant;
    bit [15:0] rtt;
    bit bundle;
    bit [15:0] laser_on;
    bit [15:0] sync;
    bit [15:0] report;
    bit [15:0] laser_off;
    bit [15:0] guard;
    bit from_grant;
  } request_t;

  typedef struct {
    tq_t start;
    tq_t stop;
    tq_t next;  // start of the next part
    int unsigned data;
    bit more;
    bit bundle;
    tq_t frame;
  } part_t;

  bit [15:0] onu_lon[128];
  bit [15:0] onu_sync[128];
  bit [15:0] onu_report[128];
  bit [15:0] onu_loff[128];
  bit [15:0] onu_guard[128];
  bit [7:0] serial_of[256];

  function automatic void new_onus();
    foreach (onu_lon[i]) begin
      onu_lon[i] = 16'($urandom_range(ovh_max, 0));
      onu_sync[i] = 16'($urandom_range(ovh_max, 0));
      onu_report[i] = 16'($urandom_range(ovh_max, 0));
      onu_loff[i] = 16'($urandom_range(ovh_max, 0));
      onu_guard[i] = 16'($urandom_range(ovh_max, 0));
    end
  endfunction

  // Grant, overhead and record mix of the random phases, restored after a directed round
  function automatic void default_mix();
    grant_max = 2500;
    ovh_max = 20;
    onu_count = 2;
    disc_pct = 10;
    message_pct = 5;
    new_onus();
  endfunction

  function automatic request_t make_request(bit from_disc);
    request_t r;
    r.onu = 7'($urandom_range(onu_count - 1, 0));
    r.link = {1'b0, r.onu};
    r.llid = 15'($urandom);
    r.rtt = 16'($urandom_range(300, 0));
    r.bundle = $urandom_range(99, 0) < bundle_pct;
    r.grant = $urandom_range(grant_max, 0);
    if ($urandom_range(9, 0) == 0) r.grant = 0;
    r.laser_on = onu_lon[r.onu];
    r.sync = onu_sync[r.onu];
    r.report = onu_report[r.onu];
    r.laser_off = onu_loff[r.onu];
    r.guard = onu_guard[r.onu];
    r.from_grant = !from_disc;
    r.kind = `KD_GT_GATE;
    if (from_disc) begin
      r.bundle = 0;
      if ($urandom_range(disc_pct + message_pct - 1, 0) < message_pct)
        r.kind = $urandom_range(1, 0) != 0 ? `KD_GT_REGISTER : `KD_GT_DEREGISTER;
      else begin
        r.kind = $urandom_range(1, 0) != 0 ? `KD_GT_DISC : `KD_GT_RANGE;
        if ($urandom_range(3, 0) == 0) r.grant = len_max + $urandom_range(500, 0);
      end
      if (r.kind == `KD_GT_DISC) begin
        r.link = 0;
        r.llid = `KD_LLID_BCAST;
      end
      r.serial = 8'($urandom);
    end else begin
      serial_of[r.link] += 1;
      r.serial = serial_of[r.link];
    end
    return r;
  endfunction

  function automatic bit [`KD_GR_W-1:0] request_word(request_t r);
    bit [`KD_GR_W-1:0] g = '0;
    bit [`KD_OP_W-1:0] op = '0;
    op[`KD_OP_LON] = r.laser_on;
    op[`KD_OP_SYNC] = r.sync;
    op[`KD_OP_RPT] = r.report;
    op[`KD_OP_LOFF] = r.laser_off;
    op[`KD_OP_GUARD] = r.guard;
    g[`KD_GR_TYPE] = r.kind;
    g[`KD_GR_LINK] = r.link;
    g[`KD_GR_ONU] = r.onu;
    g[`KD_GR_LLID] = r.llid;
    g[`KD_GR_SERIAL] = r.serial;
    g[`KD_GR_EPOCH] = epoch;
    g[`KD_GR_CYCLE] = 16'($urandom);
    g[`KD_GR_GRANT] = 24'(r.grant);
    g[`KD_GR_RTT] = r.rtt;
    g[`KD_GR_BUNDLE] = r.bundle;
    g[`KD_GR_OP] = op;
    return g;
  endfunction

  // PLACEMENT MODEL
  tq_t m_now = 0;
  tq_t m_sei = 0;
  bit m_tail_valid = 0;
  bit m_tail_gate = 0;
  bit [6:0] m_tail_onu;
  tq_t m_tail_end;
  bit [15:0] m_tail_lead_rtt;
  bit m_write_valid = 0;
  tq_t m_write;  // furthest frame that holds a part
  tq_t m_ends[$];  // ends of the last eight parts announced since reset or load
  tq_t m_reaches[$];  // latest E + T up to each of those parts

  bit m_flight = 0;
  request_t m_req;
  int m_part = 0;  // parts handed over
  bit m_window_follower;
  tq_t m_next_start;
  int unsigned m_data_left;
  tq_t m_first_start;
  bit [`KD_PW_W-1:0] m_pw_expect[$];
  bit [`KD_PW_W-1:0] announced[$];  // every part announced, for directed checks
  bit m_pw_last[$];
  longint m_flight_since;
  int m_ready_run = 0;

  bit full_due = 0, full_expect = 0;
  bit count_due = 0, count_split_due;
  int exp_map_full = 0, got_map_full = 0;
  int exp_split = 0, got_split = 0;
  int n_windows = 0, n_split = 0, n_full = 0, n_followers = 0, n_fallback = 0;
  int n_skip = 0, n_last_anyway = 0, n_disc_moved = 0, n_disc_long = 0, n_messages = 0;
  int n_loads_mid = 0, n_waits = 0, n_later_frame = 0, n_step1 = 0, n_follower_full = 0;
  int n_regrids = 0, n_store_full = 0, n_room_blocked = 0, n_grant_past = 0;
  int n_short_split = 0, n_follower_skip = 0;
  int n_load_ahead = 0;
  int n_bound_first = 0, n_bound_leader = 0, n_bound_part = 0, n_bound_skip = 0;
  int n_order_checked = 0;
  int ready_run_max = 0;

  // Placement of the first part of the last window: clocks from its request and frame
  longint first_part_clocks;
  tq_t first_part_frame;

  // Clear time of the last part handed over, and the bound it sets on the first part
  // after a time load, on the new time base
  bit o_clear_valid = 0;
  tq_t o_clear;
  bit order_due = 0;
  tq_t order_bound;

  // Spacing bound from the reach of the part eight places back.
  function automatic bit bound_of(output tq_t bound);
    if (m_reaches.size() < 8) return 0;
    bound = m_reaches[0] + tq_t'(tolerance) + 1;
    return 1;
  endfunction

  function automatic bit is_message(bit [3:0] kind);
    return kind == `KD_GT_REGISTER || kind == `KD_GT_DEREGISTER;
  endfunction

  // Part the rules give now for the window in flight, or 0 while it must wait.
  function automatic bit plan(output part_t p, output bit moved, input bit count);
    tq_t s, x, reach, fs, k, kt, bound, lead_start;
    bit bounded = bound_of(bound);
    int h;
    int unsigned d = m_data_left;
    int unsigned head = 32'(m_req.laser_on) + 32'(m_req.sync);
    bit first = (m_part == 0);
    bit follower = 0;
    bit candidate;
    bit gate = (m_req.kind == `KD_GT_GATE);
    longint len;
    longint room;
    bit at_start;
    moved = 0;
    p = '{default: 0};
    if (!fr_run || store_used >= store_size) return 0;

    if (first) begin
      reach = m_now + tq_t'(gate_lead) + tq_t'(m_req.rtt);
      candidate = gate && m_req.bundle && m_tail_valid && m_tail_gate &&
          m_tail_onu == m_req.onu && !earlier(m_tail_end, reach);
      if (count && candidate && bounded && earlier(m_tail_end, bound)) n_bound_leader++;
      candidate = candidate && !(bounded && earlier(m_tail_end, bound));
      if (candidate && later(m_tail_end, fr_start)) begin
        kt = frame_of(m_tail_end);
        follower = m_tail_end != frame_start_of(kt);
      end
      if (count && candidate && !follower) n_fallback++;
      lead_start = later(m_sei, reach) ? m_sei : reach;
      if (bounded && later(bound, lead_start)) begin
        lead_start = bound;
        if (count && !follower) n_bound_first++;
      end
      s = follower ? m_tail_end : lead_start;
      h = follower ? 0 : head;
    end else begin
      s = m_next_start;
      if (bounded && later(bound, s)) begin
        s = bound;
        if (count) n_bound_part++;
      end
      h = head;
    end

    for (int guard_loop = 0; guard_loop < 8; guard_loop++) begin
      if (!follower && earlier(s, fr_start)) begin
        s = fr_start;
        if (count) n_step1++;
      end
      k = frame_of(s);
      fs = frame_start_of(k);
      x = fs + frame_len_of(k);

      if (part_count.exists(k) && part_count[k] >= `KD_MAP_DEPTH) begin
        if (count && follower) n_follower_full++;
        s = (follower && later(m_sei, x)) ? m_sei : x;
        follower = 0;
        h = head;
        moved = 1;
        continue;
      end

      len = longint'(h) + longint'(d) + longint'(m_req.report);
      at_start = (s == fs);
      p.start = s;
      p.frame = k;
      p.bundle = first && follower;
      if (!later(s + tq_t'(len), x)) begin
        p.stop = s + tq_t'(len);
        p.data = d;
        return 1;
      end
      if (gate) begin
        room = longint'($signed(x - s)) - longint'(h);
        if (at_start && (d == 0 || room <= 0)) begin
          if (count) n_last_anyway++;
          p.stop = s + tq_t'(len);
          p.data = d;
          return 1;
        end
        if (d == 0 || room <= 0) begin
          if (count && first) n_skip++;
          if (count && !first) n_bound_skip++;
          if (count && follower) n_follower_skip++;
          s = (follower && later(m_sei, x)) ? m_sei : x;
          follower = 0;
          h = head;
          continue;
        end
        p.data = (longint'(d) > room) ? int'(room) : d;
        p.stop = s + tq_t'(h) + tq_t'(p.data);
        p.next = x;
        p.more = 1;
        if (count && p.stop != x) n_short_split++;
        return 1;
      end
      if (len <= longint'(frame_len_of(k))) begin
        if (count) n_disc_moved++;
        s = x;
        continue;
      end
      if (count) n_disc_long++;
      p.stop = s + tq_t'(len);
      p.data = d;
      return 1;
    end
    fail("placement model did not settle");
    return 0;
  endfunction

  // SEI keeps its distance ahead of now through a load.
  function automatic void model_load(tq_t value);
    tq_t lead = m_sei - m_now;
    if (lead[31]) lead = 0;
    if (lead != 0) n_load_ahead++;
    m_now = value;
    m_sei = value + lead;
    m_tail_valid = 0;
    m_write_valid = 0;
    m_ends.delete();
    m_reaches.delete();
    if (m_flight && !is_message(m_req.kind)) begin
      if (m_part > 0 || m_pw_expect.size() > 0) n_loads_mid++;
      m_part = 0;
      m_data_left = m_req.grant;
      m_pw_expect.delete();
      m_pw_last.delete();
    end
  endfunction

  function automatic void model_accept(request_t r, longint cycle);
    m_flight = 1;
    m_req = r;
    m_part = 0;
    m_data_left = r.grant;
    m_flight_since = cycle;
    m_ready_run = 0;
    if (later(m_now, m_sei)) m_sei = m_now;
    if (m_tail_valid && $signed(m_tail_end - m_now) < $signed({16'd0, gate_lead}))
      m_tail_valid = 0;
  endfunction

  function automatic void check_part(bit [`KD_MQ_W-1:0] seen);
    bit [`KD_MQ_W-1:0] want = '0;
    bit [`KD_PW_W-1:0] pw = '0;
    part_t p;
    bit moved;
    want[`KD_MQ_TYPE] = m_req.kind;
    want[`KD_MQ_LINK] = m_req.link;
    want[`KD_MQ_ONU] = m_req.onu;
    want[`KD_MQ_LLID] = m_req.llid;
    want[`KD_MQ_SERIAL] = m_req.serial;
    if (is_message(m_req.kind)) begin
      if (seen !== want) fail($sformatf("message record %h expected %h", seen, want));
      n_messages++;
      m_flight = 0;
      return;
    end
    if (!plan(p, moved, 1)) begin
      fail($sformatf("part handed over while the rules wait (link %0d part %0d)", m_req.link,
                     m_part));
      return;
    end
    if (m_part == 0) m_window_follower = p.bundle;
    want[`KD_MQ_GRANT] = 24'(p.data);
    want[`KD_MQ_BUNDLE] = p.bundle;
    want[`KD_MQ_MORE] = p.more;
    want[`KD_MQ_CONT] = m_part > 0;
    want[`KD_MQ_START] = p.start;
    want[`KD_MQ_STOP] = p.stop;
    want[`KD_MQ_RTT] = m_window_follower ? m_tail_lead_rtt : m_req.rtt;
    want[`KD_MQ_FRAME] = p.frame;
    if (seen !== want) begin
      fail($sformatf("part %0d of link %0d: %h expected %h", m_part, m_req.link, seen, want));
      $display("  grid C %h F_C %h len %h next %h change %h, write %h, sei %h tail %b/%h",
               fr_number, fr_start, fr_len, fr_next_len, fr_change, m_write, m_sei,
               m_tail_valid, m_tail_end);
    end
    if (p.bundle) n_followers++;
    if (p.frame != fr_number) n_later_frame++;
    if (moved) begin
      n_full++;
      exp_map_full++;
    end
    full_due = 1;
    full_expect = moved;
    if (m_part == 0) begin
      m_first_start = p.start;
      first_part_clocks = cycle - m_flight_since;
      first_part_frame = p.frame;
    end
    o_clear_valid = 1;
    o_clear = p.stop + tq_t'(m_req.laser_off) + tq_t'(m_req.guard);
    pw[`KD_PW_TYPE] = m_req.kind;
    pw[`KD_PW_LINK] = m_req.link;
    pw[`KD_PW_ONU] = m_req.onu;
    pw[`KD_PW_SERIAL] = m_req.serial;
    pw[`KD_PW_BUNDLE] = p.bundle;
    pw[`KD_PW_START] = p.start;
    pw[`KD_PW_END] = p.stop;
    pw[`KD_PW_GRANT] = 24'(p.data);
    pw[`KD_PW_MORE] = p.more;
    pw[`KD_PW_TOL] = tolerance;
    m_pw_expect.push_back(pw);
    m_pw_last.push_back(!p.more);
    // SEI moves up with every part handed over.
    m_sei = p.stop + tq_t'(m_req.laser_off) + tq_t'(m_req.guard);
    m_part++;
    m_data_left -= p.data;
    m_next_start = p.next;
    if (!part_count.exists(p.frame)) part_count[p.frame] = 0;
    part_count[p.frame]++;
    store_used++;
    m_write_valid = 1;
    m_write = p.frame;
  endfunction

  function automatic void check_announce(bit [`KD_PW_W-1:0] seen, bit lw, bit rq_end);
    bit [`KD_PW_W-1:0] want;
    bit last;
    bit [`KD_PW_W-1:0] window;
    tq_t reach;
    if (m_pw_expect.size() == 0) begin
      fail("placed window announced that no part explains");
      return;
    end
    want = m_pw_expect.pop_front();
    last = m_pw_last.pop_front();
    if (seen !== want) fail($sformatf("pw %h expected %h", seen, want));
    m_ends.push_back(seen[`KD_PW_END]);
    if (m_ends.size() > 8) void'(m_ends.pop_front());
    reach = want[`KD_PW_END] + tq_t'(want[`KD_PW_TOL]);
    if (m_reaches.size() > 0 && !later(reach, m_reaches[$])) reach = m_reaches[$];
    m_reaches.push_back(reach);
    if (m_reaches.size() > 8) void'(m_reaches.pop_front());
    announced.push_back(seen);
    if (lw !== last) fail("link window write not exactly with the last part");
    window = want;
    window[`KD_PW_START] = m_first_start;
    if (last && lw_data !== window) fail($sformatf("link window %h expected %h", lw_data, window));
    if (rq_end !== (last && m_req.from_grant)) fail("rq_end_valid not with the last part");
    if (!last) return;
    n_windows++;
    count_due = 1;
    count_split_due = m_part > 1;
    if (m_part > 1) begin
      exp_split++;
      n_split++;
    end
    m_sei = want[`KD_PW_END] + tq_t'(m_req.laser_off) + tq_t'(m_req.guard);
    if (!m_window_follower || m_req.kind != `KD_GT_GATE) m_tail_lead_rtt = m_req.rtt;
    m_tail_valid = 1;
    m_tail_gate = m_req.kind == `KD_GT_GATE;
    m_tail_onu = m_req.onu;
    m_tail_end = want[`KD_PW_END];
    m_flight = 0;
  endfunction

  // MAIN LOOP
  longint cycle = 0;
  int quiet = 0;
  request_t grant_offer;
  request_t disc_offer;
  bit grant_offering = 0;
  bit disc_offering = 0;
  int requests_left = 0;
  int gap_left = 0;
  int timer_start_at = 0;

  task automatic step();
    bit grant_fire, disc_fire, mq_fire, pw_fire, load, idle, disc_message;
    tq_t load_value;
    part_t p;
    bit moved;
    cycle++;
    frames_apply();

    // inputs for this clock
    idle = !m_flight && !grant_offering && !disc_offering;
    load = rst_n && load_permille > 0 && $urandom_range(999, 0) < load_permille;
    load_value = $urandom_range(1, 0) != 0 ? m_now + $urandom_range(5000, 0) : $urandom;
    if (load_request) begin
      load = rst_n;
      load_value = load_target;
      load_request = 0;
    end
    mpcp_load = load;
    mpcp_load_time = load_value;
    mpcp_tick = rst_n && idle && $urandom_range(1, 0) != 0;
    pw_ready = $urandom_range(99, 0) >= pw_stall_pct;
    m_mq_ready = is_message(m_mq_data[`KD_MQ_TYPE]) || store_used < store_size;
    msg_room = $urandom_range(99, 0) < room_pct;
    if (mpcp_tick) quiet = 0;
    else quiet++;
    if (!m_flight && requests_left > 0 && quiet >= 3 && !grant_offering && !disc_offering) begin
      if (gap_left > 0) gap_left--;
      else begin
        if ($urandom_range(99, 0) < disc_pct + message_pct) begin
          disc_offer = make_request(1);
          disc_offering = 1;
          // A message can meet a grant that must pass it while kd_map has no room.
          if (is_message(disc_offer.kind) && $urandom_range(1, 0) != 0) begin
            grant_offer = make_request(0);
            grant_offering = 1;
          end
        end else begin
          grant_offer = make_request(0);
          grant_offering = 1;
        end
        mpcp_tick = 0;
      end
    end
    s_grant_valid = grant_offering;
    s_disc_valid = disc_offering;
    s_grant_data = request_word(grant_offer);
    s_disc_data = request_word(disc_offer);
    #1;

    // outputs of this clock
    grant_fire = s_grant_valid && s_grant_ready;
    disc_fire = s_disc_valid && s_disc_ready;
    mq_fire = m_mq_valid && m_mq_ready;
    pw_fire = pw_valid && pw_ready;
    if (!rst_n) return;
    if (now !== m_now) fail($sformatf("now %h expected %h", now, m_now));
    if (m_gq_valid) fail("m_gq_valid raised in the framed build");
    if (cnt_inc[`KD_C_OVERLAP]) fail("overlap guard fired");
    if (cnt_inc[`KD_C_MAP_FULL]) got_map_full++;
    if (cnt_inc[`KD_C_FRAME_SPLIT]) got_split++;
    if (cnt_inc[`KD_C_MAP_FULL] !== (full_due && full_expect))
      fail("MAP_FULL pulse differs from the part before it");
    if (cnt_inc[`KD_C_FRAME_SPLIT] !== (count_due && count_split_due))
      fail("FRAME_SPLIT pulse differs from the window before it");
    full_due = 0;
    count_due = 0;
    if (lw_valid && !pw_fire) fail("link window write without an announced part");
    if (rq_end_valid && !pw_fire) fail("rq_end_valid without an announced part");
    if ((grant_fire || disc_fire) && m_flight) fail("request taken while one is in flight");
    if (grant_fire && disc_fire) fail("both request inputs taken in one clock");

    // A message waits while kd_map has no room for it, and a grant passes it.
    disc_message = disc_offering && is_message(disc_offer.kind);
    if (!m_flight && quiet > 1 && disc_offering && !load) begin
      if (disc_message && !msg_room) begin
        n_room_blocked++;
        if (disc_fire) fail("message taken while kd_map has no room");
        if (grant_offering) begin
          n_grant_past++;
          if (!grant_fire) fail("grant held behind a message that has no room");
        end
      end
    end

    if (grant_fire || disc_fire) begin
      model_accept(grant_fire ? grant_offer : disc_offer, cycle);
      if (grant_fire) grant_offering = 0;
      else disc_offering = 0;
      if (!grant_offering && !disc_offering) requests_left--;
      gap_left = $urandom_range(gap_max, 0);
    end
    // No part placed after a time load starts before the last part placed before it
    // has cleared, on the new time base.
    if (mq_fire && order_due && !is_message(m_mq_data[`KD_MQ_TYPE])) begin
      if (earlier(m_mq_data[`KD_MQ_START], order_bound))
        fail($sformatf("part at %h after a time load, before the clear time %h of the last one before",
                       m_mq_data[`KD_MQ_START], order_bound));
      n_order_checked++;
      order_due = 0;
    end
    if (mq_fire) begin
      if (!m_flight) fail("map queue record without a request");
      else check_part(m_mq_data);
    end
    if (pw_fire) begin
      if (!m_flight) fail("placed window without a request");
      else check_announce(pw_data, lw_valid, rq_end_valid);
    end
    if (load && (o_clear_valid || order_due)) begin
      tq_t base = order_due ? order_bound : o_clear;
      tq_t lead = base - m_now;
      order_bound = load_value + (lead[31] ? 0 : lead);
      order_due = 1;
      o_clear_valid = 0;
    end
    if (load) model_load(load_value);
    else if (mpcp_tick) m_now++;

    // A part the rules allow must not wait for long.
    if (m_flight && !is_message(m_req.kind) && m_pw_expect.size() == 0 && !load) begin
      if (plan(p, moved, 0)) begin
        m_ready_run++;
        if (m_ready_run > ready_run_max) ready_run_max = m_ready_run;
        // The frame search is bounded, but closes and grid changes in every few clocks
        // restart it, and the bench frames can be tiny.
        if (m_ready_run > 3 * `KD_TL_SEARCH_MAX) begin
          fail($sformatf("link %0d part %0d not handed over although the rules allow it",
                         m_req.link, m_part));
          m_ready_run = 0;
        end
      end else begin
        m_ready_run = 0;
        n_waits++;
        if (fr_run && store_used >= store_size) n_store_full++;
      end
    end else begin
      m_ready_run = 0;
    end
    // Waits for closes that drain the store can be long, so this only catches a hang.
    if (m_flight && cycle - m_flight_since > 300000) begin
      fail("window in flight for 300000 clocks");
      $display("  link %0d part %0d, store %0d of %0d, C %h F_C %h len %h, now %h sei %h, next start %h",
               m_req.link, m_part, store_used, store_size, fr_number, fr_start, fr_len, m_now, m_sei,
               m_next_start);
      foreach (part_count[f]) $display("  frame %h holds %0d parts", f, part_count[f]);
      m_flight_since = cycle;
    end

    // frame changes at the coming edge
    if (load) begin
      fr_restart_due = fr_run;
    end else if (fr_run && !close_hold) begin
      if ($urandom_range(9999, 0) < close_rate) begin
        fr_close_due = 1;
      end else if ($urandom_range(999, 0) < regrid_permille &&
                   (!later(fr_change, fr_number) || earlier(wr_frame, fr_change))) begin
        fr_regrid_due = 1;
        fr_regrid_len = tq_t'($urandom_range(len_max, len_min));
        fr_regrid_write = wr_frame;
        n_regrids++;
        if (m_write_valid && earlier(wr_frame, m_write))
          fail("write frame behind the furthest frame holding a part");
      end
    end
    if (!fr_run && cycle >= longint'(timer_start_at)) begin
      fr_run = 1;
      fr_restart_due = 1;
    end
  endtask

  task automatic run_phase(string name, int count);
    requests_left = count;
    while (requests_left > 0 || m_flight || grant_offering || disc_offering) begin
      @(negedge clk);
      step();
      frame_timer_drive(cycle);
      #1;
      frame_timer_step();
      if (cycle > 4000000) begin
        fail({"phase ", name, " did not finish"});
        return;
      end
    end
    $display("phase %s done at clock %0d, windows %0d", name, cycle, n_windows);
  endtask

  // DIRECTED REQUESTS
  bit load_request = 0;
  tq_t load_target;

  task automatic offer_one(string name, request_t r);
    if (r.from_grant) begin
      grant_offer = r;
      grant_offering = 1;
    end else begin
      disc_offer = r;
      disc_offering = 1;
    end
    run_phase(name, 1);
  endtask

  task automatic idle_clocks(int count);
    repeat (count) begin
      @(negedge clk);
      step();
      frame_timer_drive(cycle);
      #1;
      frame_timer_step();
    end
  endtask

  task automatic load_at(tq_t value);
    load_target  = value;
    load_request = 1;
    idle_clocks(4);
  endtask

  function automatic request_t long_disc(int unsigned grant);
    request_t r = make_request(0);
    r.kind = `KD_GT_DISC;
    r.link = 0;
    r.llid = `KD_LLID_BCAST;
    r.serial = 8'($urandom);
    r.bundle = 0;
    r.from_grant = 0;
    r.grant = grant;
    return r;
  endfunction

  function automatic request_t plain_grant();
    request_t r = make_request(0);
    r.bundle = 0;
    return r;
  endfunction

  task automatic set_params();
    gp_bank0[32*`KD_GP_RX_TOL+:32] = 32'(tolerance);
    gp_bank0[32*`KD_GP_GATE_LEAD+:32] = 32'(gate_lead);
    gp_bank0[32*`KD_GP_MAC_MARGIN+:32] = 32'd10;
    gp_bank0[32*`KD_GP_LOOKAHEAD+:32] = 32'hffff_ffff;
    gp_bank1 = gp_bank0;
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    f_bank0[32*`KD_GP_FRAME_LEN+:32] = 100;
    f_bank0[32*`KD_GP_MAP_LEAD+:32] = 50;
    f_bank1 = f_bank0;
    new_onus();
    set_params();
    timer_start_at = 400;
    repeat (5) begin
      @(negedge clk);
      frame_timer_step();
    end
    rst_n = 1;

    // Requests wait for the timer to start.
    run_phase("timer_start", 40);

    run_phase("plain", 600);

    bundle_pct = 80;
    onu_count = 2;
    gap_max = 1;
    run_phase("bundle", 600);

    // Small windows in long frames fill a frame with KD_MAP_DEPTH parts.
    grant_max = 6;
    ovh_max = 3;
    new_onus();
    len_min = 2500;
    len_max = 4000;
    close_rate = 2;
    disc_pct = 0;
    message_pct = 0;
    run_phase("full", 1500);
    close_rate = 300;
    disc_pct = 10;
    message_pct = 5;

    len_min = 8;
    len_max = 60;
    grant_max = 150;
    ovh_max = 40;
    new_onus();
    run_phase("tiny_frames", 500);

    len_min = 200;
    len_max = 800;
    grant_max = 2500;
    ovh_max = 20;
    new_onus();
    disc_pct = 40;
    regrid_permille = 20;
    run_phase("discovery", 500);
    disc_pct = 10;

    message_pct = 40;
    room_pct = 30;
    run_phase("messages", 300);
    message_pct = 5;
    room_pct = 80;

    load_permille = 2;
    bundle_pct = 50;
    run_phase("time_load", 800);
    load_permille = 0;

    // A discovery window over 210 frames of KD_FRAME_LEN_MIN leaves SEI far ahead, and
    // the next grant's frame is found within the search bound. The second round adds a
    // length change 100 frames on, so the search steps with both lengths.
    len_min = `KD_FRAME_LEN_MIN;
    len_max = `KD_FRAME_LEN_MIN;
    regrid_permille = 0;
    close_rate = 0;
    for (int round = 0; round < 2; round++) begin
      tq_t disc_frame;
      tq_t distance;
      load_at(m_now + 100);
      offer_one("long_discovery", long_disc(210 * `KD_FRAME_LEN_MIN));
      disc_frame = first_part_frame;
      if (round == 1) begin
        fr_regrid_due = 1;
        fr_regrid_len = `KD_FRAME_LEN_MIN + 512;
        fr_regrid_write = disc_frame + 100;
        idle_clocks(2);
      end
      offer_one("long_window", plain_grant());
      distance = first_part_frame - disc_frame;
      $display("grant placed %0d frames after the discovery window, %0d clocks after its request",
               distance, first_part_clocks);
      if (distance < (round == 0 ? 200 : 160)) fail("grant not placed behind the discovery window");
      if (first_part_clocks > `KD_TL_SEARCH_MAX + 10)
        fail($sformatf("frame search took %0d clocks", first_part_clocks));
    end

    // Time loads backwards and forwards with SEI ahead of now, after a discovery window
    // that ran past its frame end and after frames shortened by the load.
    for (int round = 0; round < 6; round++) begin
      tq_t target;
      len_min = (round % 2 == 0) ? 3000 : `KD_FRAME_LEN_MIN;
      len_max = len_min;
      load_at(m_now + 50);
      if (round % 2 == 0) offer_one("order_discovery", long_disc(4000));
      run_phase("order_grants", 6);
      len_min = `KD_FRAME_LEN_MIN;
      len_max = len_min;
      case (round % 3)
        0: target = m_now - tq_t'($urandom_range(20000, 1));
        1: target = m_now + tq_t'($urandom_range(20000, 1));
        default: target = $urandom;
      endcase
      load_at(target);
      run_phase("order_after_load", 4);
      if (order_due) fail("no part placed after the time load");
    end
    // Grants of zero data piled up behind a discovery window fill the frame after it
    // with KD_MAP_DEPTH parts, and the next grant moves on to the frame after that.
    // Frames do not close meanwhile, so the whole pile sits in the store. A filler
    // window first takes the frame where the discovery window ends up to a few TQ
    // before its end, because a pile that starts mid-frame can fall short of
    // KD_MAP_DEPTH in both frames.
    begin
      int full_before;
      request_t filler;
      tq_t filler_end, filler_gap;
      full_before = n_full;
      foreach (onu_lon[i]) begin
        onu_lon[i] = 1;
        onu_sync[i] = 0;
        onu_report[i] = 2;
        onu_loff[i] = 0;
        onu_guard[i] = 1;
      end
      grant_max = 0;
      bundle_pct = 50;
      onu_count = 4;
      disc_pct = 0;
      message_pct = 0;
      load_at(m_now + 50);
      offer_one("full_discovery", long_disc(20 * `KD_FRAME_LEN_MIN));
      filler_end = frame_start_of(frame_of(m_sei)) + frame_len_of(frame_of(m_sei));
      filler_gap = filler_end - m_sei;
      if (filler_gap > 16) begin
        filler = plain_grant();
        filler.grant = filler_gap - 11;
        offer_one("full_filler", filler);
      end
      run_phase("full_behind_window", 400);
      $display("full moves behind the discovery window %0d", n_full - full_before);
      if (n_full == full_before) fail("no part moved on from the full frame behind the discovery window");
      default_mix();
    end

    // Ten idle links of one ONU with a report of 2 TQ and RX_TOLERANCE 8. The leader
    // carries a grant so that the tail stays reachable while time runs between requests.
    // The ninth window opens a new burst at the bound, 17 TQ after the leader's end.
    // When the leader would start less than 300 TQ before its frame end, a window of
    // another ONU first fills the frame up to its end, so that no window of the burst
    // is split.
    begin
      request_t r;
      tq_t first_end, lead_start, lead_frame_end;
      tolerance = 8;
      set_params();
      len_min = 4000;
      len_max = 4000;
      close_rate = 0;
      regrid_permille = 0;
      load_at(m_now + 50);
      lead_start = later(m_sei, m_now + tq_t'(gate_lead)) ? m_sei : m_now + tq_t'(gate_lead);
      if (earlier(lead_start, fr_start)) lead_start = fr_start;
      lead_frame_end = frame_start_of(frame_of(lead_start)) + frame_len_of(frame_of(lead_start));
      if (lead_frame_end - lead_start < 300) begin
        r = plain_grant();
        r.onu = 7'd8;
        r.link = 8'd15;
        r.rtt = 0;
        r.grant = lead_frame_end - lead_start < 2 ? 0 : lead_frame_end - lead_start - 2;
        r.laser_on = 1;
        r.sync = 0;
        r.report = 1;
        r.laser_off = 0;
        r.guard = 0;
        offer_one("spacing_idle_filler", r);
      end
      announced.delete();
      for (int k = 0; k < 10; k++) begin
        r = plain_grant();
        r.onu = 7'd9;
        r.link = 8'(16 + k);
        r.rtt = 0;
        r.bundle = k != 0;
        r.grant = (k == 0) ? 200 : 0;
        r.laser_on = 4;
        r.sync = 4;
        r.report = 2;
        r.laser_off = 0;
        r.guard = 0;
        offer_one("spacing_idle_links", r);
      end
      first_end = announced[0][`KD_PW_END];
      if (announced.size() != 10) begin
        fail($sformatf("idle links placed as %0d parts, expected ten single parts",
                       announced.size()));
        foreach (announced[i])
          $display("  [%h,%h) bundle %b more %b", announced[i][`KD_PW_START],
                   announced[i][`KD_PW_END], announced[i][`KD_PW_BUNDLE], announced[i][`KD_PW_MORE]);
        $display("  F_C %h length %0d", fr_start, fr_len);
      end
      else begin
        for (int k = 1; k < 8; k++)
          if (!announced[k][`KD_PW_BUNDLE] ||
              announced[k][`KD_PW_START] != first_end + tq_t'(2 * (k - 1)) ||
              announced[k][`KD_PW_END] != first_end + tq_t'(2 * k))
            fail($sformatf("idle link %0d not a 2 TQ follower", k));
        if (announced[8][`KD_PW_BUNDLE] || announced[8][`KD_PW_START] != first_end + 17 ||
            announced[8][`KD_PW_END] != first_end + 27)
          fail($sformatf("ninth idle link [%h,%h) b%0d, expected a leader at %h",
                         announced[8][`KD_PW_START], announced[8][`KD_PW_END],
                         announced[8][`KD_PW_BUNDLE], first_end + 17));
        if (!announced[9][`KD_PW_BUNDLE] || announced[9][`KD_PW_START] != announced[8][`KD_PW_END])
          fail("tenth idle link does not follow the ninth");
      end
    end

    // Short windows in short frames under a wide tolerance, so that the part after a
    // frame end is often held back to the bound.
    begin
      int parts_before;
      parts_before = n_bound_part;
      tolerance = 100;
      set_params();
      len_min = `KD_FRAME_LEN_MIN;
      len_max = `KD_FRAME_LEN_MIN;
      close_rate = 300;
      grant_max = 60;
      ovh_max = 3;
      new_onus();
      bundle_pct = 50;
      onu_count = 4;
      disc_pct = 0;
      message_pct = 0;
      load_at(m_now + 50);
      run_phase("spacing_split", 800);
      $display("later parts moved to the spacing bound %0d", n_bound_part - parts_before);

      // A split window behind a discovery window and six 2 TQ windows, in frames of
      // KD_FRAME_LEN_MIN without closes. RX_TOLERANCE is set before the split window so
      // that the bound after its first part lands 2 TQ before the next frame end (round
      // 0, the part has no room and moves to that frame end) or 50 TQ after the frame
      // end (round 1, the part starts at the bound).
      len_min = `KD_FRAME_LEN_MIN;
      len_max = `KD_FRAME_LEN_MIN;
      close_rate = 0;
      regrid_permille = 0;
      for (int round = 0; round < 2; round++) begin
        request_t r;
        tq_t oldest, last_end, x, target, expect_start;
        int unsigned gap;
        int first_index;
        tolerance = 0;
        set_params();
        load_at(m_now + 50);
        r = long_disc(300);
        offer_one("spacing_part_fill", r);
        for (int k = 0; k < 6; k++) begin
          r = plain_grant();
          r.onu = 7'd10;
          r.link = 8'(40 + k);
          r.rtt = 0;
          r.grant = 0;
          r.laser_on = 1;
          r.sync = 0;
          r.report = 1;
          r.laser_off = 0;
          r.guard = 0;
          offer_one("spacing_part_fill", r);
        end
        if (m_ends.size() != 7) begin
          fail($sformatf("%0d ends held before the split window, expected 7", m_ends.size()));
          break;
        end
        oldest = m_reaches[0];
        last_end = m_ends[6];
        x = frame_start_of(frame_of(last_end)) + frame_len_of(frame_of(last_end));
        gap = x - last_end;
        target = (round == 0) ? x + `KD_FRAME_LEN_MIN - 2 : x + 50;
        if (gap < 3) begin
          fail($sformatf("split window would start %0d TQ before the frame end", gap));
          break;
        end
        tolerance = 16'(target - oldest - 1);
        set_params();
        r = plain_grant();
        r.onu = 7'd11;
        r.link = 8'd50;
        r.rtt = 0;
        r.bundle = 0;
        r.grant = gap + 10;
        r.laser_on = 2;
        r.sync = 0;
        r.report = 1;
        r.laser_off = 0;
        r.guard = 0;
        first_index = announced.size();
        offer_one("spacing_part", r);
        expect_start = (round == 0) ? x + `KD_FRAME_LEN_MIN : target;
        if (announced.size() != first_index + 2) fail("split window not placed as two parts");
        else if (announced[first_index][`KD_PW_START] != last_end ||
                 announced[first_index][`KD_PW_END] != x ||
                 !announced[first_index][`KD_PW_MORE])
          fail($sformatf("first part [%h,%h) expected [%h,%h)", announced[first_index][`KD_PW_START],
                         announced[first_index][`KD_PW_END], last_end, x));
        else if (announced[first_index+1][`KD_PW_START] != expect_start ||
                 announced[first_index+1][`KD_PW_END] != expect_start + 15)
          fail($sformatf("round %0d: later part [%h,%h) expected [%h,%h) (bound %h, frame end %h)",
                         round, announced[first_index+1][`KD_PW_START],
                         announced[first_index+1][`KD_PW_END], expect_start, expect_start + 15,
                         target, x));
      end
      // Round 1 moves a later part to the bound with every seed, the random phase only
      // with some.
      $display("later parts held back to the bound and moved on %0d", n_bound_skip);
      if (n_bound_part == parts_before) fail("no later part moved to the spacing bound");
      if (n_bound_skip == 0) fail("no later part moved on from the spacing bound");
      tolerance = 0;
      set_params();
      default_mix();
    end

    // SHORT PART AND FOLLOWER SKIP
    // A report of a whole frame length never fits behind a part, so a window of 1 TQ
    // head and 1 TQ data ends its first part short of the frame end and runs its report
    // 1 TQ past the next frame start. Only a first part 2 TQ before its frame end fills
    // the frame, and then the second window is short. A follower of zero data behind
    // that tail has no room for the report and moves on to the next frame.
    begin
      request_t r;
      int short_before;
      int skip_before;
      tolerance = 0;
      set_params();
      len_min = `KD_FRAME_LEN_MIN;
      len_max = `KD_FRAME_LEN_MIN;
      close_rate = 0;
      regrid_permille = 0;
      load_at(m_now + 50);
      short_before = n_short_split;
      skip_before = n_follower_skip;
      for (int k = 0; k < 2 && n_short_split == short_before; k++) begin
        r = plain_grant();
        r.onu = 7'd12;
        r.link = 8'(60 + k);
        r.rtt = 0;
        r.grant = 1;
        r.laser_on = 1;
        r.sync = 0;
        r.report = `KD_FRAME_LEN_MIN;
        r.laser_off = 0;
        r.guard = 0;
        offer_one("short_part", r);
      end
      r.link = 8'd62;
      r.bundle = 1;
      r.grant = 0;
      offer_one("follower_skip", r);
      $display("short parts %0d, follower skips %0d", n_short_split - short_before,
               n_follower_skip - skip_before);
      if (n_short_split == short_before) fail("no part ending before the frame end");
      if (n_follower_skip == skip_before) fail("follower with no room did not move on");
      default_mix();
    end

    close_rate = 300;
    regrid_permille = 20;
    len_min = 200;
    len_max = 800;

    store_size = 3;
    close_rate = 800;
    pw_stall_pct = 60;
    run_phase("store_full", 500);

    repeat (20) begin
      @(negedge clk);
      step();
      frame_timer_drive(cycle);
      #1;
      frame_timer_step();
    end
    if (got_map_full != exp_map_full)
      fail($sformatf("MAP_FULL counted %0d expected %0d", got_map_full, exp_map_full));
    if (got_split != exp_split)
      fail($sformatf("FRAME_SPLIT counted %0d expected %0d", got_split, exp_split));

    // MAP_LEAD commits at a close, with the timeline idle
    ft_lead_on = 1;
    repeat (60000) begin
      @(negedge clk);
      step();
      frame_timer_drive(cycle);
      #1;
      frame_timer_step();
    end
    ft_lead_on = 0;

    $display("windows %0d split %0d full moves %0d followers %0d fallbacks %0d", n_windows,
             n_split, n_full, n_followers, n_fallback);
    $display("first-part skips %0d last at frame start %0d discovery moved %0d long %0d", n_skip,
             n_last_anyway, n_disc_moved, n_disc_long);
    $display("messages %0d (blocked clocks %0d, grants past %0d) loads mid-window %0d",
             n_messages, n_room_blocked, n_grant_past, n_loads_mid);
    $display("wait clocks %0d (store full %0d) later-frame parts %0d step-1 moves %0d", n_waits,
             n_store_full, n_later_frame, n_step1);
    $display("follower full moves %0d grid changes %0d", n_follower_full, n_regrids);
    $display("parts ending before the frame end %0d follower skips %0d", n_short_split,
             n_follower_skip);
    $display("timer closes %0d (held %0d, stalled %0d) restarts %0d commits %0d", ft_closes,
             ft_held_closes, ft_stalled, ft_restarts, ft_commits);
    $display("timer grid changes %0d (deferred %0d), starts in the first clock of an epoch %0d",
             ft_regrids, ft_deferred, ft_edges_checked);
    $display("loads with SEI ahead %0d, first parts after a load checked %0d, longest ready wait %0d",
             n_load_ahead, n_order_checked, ready_run_max);
    $display("spacing bound: first parts %0d, bundle candidates led %0d, later parts %0d (%0d skipped on)",
             n_bound_first, n_bound_leader, n_bound_part, n_bound_skip);
    if (n_bound_first == 0 || n_bound_leader == 0 || n_bound_part == 0)
      fail("a start set by the spacing bound never seen");
    if (n_load_ahead == 0 || n_order_checked == 0)
      fail("time load with SEI ahead or part after a load never seen");
    if (n_split == 0 || n_full == 0 || n_followers == 0 || n_fallback == 0)
      fail("split, full move, follower or follower fallback never seen");
    if (n_skip == 0 || n_last_anyway == 0 || n_disc_moved == 0 || n_disc_long == 0)
      fail("a no-data rule or a discovery rule never seen");
    if (n_messages == 0 || n_grant_past == 0 || n_loads_mid == 0 || n_later_frame == 0)
      fail("message, grant past a message, load mid-window or later-frame part never seen");
    if (n_store_full == 0 || n_regrids == 0)
      fail("full window store or grid change never seen");
    if (n_short_split == 0 || n_follower_skip == 0)
      fail("part ending before the frame end or follower skip never seen");
    if (ft_closes == 0 || ft_held_closes == 0 || ft_restarts == 0 || ft_commits == 0 ||
        ft_regrids == 0 || ft_deferred == 0)
      fail("timer close, held close, restart, commit, grid change or deferral never seen");
    $display("MAP_LEAD commits at a close: raised %0d, lowered %0d, close_valid wrong in %0d",
             ft_lead_raises, ft_lead_lowers, ft_lead_wrong);
    if (ft_lead_raises == 0 || ft_lead_lowers == 0)
      fail("no commit raising and lowering MAP_LEAD at a close");
    if (ft_edges_checked != 3)
      fail($sformatf("%0d of 3 starts in the first clock of an epoch checked", ft_edges_checked));

    finish_unit("kd_frame_unit");
  end

endmodule
