// Unit testbench of the frame timer and the framed placement of kd_tl against models of their rules.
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

  logic clk = 0;
  always #5 clk = ~clk;

  int errors = 0;
  string first_error = "";

  function automatic void fail(string why);
    errors++;
    if (first_error == "") first_error = why;
    if (errors < 20) $display("%0t ERROR %s", $time, why);
  endfunction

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
  logic f_hold = 0;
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
      .close_hold (f_hold),
      .ft_run     (f_run),
      .ft         (f_ft),
      .close_valid(f_close_valid),
      .close_data (f_close_data)
  );

  // Timer model. Parameters reach the close time and a new start one clock after they
  // change, which the model follows with the values of the clock before.
  bit ft_m_run = 0;
  tq_t ft_m_number, ft_m_start, ft_m_len, ft_m_next_len;
  bit ft_m_close = 0;
  bit [`KD_FT_W-1:0] ft_m_close_data;
  bit ft_m_restart_seen = 0;
  tq_t ft_m_lead_prev = 0, ft_m_flen_prev = 0;
  int ft_closes = 0, ft_restarts = 0, ft_held_closes = 0, ft_commits = 0;
  bit ft_due_held = 0;

  function automatic tq_t param(logic [`KD_GP_VW-1:0] bank, int index);
    return bank[32*index+:32];
  endfunction

  task automatic frame_timer_step(bit load, tq_t load_time);
    tq_t lead, flen;
    bit [`KD_FT_W-1:0] ft_expect;
    lead = param(f_epoch[0] ? f_bank1 : f_bank0, `KD_GP_MAP_LEAD);
    flen = param(f_epoch[0] ? f_bank1 : f_bank0, `KD_GP_FRAME_LEN);
    ft_expect = ft_m_run ? {ft_m_next_len, ft_m_len, ft_m_start, ft_m_number} : '0;

    if (f_run !== ft_m_run) fail("ft_run differs from the timer model");
    if (f_ft !== ft_expect) fail($sformatf("ft %h expected %h", f_ft, ft_expect));
    if (f_close_valid !== ft_m_close) fail("close_valid differs from the timer model");
    else if (ft_m_close && f_close_data !== ft_m_close_data) fail("close_data differs");

    ft_m_close = 0;
    if (!rst_n) begin
      ft_m_run = 0;
      ft_m_restart_seen = 0;
    end else if (!ft_m_run && f_enable) begin
      ft_m_run = 1;
      ft_m_number = 0;
      ft_m_start = f_now + ft_m_lead_prev + ft_m_flen_prev;
      ft_m_len = flen;
      ft_m_next_len = flen;
      ft_m_restart_seen = 0;
    end else if (ft_m_run && f_restart) begin
      if (!ft_m_restart_seen) begin
        ft_m_number += 2;
        ft_restarts++;
      end
      ft_m_start = f_now + ft_m_lead_prev + ft_m_flen_prev;
      ft_m_len = flen;
      ft_m_next_len = flen;
      ft_m_restart_seen = 1;
    end else begin
      ft_m_restart_seen = 0;
      if (ft_m_run && !earlier(f_now, ft_m_start - ft_m_lead_prev)) begin
        if (f_hold) begin
          ft_due_held = 1;
        end else begin
          ft_m_close = 1;
          ft_m_close_data = {ft_m_next_len, ft_m_len, ft_m_start, ft_m_number};
          ft_m_number += 1;
          ft_m_start += ft_m_len;
          ft_m_len = ft_m_next_len;
          ft_m_next_len = flen;
          ft_closes++;
          if (ft_due_held) ft_held_closes++;
          ft_due_held = 0;
        end
      end
    end
    ft_m_lead_prev = lead;
    ft_m_flen_prev = flen;
  endtask

  // Timer stimulus, driven at the falling edge for the next rising edge.
  int ft_hold_left = 0;
  int ft_restart_left = 0;
  bit ft_load_next = 0;
  tq_t ft_load_value;

  task automatic frame_timer_drive(longint cycle);
    tq_t v;
    if (ft_load_next) begin
      f_now = ft_load_value;
      ft_load_next = 0;
    end else if ($urandom_range(3, 0) != 0) begin
      f_now = f_now + 1;
    end

    if (cycle == 300) f_enable = 1;
    else if (cycle > 300 && $urandom_range(200, 0) == 0) f_enable = ~f_enable;

    if (ft_restart_left > 0) ft_restart_left--;
    else if (cycle > 100 && $urandom_range(1500, 0) == 0) begin
      ft_restart_left = 2;
      ft_load_next = 1;
      ft_load_value = $urandom_range(1, 0) ? $urandom : f_now + $urandom_range(100, 0);
    end
    f_restart = ft_restart_left > 0;

    if (ft_hold_left > 0) ft_hold_left--;
    else if ($urandom_range(6, 0) == 0) ft_hold_left = $urandom_range(`KD_MAP_CLOSE_LAT, 1);
    f_hold = ft_hold_left > 0;

    if ($urandom_range(400, 0) == 0) begin
      v = 32'($urandom_range(300, 16));
      if (f_epoch[0]) f_bank0[32*`KD_GP_FRAME_LEN+:32] = v;
      else f_bank1[32*`KD_GP_FRAME_LEN+:32] = v;
      v = 32'($urandom_range(200, 0));
      if (f_epoch[0]) f_bank0[32*`KD_GP_MAP_LEAD+:32] = v;
      else f_bank1[32*`KD_GP_MAP_LEAD+:32] = v;
      f_epoch = f_epoch + 1;
      ft_commits++;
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
  wire rc_valid;
  wire [`KD_CX_W-1:0] rc_data;
  logic ft_run = 0;
  logic [`KD_FT_W-1:0] ft = '0;
  wire close_hold;
  logic [1:0] frame_full = 0;
  logic next_free = 1;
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
      .cx_valid      (1'b0),
      .cx_data       ({`KD_CX_W{1'b0}}),
      .pr_valid      (1'b0),
      .pr_data       ({`KD_PR_W{1'b0}}),
      .rc_valid      (rc_valid),
      .rc_data       (rc_data),
      .ft_run        (ft_run),
      .ft            (ft),
      .close_hold    (close_hold),
      .frame_full    (frame_full),
      .next_free     (next_free),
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
  int depth = 512;
  int close_pct = 3;
  int busy_max = 30;
  int bundle_pct = 30;
  int onu_count = 4;
  int disc_pct = 10;
  int message_pct = 5;
  int load_permille = 0;
  int pw_stall_pct = 20;
  int mq_stall_pct = 50;
  int gap_max = 6;
  tq_t frame_len_param = 1500;
  bit [15:0] gate_lead = 40;

  // BENCH FRAMES (the part of kd_frame and kd_map that the timeline sees)
  tq_t fr_number = 0;
  tq_t fr_start = 0;
  tq_t fr_len0 = 0;
  tq_t fr_len1 = 0;
  int fr_count0 = 0;
  int fr_count1 = 0;
  int fr_busy = 0;
  bit fr_run = 0;
  bit fr_close_due = 0;
  bit fr_restart_due = 0;
  int fr_count_add = -1;  // frame of the part taken at the last edge

  task automatic frames_apply();
    if (fr_restart_due) begin
      fr_number += 2;
      fr_start = now + tq_t'($urandom_range(3000, 0));
      fr_len0 = tq_t'($urandom_range(len_max, len_min));
      fr_len1 = tq_t'($urandom_range(len_max, len_min));
      fr_count0 = 0;
      fr_count1 = 0;
      fr_busy = 0;
      fr_count_add = -1;
    end else if (fr_close_due) begin
      fr_number += 1;
      fr_start += fr_len0;
      fr_len0 = fr_len1;
      fr_len1 = tq_t'($urandom_range(len_max, len_min));
      fr_count0 = fr_count1;
      fr_count1 = 0;
      fr_busy = $urandom_range(busy_max, 0);
    end else if (fr_busy > 0) begin
      fr_busy--;
    end
    if (fr_count_add == 0) fr_count0++;
    else if (fr_count_add == 1) fr_count1++;
    fr_count_add = -1;
    fr_close_due = 0;
    fr_restart_due = 0;

    ft_run = fr_run;
    ft = fr_run ? {fr_len1, fr_len0, fr_start, fr_number} : '0;
    frame_full = {fr_count1 >= depth, fr_count0 >= depth};
    next_free = (fr_busy == 0);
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
    int unsigned data;
    bit more;
    bit next;
    bit bundle;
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

  function automatic request_t make_request(bit from_disc);
    request_t r;
    int pick = $urandom_range(99, 0);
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
      if (pick < message_pct * 100 / (message_pct + disc_pct))
        r.kind = $urandom_range(1, 0) ? `KD_GT_REGISTER : `KD_GT_DEREGISTER;
      else begin
        r.kind = $urandom_range(1, 0) ? `KD_GT_DISC : `KD_GT_RANGE;
        if ($urandom_range(3, 0) == 0) r.grant = frame_len_param + $urandom_range(500, 0);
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

  bit m_flight = 0;
  request_t m_req;
  int m_part = 0;  // parts handed over
  tq_t m_next_start;
  int unsigned m_data_left;
  bit m_moved_full = 0;
  tq_t m_first_start;
  bit [`KD_PW_W-1:0] m_pw_expect[$];
  bit m_pw_last[$];
  longint m_flight_since;
  int m_ready_run = 0;

  bit count_due = 0, count_split_due, count_full_due;
  int exp_map_full = 0, got_map_full = 0;
  int exp_split = 0, got_split = 0;
  int n_windows = 0, n_split = 0, n_full = 0, n_followers = 0, n_fallback = 0;
  int n_skip = 0, n_last_anyway = 0, n_disc_moved = 0, n_disc_long = 0, n_messages = 0;
  int n_loads_mid = 0, n_waits = 0, n_next = 0, n_step1 = 0, n_follower_full = 0;

  function automatic bit is_message(bit [3:0] kind);
    return kind == `KD_GT_REGISTER || kind == `KD_GT_DEREGISTER;
  endfunction

  // Part the rules give now for the window in flight, or 0 while it must wait.
  function automatic bit plan(output part_t p, output bit moved, input bit count);
    tq_t f0 = fr_start;
    tq_t f1 = fr_start + fr_len0;
    tq_t f2 = f1 + fr_len1;
    tq_t s, x, reach;
    int h;
    int unsigned d = m_data_left;
    int unsigned head = m_req.laser_on + m_req.sync;
    bit first = (m_part == 0);
    bit follower = 0;
    bit gate = (m_req.kind == `KD_GT_GATE);
    bit k;
    longint len;
    longint room;
    bit at_start;
    moved = 0;
    p = '{default: 0};
    if (!fr_run) return 0;

    if (first) begin
      reach = m_now + tq_t'(gate_lead) + tq_t'(m_req.rtt);
      follower = gate && m_req.bundle && m_tail_valid && m_tail_gate &&
          m_tail_onu == m_req.onu && !earlier(m_tail_end, reach) && later(m_tail_end, f0) &&
          earlier(m_tail_end, f2) && m_tail_end != f1;
      if (count && gate && m_req.bundle && m_tail_valid && m_tail_gate &&
          m_tail_onu == m_req.onu && !earlier(m_tail_end, reach) && !follower)
        n_fallback++;
      s = follower ? m_tail_end : (later(m_sei, reach) ? m_sei : reach);
      h = follower ? 0 : head;
    end else begin
      s = m_next_start;
      h = head;
    end

    for (int guard_loop = 0; guard_loop < 8; guard_loop++) begin
      if (!follower && earlier(s, f0)) begin
        s = f0;
        if (count) n_step1++;
      end
      if (earlier(s, f1)) k = 0;
      else if (earlier(s, f2)) k = 1;
      else return 0;
      if (k && !next_free) return 0;
      x = k ? f2 : f1;

      if (k ? (fr_count1 >= depth) : (fr_count0 >= depth)) begin
        if (count && follower) n_follower_full++;
        s = (follower && later(m_sei, x)) ? m_sei : x;
        follower = 0;
        h = head;
        moved = 1;
        continue;
      end

      len = longint'(h) + d + m_req.report;
      at_start = (s == f0) || (s == f1);
      p.start = s;
      p.next = k;
      p.bundle = first && follower;
      if (!later(s + tq_t'(len), x)) begin
        p.stop = s + tq_t'(len);
        p.data = d;
        return 1;
      end
      if (gate) begin
        room = longint'($signed(x - s)) - h;
        if (at_start && (d == 0 || room <= 0)) begin
          if (count) n_last_anyway++;
          p.stop = s + tq_t'(len);
          p.data = d;
          return 1;
        end
        if (first && !follower && room <= 0) begin
          if (count) n_skip++;
          s = x;
          continue;
        end
        p.stop = x;
        p.data = (d > room) ? int'(room) : d;
        p.more = 1;
        return 1;
      end
      if (!at_start && len <= frame_len_param) begin
        if (count) n_disc_moved++;
        s = x;
        continue;
      end
      if (count && len > frame_len_param) n_disc_long++;
      p.stop = s + tq_t'(len);
      p.data = d;
      return 1;
    end
    fail("placement model did not settle");
    return 0;
  endfunction

  function automatic void model_load(tq_t value);
    m_now = value;
    m_sei = value;
    m_tail_valid = 0;
    if (m_flight && !is_message(m_req.kind)) begin
      if (m_part > 0 || m_pw_expect.size() > 0) n_loads_mid++;
      m_part = 0;
      m_data_left = m_req.grant;
      m_moved_full = 0;
      m_pw_expect.delete();
      m_pw_last.delete();
    end
  endfunction

  function automatic void model_accept(request_t r, longint cycle);
    m_flight = 1;
    m_req = r;
    m_part = 0;
    m_data_left = r.grant;
    m_moved_full = 0;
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
    want[`KD_MQ_GRANT] = 24'(p.data);
    want[`KD_MQ_BUNDLE] = p.bundle;
    want[`KD_MQ_MORE] = p.more;
    want[`KD_MQ_CONT] = m_part > 0;
    want[`KD_MQ_NEXT] = p.next;
    want[`KD_MQ_START] = p.start;
    want[`KD_MQ_STOP] = p.stop;
    if (seen !== want)
      fail($sformatf("part %0d of link %0d: %h expected %h", m_part, m_req.link, seen, want));
    if (p.bundle) n_followers++;
    if (p.next) n_next++;
    if (moved) n_full++;
    m_moved_full |= moved;
    if (m_part == 0) m_first_start = p.start;
    pw[`KD_PW_TYPE] = m_req.kind;
    pw[`KD_PW_LINK] = m_req.link;
    pw[`KD_PW_ONU] = m_req.onu;
    pw[`KD_PW_SERIAL] = m_req.serial;
    pw[`KD_PW_BUNDLE] = p.bundle;
    pw[`KD_PW_START] = p.start;
    pw[`KD_PW_END] = p.stop;
    pw[`KD_PW_GRANT] = 24'(p.data);
    pw[`KD_PW_MORE] = p.more;
    m_pw_expect.push_back(pw);
    m_pw_last.push_back(!p.more);
    m_part++;
    m_data_left -= p.data;
    m_next_start = p.stop;
    fr_count_add = p.next;
  endfunction

  function automatic void check_announce(bit [`KD_PW_W-1:0] seen, bit lw, bit rq_end);
    bit [`KD_PW_W-1:0] want;
    bit last;
    bit [`KD_PW_W-1:0] window;
    if (m_pw_expect.size() == 0) begin
      fail("placed window announced that no part explains");
      return;
    end
    want = m_pw_expect.pop_front();
    last = m_pw_last.pop_front();
    if (seen !== want) fail($sformatf("pw %h expected %h", seen, want));
    if (lw !== last) fail("link window write not exactly with the last part");
    window = want;
    window[`KD_PW_START] = m_first_start;
    if (last && lw_data !== window) fail($sformatf("link window %h expected %h", lw_data, window));
    if (rq_end !== (last && m_req.from_grant)) fail("rq_end_valid not with the last part");
    if (!last) return;
    n_windows++;
    if (m_part > 1) begin
      exp_split++;
      n_split++;
    end
    if (m_moved_full) exp_map_full++;
    count_due = 1;
    count_split_due = m_part > 1;
    count_full_due = m_moved_full;
    m_sei = want[`KD_PW_END] + tq_t'(m_req.laser_off) + tq_t'(m_req.guard);
    m_tail_valid = 1;
    m_tail_gate = m_req.kind == `KD_GT_GATE;
    m_tail_onu = m_req.onu;
    m_tail_end = want[`KD_PW_END];
    m_flight = 0;
  endfunction

  // MAIN LOOP
  longint cycle = 0;
  int quiet = 0;
  request_t offer;
  bit offering = 0;
  bit offer_disc = 0;
  int requests_left = 0;
  int gap_left = 0;
  int timer_start_at = 0;

  task automatic step();
    bit grant_fire, disc_fire, mq_fire, pw_fire, load;
    tq_t load_value;
    part_t p;
    bit moved;
    cycle++;
    frames_apply();

    // inputs for this clock
    load = rst_n && load_permille > 0 && $urandom_range(999, 0) < load_permille;
    load_value = $urandom_range(1, 0) ? m_now + $urandom_range(5000, 0) : $urandom;
    mpcp_load = load;
    mpcp_load_time = load_value;
    mpcp_tick = rst_n && !m_flight && !offering && $urandom_range(1, 0);
    pw_ready = $urandom_range(99, 0) >= pw_stall_pct;
    m_mq_ready = !is_message(m_mq_data[`KD_MQ_TYPE]) || $urandom_range(99, 0) >= mq_stall_pct;
    if (mpcp_tick) quiet = 0;
    else quiet++;
    if (!offering && !m_flight && requests_left > 0 && quiet >= 3) begin
      if (gap_left > 0) gap_left--;
      else begin
        offer_disc = $urandom_range(99, 0) < disc_pct + message_pct;
        offer = make_request(offer_disc);
        offering = 1;
        mpcp_tick = 0;
      end
    end
    s_grant_valid = offering && !offer_disc;
    s_disc_valid = offering && offer_disc;
    s_grant_data = request_word(offer);
    s_disc_data = request_word(offer);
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
    if (cnt_inc[`KD_C_MAP_FULL] !== (count_due && count_full_due) ||
        cnt_inc[`KD_C_FRAME_SPLIT] !== (count_due && count_split_due))
      fail($sformatf("MAP_FULL or FRAME_SPLIT pulse differs from the window of link %0d",
                     m_req.link));
    count_due = 0;
    if (lw_valid && !pw_fire) fail("link window write without an announced part");
    if (rq_end_valid && !pw_fire) fail("rq_end_valid without an announced part");
    if ((grant_fire || disc_fire) && m_flight) fail("request taken while one is in flight");

    if (grant_fire || disc_fire) begin
      model_accept(offer, cycle);
      offering = 0;
      requests_left--;
      gap_left = $urandom_range(gap_max, 0);
    end
    if (mq_fire) begin
      if (!m_flight) fail("map queue record without a request");
      else check_part(m_mq_data);
    end
    if (pw_fire) begin
      if (!m_flight) fail("placed window without a request");
      else check_announce(pw_data, lw_valid, rq_end_valid);
    end
    if (load) model_load(load_value);
    else if (mpcp_tick) m_now++;

    // A part the rules allow must not wait for long.
    if (m_flight && !is_message(m_req.kind) && m_pw_expect.size() == 0 && !load &&
        plan(p, moved, 0)) begin
      m_ready_run++;
      if (m_ready_run > 300) begin
        fail($sformatf("link %0d part %0d not handed over although its frame is open",
                       m_req.link, m_part));
        m_ready_run = 0;
      end
    end else begin
      m_ready_run = 0;
      if (m_flight && m_pw_expect.size() == 0) n_waits++;
    end
    if (m_flight && cycle - m_flight_since > 20000) begin
      fail("window in flight for 20000 clocks");
      m_flight_since = cycle;
    end

    // frame changes at the coming edge
    if (load) fr_restart_due = fr_run;
    else if (fr_run && !close_hold && $urandom_range(99, 0) < close_pct) fr_close_due = 1;
    if (!fr_run && cycle >= timer_start_at) begin
      fr_run = 1;
      fr_restart_due = 1;
    end
  endtask

  task automatic run_phase(string name, int count);
    requests_left = count;
    while (requests_left > 0 || m_flight || offering) begin
      @(negedge clk);
      step();
      frame_timer_drive(cycle);
      frame_timer_step(0, 0);
      if (cycle > 4000000) begin
        fail({"phase ", name, " did not finish"});
        return;
      end
    end
    $display("phase %s done at clock %0d, windows %0d", name, cycle, n_windows);
  endtask

  task automatic set_params();
    gp_bank0[32*`KD_GP_GATE_LEAD+:32] = gate_lead;
    gp_bank0[32*`KD_GP_MAC_MARGIN+:32] = 32'd10;
    gp_bank0[32*`KD_GP_LOOKAHEAD+:32] = 32'hffff_ffff;
    gp_bank0[32*`KD_GP_FRAME_LEN+:32] = frame_len_param;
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
      frame_timer_step(0, 0);
    end
    rst_n = 1;

    // Requests wait for the timer to start.
    run_phase("timer_start", 40);

    run_phase("plain", 600);

    bundle_pct = 80;
    onu_count = 2;
    gap_max = 1;
    run_phase("bundle", 600);

    depth = 2;
    close_pct = 2;
    run_phase("full", 600);
    depth = 512;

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
    frame_len_param = 600;
    set_params();
    run_phase("discovery", 500);
    disc_pct = 10;

    load_permille = 2;
    bundle_pct = 50;
    run_phase("time_load", 800);
    load_permille = 0;

    busy_max = 200;
    close_pct = 8;
    depth = 3;
    pw_stall_pct = 60;
    run_phase("busy_buffer", 500);

    repeat (20) @(negedge clk);
    if (got_map_full != exp_map_full)
      fail($sformatf("MAP_FULL counted %0d expected %0d", got_map_full, exp_map_full));
    if (got_split != exp_split)
      fail($sformatf("FRAME_SPLIT counted %0d expected %0d", got_split, exp_split));

    $display("windows %0d split %0d full moves %0d followers %0d fallbacks %0d", n_windows,
             n_split, n_full, n_followers, n_fallback);
    $display("leader skips %0d last at frame start %0d discovery moved %0d long %0d", n_skip,
             n_last_anyway, n_disc_moved, n_disc_long);
    $display("messages %0d loads mid-window %0d wait clocks %0d next-frame parts %0d", n_messages,
             n_loads_mid, n_waits, n_next);
    $display("step-1 moves %0d follower full moves %0d", n_step1, n_follower_full);
    $display("timer closes %0d (held %0d) restarts %0d commits %0d", ft_closes, ft_held_closes,
             ft_restarts, ft_commits);
    if (n_split == 0 || n_full == 0 || n_followers == 0 || n_fallback == 0)
      fail("split, full move, follower or follower fallback never seen");
    if (n_skip == 0 || n_last_anyway == 0 || n_disc_moved == 0 || n_disc_long == 0)
      fail("a no-data rule or a discovery rule never seen");
    if (n_messages == 0 || n_loads_mid == 0 || n_next == 0 || n_follower_full == 0)
      fail("message, load mid-window, next-frame part or follower full move never seen");
    if (ft_closes == 0 || ft_held_closes == 0 || ft_restarts == 0 || ft_commits == 0)
      fail("timer close, held close, restart or commit never seen");

    if (errors == 0) $display("TEST PASSED kd_frame_unit");
    else $display("TEST FAILED kd_frame_unit: %s", first_error);
    $finish;
  end

endmodule
