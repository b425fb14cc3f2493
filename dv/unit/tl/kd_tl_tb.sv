// Unit testbench of kd_tl against a scalar model of the placement rule.
`include "kd_defs.vh"

// The model and stimulus classes live in the bench file, and lint does not follow
// class members through handles or the record fields a bench leaves unread.
/* verilator lint_off DECLFILENAME */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */

typedef bit [31:0] tq_t;

typedef struct {
  bit valid;
  bit gate;
  bit [6:0] onu;
  tq_t end_time;
  tq_t clear;
  bit [7:0] lead_link;
  bit [7:0] lead_serial;
  tq_t lead_deadline;
  bit [15:0] lead_rtt;
  bit lead_pres;
  longint pres_clock;
} tail_t;

typedef struct {
  tq_t start;
  tq_t end_time;
  tq_t deadline;
  tq_t xmit;
  bit  follower;
  bit  hold;
  bit  overlap;
  bit  timeline_set;
  bit  bound_start;
  bit  bound_leader;
  bit [15:0] tol;  // RX_TOLERANCE of the snapshot clock
} place_t;

function automatic bit later(tq_t a, tq_t b);  // a strictly after b
  return $signed(a - b) > 0;
endfunction

// SCALAR MODEL
class kd_tl_model;
  tq_t now;
  tq_t sei;
  tail_t tail;
  tq_t saved_sei;
  tail_t saved;
  bit last_valid;
  tq_t reaches[$];  // latest E + T up to each window announced since reset or load, a reclaim included
  bit [3:0] last_type;
  bit [7:0] last_link;
  bit [7:0] last_serial;

  // request in flight
  bit flight;
  bit [`KD_GR_W-1:0] req;
  bit from_grant;
  bit message;
  bit [15:0] lead;
  bit [15:0] margin;
  tq_t lookahead;
  bit exact;
  longint accept_clock;
  longint first_snap;
  place_t expect_place;
  bit announced;
  bit [`KD_QG_W-1:0] expect_qg;
  tq_t place_now;  // now in the placement clock
  int release_wait;

  // coverage
  int n_windows;
  int n_followers;
  int n_follow_presented;
  int n_holds;
  int n_reclaims;
  int n_reclaim_behind;  // reclaims restoring an SEI behind now
  int n_loads_in_flight;
  int n_wraps;
  int n_reach_start;
  int n_sei_start;
  int n_messages;
  int n_clash;
  int n_load_at_emit;
  int n_load_ahead;
  int n_load_placed;
  int n_bound_starts;
  int n_bound_leaders;

  function void reset();
    now = 0;
    sei = 0;
    tail = '{default: 0};
    saved = '{default: 0};
    saved_sei = 0;
    last_valid = 0;
    flight = 0;
    announced = 0;
    reaches.delete();
  endfunction

  // Spacing bound of the next window, from the reach of the window eight places back.
  function bit bound_of(bit [15:0] tol, output tq_t bound);
    if (reaches.size() < 8) return 0;
    bound = reaches[reaches.size()-8] + tq_t'(tol) + 1;
    return 1;
  endfunction

  function void enter_reach(tq_t end_time, bit [15:0] tol);
    tq_t reach = end_time + tq_t'(tol);
    if (reaches.size() > 0 && !later(reach, reaches[reaches.size()-1]))
      reach = reaches[reaches.size()-1];
    reaches.push_back(reach);
    if (reaches.size() > 9) void'(reaches.pop_front());
  endfunction

  function place_t compute(tq_t snap_now, bit pres, bit [15:0] tol);
    place_t p;
    tq_t bound;
    bit bounded = bound_of(tol, bound);
    tq_t floor_time = (bounded && later(bound, sei)) ? bound : sei;
    bit [`KD_OP_W-1:0] op = req[`KD_GR_OP];
    tq_t t = snap_now + tq_t'(lead);
    tq_t reach = t + tq_t'(req[`KD_GR_RTT]);
    bit lead_ok = pres || $signed(tail.lead_deadline - snap_now) >= `KD_TL_OUT_LAT_TQ;
    tq_t data_len = tq_t'(req[`KD_GR_GRANT]) + tq_t'(op[`KD_OP_RPT]);
    tq_t ahead;
    p.tol = tol;
    p.follower = req[`KD_GR_BUNDLE] && req[`KD_GR_TYPE] == `KD_GT_GATE && tail.valid &&
        tail.gate && tail.onu == req[`KD_GR_ONU] && $signed(tail.end_time - reach) >= 0 && lead_ok &&
        (!bounded || $signed(tail.end_time - bound) >= 0);
    p.bound_leader = req[`KD_GR_BUNDLE] && req[`KD_GR_TYPE] == `KD_GT_GATE && tail.valid &&
        tail.gate && tail.onu == req[`KD_GR_ONU] && $signed(tail.end_time - reach) >= 0 && lead_ok &&
        !p.follower;
    p.bound_start = 0;
    if (p.follower) begin
      p.start = tail.end_time;
      p.timeline_set = later(tail.end_time, reach);
    end else if (later(floor_time, reach)) begin
      p.start = floor_time;
      p.timeline_set = 1;
      p.bound_start = floor_time != sei;
    end else begin
      p.start = reach;
      p.timeline_set = 0;
    end
    p.overlap = tail.valid &&
        (p.follower ? later(tail.end_time, p.start) : later(tail.clear, p.start));
    if (p.overlap) begin
      p.start = tail.clear;
      p.follower = 0;
      p.timeline_set = 1;
    end
    p.end_time = p.start + data_len;
    if (!p.follower) p.end_time += tq_t'(op[`KD_OP_LON]) + tq_t'(op[`KD_OP_SYNC]);
    ahead  = p.start - snap_now;
    p.hold = p.timeline_set && !ahead[31] && ahead > lookahead;
    // a bundle keeps the round-trip time its leader was placed with
    p.xmit = p.start - (p.follower ? tq_t'(tail.lead_rtt) : tq_t'(req[`KD_GR_RTT]));
    if (p.follower && !pres) p.deadline = tail.lead_deadline;
    else p.deadline = p.xmit - tq_t'(margin);
    return p;
  endfunction

  function bit [`KD_QG_W-1:0] record(place_t p);
    bit [`KD_QG_W-1:0] q = '0;
    q[`KD_QG_TYPE] = req[`KD_GR_TYPE];
    q[`KD_QG_LINK] = req[`KD_GR_LINK];
    q[`KD_QG_ONU] = req[`KD_GR_ONU];
    q[`KD_QG_LLID] = req[`KD_GR_LLID];
    q[`KD_QG_SERIAL] = req[`KD_GR_SERIAL];
    q[`KD_QG_CYCLE] = req[`KD_GR_CYCLE];
    q[`KD_QG_GRANT] = req[`KD_GR_GRANT];
    if (!message) begin
      q[`KD_QG_BUNDLE] = p.follower;
      q[`KD_QG_LEAD_LINK] = p.follower ? tail.lead_link : req[`KD_GR_LINK];
      q[`KD_QG_LEAD_SERIAL] = p.follower ? tail.lead_serial : req[`KD_GR_SERIAL];
      q[`KD_QG_START] = p.xmit;
      q[`KD_QG_LENGTH] = p.end_time - p.start;
      // a discovery window is never cancelled and takes the now of its placement
      q[`KD_QG_DEADLINE] = req[`KD_GR_TYPE] == `KD_GT_DISC ? place_now : p.deadline;
    end
    return q;
  endfunction

  function void commit(place_t p);
    bit [`KD_OP_W-1:0] op = req[`KD_GR_OP];
    tq_t own = p.xmit - tq_t'(margin);
    saved = tail;
    saved_sei = sei;
    last_valid = 1;
    last_type = req[`KD_GR_TYPE];
    last_link = req[`KD_GR_LINK];
    last_serial = req[`KD_GR_SERIAL];
    sei = p.end_time + tq_t'(op[`KD_OP_LOFF]) + tq_t'(op[`KD_OP_GUARD]);
    tail.valid = 1;
    tail.gate = req[`KD_GR_TYPE] == `KD_GT_GATE;
    tail.onu = req[`KD_GR_ONU];
    tail.end_time = p.end_time;
    tail.clear = sei;
    if (!p.follower) begin
      tail.lead_link = req[`KD_GR_LINK];
      tail.lead_serial = req[`KD_GR_SERIAL];
      tail.lead_deadline = own;
      tail.lead_rtt = req[`KD_GR_RTT];
      tail.lead_pres = 0;
    end
    enter_reach(p.end_time, p.tol);
    n_windows++;
    if (p.bound_start && !p.overlap) n_bound_starts++;
    if (p.bound_leader) n_bound_leaders++;
    if (p.follower) n_followers++;
    if (p.end_time < p.start) n_wraps++;
    if (!p.follower && p.timeline_set) n_sei_start++;
    if (!p.follower && !p.timeline_set) n_reach_start++;
  endfunction

  function void age(bit [15:0] cur_lead);
    if ($signed(sei - now) < 0) sei = now;
    if ($signed(saved_sei - now) < 0) saved_sei = now;
    if ($signed(tail.end_time - now) < $signed({16'd0, cur_lead})) tail.valid = 0;
    if ($signed(saved.end_time - now) < $signed({16'd0, cur_lead})) saved.valid = 0;
  endfunction
endclass

// STIMULUS
class kd_tl_stim;
  int gap_max = 8;
  int grant_max = 400;
  int rtt_max = 1500;
  int bundle_pct = 50;
  int disc_pct = 10;
  int tick_num = 3;
  int tick_den = 16;
  int load_pct = 0;
  int reset_pct = 0;
  int cx_pct = 20;
  int pr_pct = 60;
  int stall_pct = 20;
  bit near_wrap = 0;
  int clash_pct = 0;
  int load_emit_pct = 0;
  int evt_ready_pct = 50;
  int cx_delay_min = 0;
  int cx_delay_span = 20;
  bit [7:0] last_link;
  bit [15:0] rtt_of[8];
  bit [`KD_OP_W-1:0] op_of[4];
  bit [7:0] serial_of[8];
  bit [6:0] last_onu;
  bit [`KD_GR_W-1:0] script[$];  // directed grants, sent before random ones

  function void shuffle();
    foreach (rtt_of[i]) rtt_of[i] = 16'($urandom_range(rtt_max, 0));
    // The two links of an ONU sit one drift step apart, half the time.
    for (int i = 1; i < 8; i += 2)
    if (rtt_of[i-1] > 0 && $urandom_range(1, 0) == 1)
      rtt_of[i] = rtt_of[i-1] + 16'($urandom_range(2, 0)) - 16'd1;
    foreach (op_of[i]) begin
      op_of[i] = '0;
      op_of[i][`KD_OP_GUARD] = 16'($urandom_range(40, 0));
      op_of[i][`KD_OP_RPT] = 16'($urandom_range(20, 0));
      op_of[i][`KD_OP_LON] = 16'($urandom_range(20, 0));
      op_of[i][`KD_OP_LOFF] = 16'($urandom_range(20, 0));
      op_of[i][`KD_OP_SYNC] = 16'($urandom_range(20, 0));
    end
  endfunction

  function bit [`KD_GR_W-1:0] grant();
    bit [`KD_GR_W-1:0] g = '0;
    bit [7:0] link = 8'($urandom_range(7, 0));
    bit [6:0] onu = 7'(link >> 1);
    if (script.size() > 0) begin
      g = script.pop_front();
      last_onu = g[`KD_GR_ONU];
      return g;
    end
    g[`KD_GR_TYPE] = `KD_GT_GATE;
    g[`KD_GR_LINK] = link;
    g[`KD_GR_ONU]  = onu;
    g[`KD_GR_LLID] = 15'(link + 100);
    serial_of[link[2:0]]++;
    g[`KD_GR_SERIAL] = serial_of[link[2:0]];
    g[`KD_GR_EPOCH] = 8'($urandom);
    g[`KD_GR_CYCLE] = 16'($urandom);
    g[`KD_GR_GRANT] = 24'($urandom_range(grant_max, 0));
    g[`KD_GR_RTT] = rtt_of[link[2:0]];
    g[`KD_GR_BUNDLE] = (onu == last_onu) && ($urandom_range(99, 0) < bundle_pct);
    g[`KD_GR_OP] = op_of[onu[1:0]];
    last_onu = onu;
    last_link = link;
    return g;
  endfunction

  function bit [`KD_GR_W-1:0] disc();
    bit [`KD_GR_W-1:0] g = '0;
    bit clash = $urandom_range(99, 0) < clash_pct;
    int kind = clash ? 2 : $urandom_range(3, 0);
    bit [7:0] link = 8'($urandom_range(7, 0));
    g[`KD_GR_LINK] = link;
    g[`KD_GR_ONU] = 7'(link >> 1);
    g[`KD_GR_SERIAL] = serial_of[link[2:0]];
    g[`KD_GR_EPOCH] = 8'($urandom);
    g[`KD_GR_BUNDLE] = 1'($urandom_range(1, 0));
    case (kind)
      0: g[`KD_GR_TYPE] = `KD_GT_REGISTER;
      1: g[`KD_GR_TYPE] = `KD_GT_DEREGISTER;
      2: begin
        // A ranging window may reuse the serial of the last GATE of its link, as the
        // ranging unit numbers its windows on its own.
        if (clash) begin
          link = last_link;
          g[`KD_GR_LINK] = link;
          g[`KD_GR_ONU] = 7'(link >> 1);
        end else begin
          serial_of[link[2:0]]++;
        end
        g[`KD_GR_SERIAL] = serial_of[link[2:0]];
        g[`KD_GR_TYPE] = `KD_GT_RANGE;
        g[`KD_GR_RTT] = 16'($urandom_range(50, 0));
        g[`KD_GR_GRANT] = 24'($urandom_range(rtt_max, 0));
        g[`KD_GR_OP] = op_of[link[2:1]];
      end
      default: begin
        g[`KD_GR_TYPE]  = `KD_GT_DISC;
        g[`KD_GR_LINK]  = 0;
        g[`KD_GR_ONU]   = 0;
        g[`KD_GR_LLID]  = `KD_LLID_BCAST;
        g[`KD_GR_RTT]   = 16'($urandom_range(50, 0));
        g[`KD_GR_GRANT] = 24'($urandom_range(rtt_max, 64));
      end
    endcase
    return g;
  endfunction
endclass

module kd_tl_tb;

  localparam longint WATCHDOG = 400000;

  logic clk;
  logic rst_n = 0;
  logic mpcp_tick = 0;
  logic mpcp_load = 0;
  logic [31:0] mpcp_load_time = 0;
  wire [31:0] now;
  logic [7:0] epoch = 0;
  logic [`KD_GP_VW-1:0] gp_bank0 = '0;
  logic [`KD_GP_VW-1:0] gp_bank1 = '0;
  logic s_grant_valid = 0;
  wire s_grant_ready;
  logic [`KD_GR_W-1:0] s_grant_data = '0;
  logic s_disc_valid = 0;
  wire s_disc_ready;
  logic [`KD_GR_W-1:0] s_disc_data = '0;
  wire m_gq_valid;
  logic m_gq_ready = 0;
  wire [`KD_QG_W-1:0] m_gq_data;
  wire pw_valid;
  logic pw_ready = 0;
  wire [`KD_PW_W-1:0] pw_data;
  wire [15:0] pw_rtt_max;
  logic cx_valid = 0;
  logic [`KD_CX_W-1:0] cx_data = '0;
  logic pr_valid = 0;
  logic [`KD_PR_W-1:0] pr_data = '0;
  wire tl_restart;
  wire rq_end_valid;
  wire [7:0] rq_end_epoch;
  wire evt_valid;
  logic evt_ready = 1;
  wire [31:0] evt_data;
  wire irq_overlap;
  wire rc_valid;
  wire [`KD_CX_W-1:0] rc_data;
  bit rc_due = 0;
  bit [`KD_CX_W-1:0] rc_expect;
  wire [`KD_NCNT-1:0] cnt_inc;
  wire close_hold;
  wire [`KD_TIME_W-1:0] wr_frame;
  wire mq_valid;
  wire [`KD_MQ_W-1:0] mq_data;
  wire lw_valid;
  wire [`KD_PW_W-1:0] lw_data;

  kd_tl dut (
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
      .m_gq_ready    (m_gq_ready),
      .m_gq_data     (m_gq_data),
      .pw_valid      (pw_valid),
      .pw_ready      (pw_ready),
      .pw_data       (pw_data),
      .pw_rtt_max    (pw_rtt_max),
      .cx_valid      (cx_valid),
      .cx_data       (cx_data),
      .pr_valid      (pr_valid),
      .pr_data       (pr_data),
      .rc_valid      (rc_valid),
      .rc_data       (rc_data),
      .ft_run        (1'b0),
      .ft            ({`KD_FT_W{1'b0}}),
      .close_hold    (close_hold),
      .wr_frame      (wr_frame),
      .msg_room      (1'b1),
      .m_mq_valid    (mq_valid),
      .m_mq_ready    (1'b0),
      .m_mq_data     (mq_data),
      .lw_valid      (lw_valid),
      .lw_data       (lw_data),
      .tl_restart    (tl_restart),
      .rq_end_valid  (rq_end_valid),
      .rq_end_epoch  (rq_end_epoch),
      .evt_valid     (evt_valid),
      .evt_ready     (evt_ready),
      .evt_data      (evt_data),
      .irq_overlap   (irq_overlap),
      .cnt_inc       (cnt_inc)
  );

  initial clk = 0;
  always #5 clk = ~clk;

  kd_tl_model model = new;
  kd_tl_stim stim = new;
  longint cycle = 0;
  tq_t now_hist[longint];
  bit [15:0] tol_hist[longint];  // RX_TOLERANCE active in each clock
  bit [15:0] rtt_hist[longint];  // RTT_MAX active in each clock
  bit [15:0] expect_rtt;  // RTT_MAX of the accept clock, for an exact placement

  `include "kd_unit_util.svh"

  bit load_prev = 0;
  bit pw_valid_prev = 0;
  bit overlap_allowed = 0;
  bit load_request = 0;
  tq_t load_value;
  int n_overlap = 0;
  int n_overlap_evt = 0;
  bit [7:0] overlap_link;

  function automatic bit [15:0] bank_lead(bit bank);
    return bank ? gp_bank1[32*`KD_GP_GATE_LEAD+:16] : gp_bank0[32*`KD_GP_GATE_LEAD+:16];
  endfunction

  function automatic bit [15:0] bank_tolerance(bit bank);
    return bank ? gp_bank1[32*`KD_GP_RX_TOL+:16] : gp_bank0[32*`KD_GP_RX_TOL+:16];
  endfunction

  function automatic bit [15:0] bank_rtt_max(bit bank);
    return bank ? gp_bank1[32*`KD_GP_RTT_MAX+:16] : gp_bank0[32*`KD_GP_RTT_MAX+:16];
  endfunction

  function automatic void set_tolerance(int tol0, int tol1);
    gp_bank0[32*`KD_GP_RX_TOL+:32] = tol0;
    gp_bank1[32*`KD_GP_RX_TOL+:32] = tol1;
  endfunction

  function automatic void set_bank(bit bank, int lead, int margin, int lookahead);
    logic [`KD_GP_VW-1:0] v = bank ? gp_bank1 : gp_bank0;
    v[32*`KD_GP_GATE_LEAD+:32]  = lead;
    v[32*`KD_GP_MAC_MARGIN+:32] = margin;
    v[32*`KD_GP_LOOKAHEAD+:32]  = lookahead;
    if (bank) gp_bank1 = v;
    else gp_bank0 = v;
  endfunction

  // Finds a snapshot clock that explains a window placed after a hold or a time load.
  // A follower's window does not show whether its leader counted as presented at the
  // snapshot, so every deadline that some matching snapshot gives is accepted. RTT_MAX beside
  // the record must be that of the same snapshot.
  bit  alt_deadline_ok;
  tq_t alt_deadline;

  function automatic bit search(bit [`KD_PW_W-1:0] seen, bit [15:0] seen_rtt,
                                output place_t found);
    bit hit = 0;
    alt_deadline_ok = 0;
    for (longint s = model.first_snap; s < cycle; s++) begin
      bit pres = model.tail.lead_pres && model.tail.pres_clock <= s;
      place_t p;
      if (!now_hist.exists(s)) continue;
      p = model.compute(now_hist[s], pres, tol_hist[s]);
      if (!p.hold && p.start == seen[`KD_PW_START] && p.end_time == seen[`KD_PW_END] &&
          p.follower == seen[`KD_PW_BUNDLE] && p.tol == seen[`KD_PW_TOL] &&
          rtt_hist[s] == seen_rtt) begin
        if (!hit) found = p;
        else if (p.deadline != found.deadline) begin
          alt_deadline_ok = 1;
          alt_deadline = p.deadline;
        end
        hit = 1;
      end
    end
    return hit;
  endfunction

  // Placement of a window that kd_tl had placed but not announced when time was loaded.
  // An offered window is judged as if it had been taken. One never offered was placed
  // in the clock before the load, from the snapshot five clocks before that.
  bit pw_offered;
  tq_t load_now_seen;
  tq_t load_clear_seen;

  task automatic withdrawn_window(output bit placed, output place_t p);
    longint snap;
    bit pres;
    placed = dut.state_reg == 4'd7 && dut.pw_pending_reg;
    if (!placed) return;
    if (model.exact) begin
      p = model.expect_place;
    end else if (pw_offered) begin
      if (!search(pw_data, pw_rtt_max, p)) fail("withdrawn window not explained by the rule");
    end else begin
      snap = cycle - 6;
      pres = model.tail.lead_pres && model.tail.pres_clock <= snap;
      p = model.compute(now_hist[snap], pres, tol_hist[snap]);
    end
    if (pw_data[`KD_PW_START] != p.start || pw_data[`KD_PW_END] != p.end_time)
      fail($sformatf("withdrawn window [%h,%h) not the rule's [%h,%h)", pw_data[`KD_PW_START],
                     pw_data[`KD_PW_END], p.start, p.end_time));
  endtask

  typedef struct {
    longint at;
    bit cancel;
    bit [3:0] kind;
    bit [7:0] link;
    bit [7:0] serial;
  } down_t;
  down_t down_q[$];

  // MONITOR AND MODEL STEP
  task automatic monitor_step();
    int roll;
    down_t d;
    bit pw_fire;
    bit gq_fire;
    bit grant_fire;
    bit disc_fire;
    bit reclaimed;
    bit idle;
    place_t p;
    place_t none;
    bit ok;
    bit [`KD_GR_W-1:0] r;
    bit [`KD_QG_W-1:0] alt_qg;
    bit bank;
    logic [`KD_GP_VW-1:0] v;

    pw_offered = pw_valid_prev;
    pw_fire = pw_valid && pw_ready;
    gq_fire = m_gq_valid && m_gq_ready;
    grant_fire = s_grant_valid && s_grant_ready;
    disc_fire = s_disc_valid && s_disc_ready;
    reclaimed = 0;
    idle = !model.flight;
    cycle++;
    if (!rst_n) begin
      model.reset();
      load_prev = 0;
      pw_valid_prev = 0;
      rc_due = 0;
    end else begin
      now_hist[cycle] = model.now;
      tol_hist[cycle] = bank_tolerance(epoch[0]);
      rtt_hist[cycle] = bank_rtt_max(epoch[0]);
      if (now_hist.exists(cycle - 70000)) now_hist.delete(cycle - 70000);
      if (tol_hist.exists(cycle - 70000)) tol_hist.delete(cycle - 70000);
      if (rtt_hist.exists(cycle - 70000)) rtt_hist.delete(cycle - 70000);

      if (now !== model.now) fail($sformatf("now %h expected %h", now, model.now));
      if (tl_restart !== (load_prev || mpcp_load))
        fail("tl_restart not raised in the load clock and the clock after it");
      if (rc_valid !== rc_due) fail("rc_valid differs from the reclaims of the model");
      else if (rc_valid && rc_data !== rc_expect) fail("rc_data does not name the reclaimed window");
      if (cnt_inc[`KD_C_TIME_LOAD] !== load_prev) fail("TIME_LOAD count does not follow the load");
      if (lw_valid !== pw_fire || (lw_valid && lw_data !== pw_data))
        fail("link window write differs from the announced window");
      if (close_hold !== 0 || mq_valid !== 0) fail("framed outputs active in the polling build");
      if (grant_fire && disc_fire) fail("both request inputs taken in one clock");
      if (!idle && (grant_fire || disc_fire)) fail("request taken while busy");

      // overlap guard
      if (cnt_inc[`KD_C_OVERLAP] !== irq_overlap)
        fail("OVERLAP count does not follow the interrupt");
      if (irq_overlap) begin
        n_overlap++;
        overlap_link = model.req[`KD_GR_LINK];
        if (!overlap_allowed) fail("overlap guard fired on a sound timeline");
      end
      if (evt_valid && evt_ready) begin
        n_overlap_evt++;
        if (evt_data !== {`KD_EVC_OVERLAP, 20'd0, overlap_link}) fail("overlap event wrong");
      end

      // presentation
      if (pr_valid) begin
        if (model.tail.gate && pr_data[`KD_PR_LINK] == model.tail.lead_link &&
            pr_data[`KD_PR_SERIAL] == model.tail.lead_serial && !model.tail.lead_pres) begin
          model.tail.lead_pres  = 1;
          model.tail.pres_clock = cycle;
        end
        if (model.saved.gate && pr_data[`KD_PR_LINK] == model.saved.lead_link &&
            pr_data[`KD_PR_SERIAL] == model.saved.lead_serial)
          model.saved.lead_pres = 1;
      end

      // The window is announced from the clock after its placement on.
      if (pw_valid && !pw_valid_prev) model.place_now = now_hist[cycle-1];
      pw_valid_prev = pw_valid;

      // placed window
      if (pw_fire) begin
        if (!model.flight || model.message) fail("window announced without a request");
        else if (model.announced) fail("window announced twice");
        else begin
          if (model.exact) begin
            alt_deadline_ok = 0;
            p = model.expect_place;
            ok = (pw_data[`KD_PW_START] == p.start) && (pw_data[`KD_PW_END] == p.end_time) &&
                (pw_data[`KD_PW_BUNDLE] == p.follower) && (pw_data[`KD_PW_TOL] == p.tol);
            if (pw_rtt_max != expect_rtt)
              fail($sformatf("window carries RTT_MAX %0d, placed under %0d", pw_rtt_max,
                             expect_rtt));
          end else begin
            ok = search(pw_data, pw_rtt_max, p);
          end
          if (!ok)
            fail($sformatf(
                 "link %0d window [%h,%h) b%0d t%0d not the rule's [%h,%h) b%0d t%0d",
                 pw_data[`KD_PW_LINK],
                 pw_data[`KD_PW_START],
                 pw_data[`KD_PW_END],
                 pw_data[`KD_PW_BUNDLE],
                 pw_data[`KD_PW_TOL],
                 p.start,
                 p.end_time,
                 p.follower,
                 p.tol
                 ));
          if (pw_data[`KD_PW_TYPE] != model.req[`KD_GR_TYPE] ||
              pw_data[`KD_PW_LINK] != model.req[`KD_GR_LINK] ||
              pw_data[`KD_PW_ONU] != model.req[`KD_GR_ONU] ||
              pw_data[`KD_PW_SERIAL] != model.req[`KD_GR_SERIAL])
            fail("window identity does not match its request");
          if (p.follower && model.tail.lead_pres) model.n_follow_presented++;
          model.expect_qg = model.record(p);
          model.commit(p);
          model.announced = 1;
        end
      end

      // queued record
      if (gq_fire) begin
        if (!model.flight) fail("record queued without a request");
        else if (!model.message && !model.announced) fail("record queued before its window");
        else begin
          // a follower is marked once its leader was seen on pr before this clock
          model.expect_qg[`KD_QG_SHOWN] = model.expect_qg[`KD_QG_BUNDLE] &&
              model.tail.lead_pres && model.tail.pres_clock < cycle;
          alt_qg = model.expect_qg;
          alt_qg[`KD_QG_DEADLINE] = alt_deadline;
          if (m_gq_data !== model.expect_qg && !(alt_deadline_ok && m_gq_data === alt_qg))
            fail($sformatf("queued record %h expected %h", m_gq_data, model.expect_qg));
        end
      end
      // Discovery windows share link 0 and its serials, so they get no feedback here.
      if (gq_fire && (m_gq_data[`KD_QG_TYPE] == `KD_GT_GATE ||
                      m_gq_data[`KD_QG_TYPE] == `KD_GT_RANGE)) begin
        roll = $urandom_range(99, 0);
        d.kind = m_gq_data[`KD_QG_TYPE];
        d.link = m_gq_data[`KD_QG_LINK];
        d.serial = m_gq_data[`KD_QG_SERIAL];
        d.at = cycle + longint'(stim.cx_delay_min) + longint'($urandom_range(stim.cx_delay_span, 0));
        d.cancel = roll < stim.cx_pct;
        // the queue reports presentation of GATE records only
        if (roll < stim.cx_pct || (roll < stim.cx_pct + stim.pr_pct && d.kind == `KD_GT_GATE))
          down_q.push_back(d);
      end

      if (rq_end_valid !== (gq_fire && model.flight && model.from_grant))
        fail("rq_end_valid wrong");
      else if (rq_end_valid && rq_end_epoch !== model.req[`KD_GR_EPOCH]) fail("rq_end_epoch wrong");

      // time load
      if (mpcp_load && dut.state_reg == 4'd7 && dut.pw_pending_reg) model.n_load_at_emit++;
      if (mpcp_load) begin
        bit [`KD_OP_W-1:0] op = model.req[`KD_GR_OP];
        tq_t carried = model.sei;
        tq_t lead_before;
        bit placed = 0;
        load_now_seen = model.now;
        load_clear_seen = model.tail.clear;
        // A window placed but not yet announced is withdrawn and placed again, and the
        // SEI carried through the load still holds it.
        if (model.flight && !model.message && !model.announced) withdrawn_window(placed, p);
        if (placed) begin
          carried = p.end_time + tq_t'(op[`KD_OP_LOFF]) + tq_t'(op[`KD_OP_GUARD]);
          model.n_load_placed++;
        end
        lead_before = carried - model.now;
        if (lead_before[31]) lead_before = 0;
        if (lead_before != 0) model.n_load_ahead++;
        model.sei = mpcp_load_time + lead_before;
        model.tail.valid = 0;
        model.saved.valid = 0;
        model.last_valid = 0;
        model.reaches.delete();
        if (model.flight && !model.message && !model.announced) begin
          model.exact = 0;
          model.first_snap = cycle + 1;
          model.n_loads_in_flight++;
        end
      end

      // reclaim
      if (idle && cx_valid && !mpcp_load && model.last_valid &&
          cx_data[`KD_CX_TYPE] != model.last_type &&
          cx_data[`KD_CX_LINK] == model.last_link && cx_data[`KD_CX_SERIAL] == model.last_serial)
        model.n_clash++;
      if (idle && cx_valid && !mpcp_load && model.last_valid &&
          cx_data[`KD_CX_TYPE] == model.last_type &&
          cx_data[`KD_CX_LINK] == model.last_link && cx_data[`KD_CX_SERIAL] == model.last_serial) begin
        if ($signed(model.saved_sei - model.now) < 0) model.n_reclaim_behind++;
        model.sei = model.saved_sei;
        model.tail = model.saved;
        model.tail.pres_clock = cycle;
        model.saved.valid = 0;
        model.last_valid = 0;
        model.n_reclaims++;
        reclaimed = 1;
        rc_expect = cx_data;
      end
      rc_due = reclaimed;

      // a restored SEI and tail are aged in the reclaim clock as in any idle clock
      if (idle && !mpcp_load) model.age(bank_lead(epoch[0]));

      // accepted request
      if (grant_fire || disc_fire) begin
        r = disc_fire ? s_disc_data : s_grant_data;
        bank = disc_fire ? epoch[0] : r[42];
        v = bank ? gp_bank1 : gp_bank0;
        model.flight = 1;
        model.req = r;
        model.from_grant = grant_fire;
        model.message = r[`KD_GR_TYPE] == `KD_GT_REGISTER || r[`KD_GR_TYPE] == `KD_GT_DEREGISTER;
        model.lead = v[32*`KD_GP_GATE_LEAD+:16];
        model.margin = v[32*`KD_GP_MAC_MARGIN+:16];
        model.lookahead = v[32*`KD_GP_LOOKAHEAD+:32];
        model.accept_clock = cycle;
        model.announced = 0;
        model.release_wait = 0;
        if (model.message) begin
          none = '{default: 0};
          model.expect_qg = model.record(none);
          model.expect_qg[`KD_QG_DEADLINE] = model.now;
          model.n_messages++;
        end else if (mpcp_load) begin
          model.exact = 0;
          model.first_snap = cycle + 1;
        end else begin
          model.expect_place = model.compute(model.now, model.tail.lead_pres, bank_tolerance(epoch[0]));
          expect_rtt = bank_rtt_max(epoch[0]);
          model.exact = !model.expect_place.hold;
          model.first_snap = cycle + 1;
          if (model.expect_place.hold) model.n_holds++;
        end
      end else if (gq_fire) begin
        model.flight = 0;
      end

      // release bound for a held request
      if (model.flight && !model.message && !model.announced && !model.exact) begin
        p = model.compute(model.now, model.tail.lead_pres, bank_tolerance(epoch[0]));
        if (!p.hold) model.release_wait++;
        if (model.release_wait > 200) fail("held request not released");
      end
      if (model.flight && cycle - model.accept_clock > 300 && model.exact)
        fail("request not placed in time");

      if (mpcp_load) model.now = mpcp_load_time;
      else if (mpcp_tick) model.now++;
      load_prev = mpcp_load;
    end
  endtask

  initial
    forever begin
      @(posedge clk);
      monitor_step();
    end

  // DRIVERS
  int reqs_left = 0;
  int injections_left = 0;
  bit sei_forced = 0;
  int gap = 0;
  int tick_phase = 0;

  task automatic drive_step();
    if (!rst_n) begin
      s_grant_valid <= 0;
      s_disc_valid <= 0;
      cx_valid <= 0;
      pr_valid <= 0;
      mpcp_load <= 0;
      mpcp_tick <= 0;
      down_q.delete();
      return;
    end

    // requests, each held until taken
    if (s_grant_valid && s_grant_ready) s_grant_valid <= 0;
    if (s_disc_valid && s_disc_ready) s_disc_valid <= 0;
    if (gap > 0) gap--;
    else if (reqs_left > 0 && !(s_grant_valid && !s_grant_ready) &&
             !(s_disc_valid && !s_disc_ready)) begin
      if ($urandom_range(99, 0) < stim.disc_pct) begin
        s_disc_valid <= 1;
        s_disc_data  <= stim.disc();
      end else begin
        s_grant_valid <= 1;
        s_grant_data  <= stim.grant();
      end
      reqs_left--;
      gap = $urandom_range(stim.gap_max, 0);
    end

    // downstream queue model
    m_gq_ready <= $urandom_range(99, 0) >= stim.stall_pct;
    pw_ready   <= $urandom_range(99, 0) >= stim.stall_pct / 2;
    evt_ready  <= $urandom_range(99, 0) < stim.evt_ready_pct;
    cx_valid   <= 0;
    pr_valid   <= 0;
    foreach (down_q[i]) begin
      if (down_q[i].at <= cycle) begin
        if (down_q[i].cancel) begin
          cx_valid <= 1;
          cx_data <= '0;
          cx_data[`KD_CX_TYPE] <= down_q[i].kind;
          cx_data[`KD_CX_LINK] <= down_q[i].link;
          cx_data[`KD_CX_SERIAL] <= down_q[i].serial;
        end else begin
          pr_valid <= 1;
          pr_data <= '0;
          pr_data[`KD_PR_LINK] <= down_q[i].link;
          pr_data[`KD_PR_SERIAL] <= down_q[i].serial;
        end
        down_q.delete(i);
        break;
      end
    end

    // Fault injection: SEI is forced back to now in the reach clock of a placement,
    // so the window lands on its predecessor and the overlap guard has to move it.
    if (sei_forced) begin
      release dut.sei_reg;
      sei_forced = 0;
    end else if (injections_left > 0 && dut.state_reg == 4'd3) begin
      force dut.sei_reg = now;
      sei_forced = 1;
      injections_left--;
    end

    // timebase
    tick_phase = (tick_phase + 1) % stim.tick_den;
    mpcp_tick <= tick_phase < stim.tick_num;
    mpcp_load <= 0;
    if (stim.load_emit_pct > 0 && dut.state_reg == 4'd7 && dut.pw_pending_reg && $urandom_range(
            99, 0
        ) < stim.load_emit_pct) begin
      mpcp_load <= 1;
      mpcp_load_time <= now + 32'($urandom_range(50, 0));
    end else if (load_request) begin
      mpcp_load <= 1;
      mpcp_load_time <= load_value;
      load_request = 0;
    end else if ($urandom_range(9999, 0) < stim.load_pct) begin
      mpcp_load <= 1;
      mpcp_load_time <= stim.near_wrap ? 32'hffff_ff00 + 32'($urandom_range(200, 0)) : $urandom;
    end
    if ($urandom_range(3, 0) == 0) epoch <= 8'($urandom);
  endtask

  initial
    forever begin
      @(negedge clk);
      drive_step();
    end

  // PHASES
  task automatic run_phase(string name, int count);
    longint start = cycle;
    reqs_left = count;
    while (reqs_left > 0 || model.flight || s_grant_valid || s_disc_valid) begin
      @(posedge clk);
      if (stim.reset_pct > 0 && $urandom_range(9999, 0) < stim.reset_pct) begin
        @(negedge clk);
        rst_n <= 0;
        repeat ($urandom_range(4, 1)) @(negedge clk);
        rst_n <= 1;
      end
      if (cycle - start > WATCHDOG) begin
        fail($sformatf("watchdog in phase %s", name));
        return;
      end
    end
    repeat (40) @(posedge clk);
    $display("phase %s done at cycle %0d after %0d cycles, %0d windows", name, cycle,
             cycle - start, model.n_windows);
  endtask

  task automatic reset_dut();
    @(negedge clk);
    rst_n <= 0;
    repeat (3) @(negedge clk);
    rst_n <= 1;
    repeat (2) @(negedge clk);
  endtask

  // Clock of every overlap interrupt, for the distance between two
  longint overlap_at[$];
  always @(posedge clk) if (rst_n && irq_overlap) overlap_at.push_back(cycle);

  task automatic restart_at(tq_t time_value);
    load_value   = time_value;
    load_request = 1;
    wait (!load_request);
    @(negedge clk);
  endtask

  // One window per step, each under its own tolerance, so that a commit can fall between
  // any two. Window k goes to ONU onu_of[k], and follows the window before it when that
  // one has the same ONU. The window check_k must start check_offset after the first end.
  bit [`KD_PW_W-1:0] announced[$];
  always @(posedge clk) if (rst_n && pw_valid && pw_ready) announced.push_back(pw_data);

  task automatic tolerance_case(string name, int tol_of[$], int onu_of[$], int check_k,
                                int check_offset);
    bit [`KD_OP_W-1:0] op = '0;
    bit [`KD_GR_W-1:0] g;
    tq_t first_end;
    reset_dut();
    announced.delete();
    op[`KD_OP_RPT] = 2;
    op[`KD_OP_LON] = 4;
    op[`KD_OP_SYNC] = 4;
    foreach (tol_of[k]) begin
      g = '0;
      g[`KD_GR_TYPE] = `KD_GT_GATE;
      g[`KD_GR_LINK] = 8'(16 + k);
      g[`KD_GR_ONU] = 7'(onu_of[k]);
      g[`KD_GR_LLID] = 15'(200 + k);
      g[`KD_GR_SERIAL] = 8'(k + 1);
      g[`KD_GR_RTT] = 16'd12;
      g[`KD_GR_BUNDLE] = k != 0 && onu_of[k] == onu_of[k-1];
      g[`KD_GR_OP] = op;
      stim.script.push_back(g);
      set_tolerance(tol_of[k], tol_of[k]);
      run_phase($sformatf("spacing_%s_%0d", name, k), 1);
    end
    if (announced.size() != tol_of.size()) begin
      fail($sformatf("%s: %0d windows announced for %0d requests", name, announced.size(), tol_of.size()));
      return;
    end
    first_end = announced[0][`KD_PW_END];
    foreach (announced[k])
      if (announced[k][`KD_PW_TOL] != 16'(tol_of[k]))
        fail($sformatf("%s: window %0d carries tolerance %0d, placed under %0d", name, k,
                       announced[k][`KD_PW_TOL], tol_of[k]));
    if (announced[check_k][`KD_PW_BUNDLE] || announced[check_k][`KD_PW_START] != first_end + tq_t'(check_offset))
      fail($sformatf("%s: window %0d starts %0d TQ after the first end, expected %0d", name, check_k,
                     announced[check_k][`KD_PW_START] - first_end, check_offset));
    else $display("%s: window %0d starts %0d TQ after the first end", name, check_k, check_offset);
  endtask

  initial begin
    string only;
    if (!$value$plusargs("test=%s", only)) only = "";
    stim.shuffle();
    set_bank(0, 256, 64, 262144);
    set_bank(1, 256, 64, 262144);
    // Only kd_disc reads RTT_MAX of a placement, so the banks differ to show its clock.
    gp_bank0[32*`KD_GP_RTT_MAX+:32] = 900;
    gp_bank1[32*`KD_GP_RTT_MAX+:32] = 1300;
    repeat (4) @(negedge clk);
    rst_n <= 1;
    repeat (2) @(negedge clk);

    if (only == "" || only == "basic") run_phase("basic", 400);

    if (only == "" || only == "idle_gap") begin
      stim.gap_max  = 3000;
      stim.tick_num = 8;
      run_phase("idle_gap", 60);
      stim.gap_max  = 8;
      stim.tick_num = 3;
    end

    if (only == "" || only == "followers") begin
      stim.bundle_pct = 95;
      stim.rtt_max = 40;
      stim.shuffle();
      stim.disc_pct = 0;
      stim.pr_pct   = 90;
      stim.cx_pct   = 5;
      run_phase("followers", 400);
      stim.gap_max = 200;
      run_phase("followers_slow", 150);
      stim.gap_max = 8;
      stim.bundle_pct = 50;
      stim.rtt_max = 1500;
      stim.disc_pct = 10;
      stim.pr_pct = 60;
      stim.cx_pct = 20;
      stim.shuffle();
    end

    // Ten idle links of one ONU with a report of 2 TQ and RX_TOLERANCE 8 would form one
    // bundle with followers 2 TQ apart. The ninth window must open a new burst at the
    // bound, 17 TQ after the first window's end, and the tenth follows it again.
    if (only == "" || only == "spacing_idle_links") begin
      bit [`KD_OP_W-1:0] op = '0;
      bit [`KD_GR_W-1:0] g;
      bit [`KD_PW_W-1:0] seen[$];
      tq_t first_end;
      reset_dut();
      set_tolerance(8, 8);
      op[`KD_OP_RPT] = 2;
      op[`KD_OP_LON] = 4;
      op[`KD_OP_SYNC] = 4;
      for (int k = 0; k < 10; k++) begin
        g = '0;
        g[`KD_GR_TYPE] = `KD_GT_GATE;
        g[`KD_GR_LINK] = 8'(16 + k);
        g[`KD_GR_ONU] = 7'd9;
        g[`KD_GR_LLID] = 15'(200 + k);
        g[`KD_GR_SERIAL] = 8'(k + 1);
        g[`KD_GR_RTT] = 16'd12;
        g[`KD_GR_BUNDLE] = k != 0;
        g[`KD_GR_OP] = op;
        stim.script.push_back(g);
      end
      // Time stands still, so every tail stays reachable.
      stim.disc_pct = 0;
      stim.gap_max = 0;
      stim.cx_pct = 0;
      stim.tick_num = 0;
      fork
        begin
          while (seen.size() < 10) begin
            @(posedge clk);
            if (pw_valid && pw_ready) seen.push_back(pw_data);
          end
        end
      join_none
      run_phase("spacing_idle_links", 10);
      wait (seen.size() == 10);
      first_end = seen[0][`KD_PW_END];
      for (int k = 1; k < 8; k++)
        if (!seen[k][`KD_PW_BUNDLE] || seen[k][`KD_PW_START] != first_end + tq_t'(2 * (k - 1)) ||
            seen[k][`KD_PW_END] != first_end + tq_t'(2 * k))
          fail($sformatf("idle link %0d not a 2 TQ follower", k));
      if (seen[0][`KD_PW_END] - seen[0][`KD_PW_START] != 10) fail("idle leader not 10 TQ long");
      if (seen[8][`KD_PW_BUNDLE] || seen[8][`KD_PW_START] != first_end + 17 ||
          seen[8][`KD_PW_END] != first_end + 27)
        fail($sformatf("ninth idle link [%h,%h) b%0d, expected a leader at %h", seen[8][`KD_PW_START],
                       seen[8][`KD_PW_END], seen[8][`KD_PW_BUNDLE], first_end + 17));
      if (!seen[9][`KD_PW_BUNDLE] || seen[9][`KD_PW_START] != seen[8][`KD_PW_END])
        fail("tenth idle link does not follow the ninth");
      else $display("ninth idle link starts %0d TQ after the first one's end", seen[8][`KD_PW_START] - first_end);
      stim.disc_pct = 10;
      stim.gap_max = 8;
      stim.cx_pct = 20;
      stim.tick_num = 3;
    end

    // Short windows under two tolerances, with the epoch and so the active value
    // flipping under the placements.
    if (only == "" || only == "spacing") begin
      set_tolerance(40, 200);
      stim.bundle_pct = 90;
      stim.grant_max = 3;
      stim.rtt_max = 40;
      stim.shuffle();
      stim.pr_pct = 90;
      stim.cx_pct = 10;
      run_phase("spacing", 500);
      stim.bundle_pct = 50;
      stim.grant_max = 400;
      stim.rtt_max = 1500;
      stim.shuffle();
      stim.pr_pct = 60;
      stim.cx_pct = 20;
      set_tolerance(0, 0);
    end

    // Windows of ONU 9 (a 10 TQ leader, then 2 TQ followers) are placed under one
    // tolerance and a window of another ONU after a commit that changes it. Every window
    // carries the tolerance it was placed with, and the bound takes the reach E + T of the
    // window eight places back, carried forward past a lower value. Starts are given
    // from the first window's end.
    if (only == "" || only == "spacing_tolerance_change") begin
      stim.disc_pct = 0;
      stim.gap_max = 0;
      stim.cx_pct = 0;
      stim.tick_num = 0;
      // raise: 8 + 40 + 1 after the first end, where the current value alone gives 81
      tolerance_case("raise", '{8, 8, 8, 8, 8, 8, 8, 8, 40}, '{9, 9, 9, 9, 9, 9, 9, 9, 10}, 8, 49);
      // lower: 40 + 8 + 1, where the current value alone gives 17
      tolerance_case("lower", '{40, 40, 40, 40, 40, 40, 40, 40, 8}, '{9, 9, 9, 9, 9, 9, 9, 9, 10}, 8,
                     49);
      // lower then raise: the ninth window is bound by 40 + 0 + 1, and the tenth by the
      // first window's reach carried over the second, 40 + 40 + 1 rather than 2 + 0 + 41
      tolerance_case("lower_raise", '{40, 0, 0, 0, 0, 0, 0, 0, 0, 40},
                     '{9, 9, 9, 9, 9, 9, 9, 9, 10, 11}, 8, 41);
      tolerance_case("lower_raise_tenth", '{40, 0, 0, 0, 0, 0, 0, 0, 0, 40},
                     '{9, 9, 9, 9, 9, 9, 9, 9, 10, 11}, 9, 81);
      stim.disc_pct = 10;
      stim.gap_max = 8;
      stim.cx_pct = 20;
      stim.tick_num = 3;
      set_tolerance(0, 0);
    end

    if (only == "" || only == "banks") begin
      set_bank(1, 40, 16, 262144);
      run_phase("banks", 300);
      set_bank(1, 256, 64, 262144);
    end

    if (only == "" || only == "hold") begin
      set_bank(0, 256, 64, 256 + 1500 + 400);
      set_bank(1, 200, 64, 200 + 1500 + 500);
      stim.grant_max = 300;
      stim.gap_max   = 2;
      stim.tick_num  = 16;
      run_phase("hold", 300);
      stim.tick_num = 3;
      set_bank(0, 256, 64, 262144);
      set_bank(1, 256, 64, 262144);
      stim.grant_max = 400;
      stim.gap_max   = 8;
    end

    // A start set by now + GATE_LEAD + RTT never waits, even past the lookahead.
    if (only == "" || only == "short_lookahead") begin
      set_bank(0, 256, 64, 100);
      set_bank(1, 256, 64, 100);
      stim.tick_num = 16;
      run_phase("short_lookahead", 200);
      set_bank(0, 256, 64, 262144);
      set_bank(1, 256, 64, 262144);
      stim.tick_num = 3;
    end

    if (only == "" || only == "long_rtt") begin
      stim.rtt_max = 12500;
      stim.shuffle();
      set_bank(0, 256, 64, 256 + 12500 + 1200);
      set_bank(1, 256, 64, 256 + 12500 + 1200);
      stim.tick_num = 16;
      run_phase("long_rtt", 200);
      set_bank(0, 256, 64, 262144);
      set_bank(1, 256, 64, 262144);
      stim.rtt_max = 1500;
      stim.shuffle();
      stim.tick_num = 3;
    end

    // A corrupted SEI must be caught by the overlap guard and the window moved behind the tail.
    if (only == "" || only == "overlap") begin
      stim.disc_pct = 0;
      stim.gap_max  = 0;
      run_phase("overlap_fill", 30);
      wait (!model.flight && model.tail.valid && later(model.tail.clear, model.now + 2000));
      @(negedge clk);
      overlap_allowed = 1;
      force dut.sei_reg = model.now;
      @(negedge clk);
      release dut.sei_reg;
      stim.bundle_pct = 0;
      run_phase("overlap", 1);
      repeat (20) @(negedge clk);

      // The corrupted SEI is still held as saved state, so a time load clears it.
      restart_at(model.now);
      repeat (4) @(negedge clk);
      overlap_allowed = 0;
      if (n_overlap != 1 || n_overlap_evt != 1) fail("overlap guard did not report once");
      stim.disc_pct = 10;
      stim.gap_max = 8;
      stim.bundle_pct = 50;
    end

    if (only == "" || only == "reclaim") begin
      stim.cx_pct  = 70;
      stim.pr_pct  = 20;
      stim.gap_max = 30;
      run_phase("reclaim", 300);

      // Each window is cancelled in the clock after its record leaves, and requests
      // come far apart, so now passes the saved SEI before the reclaim. The reset
      // drops the SEI that the phase before left far ahead.
      reset_dut();
      stim.cx_pct = 100;
      stim.pr_pct = 0;
      stim.cx_delay_span = 0;
      stim.gap_max = 2000;
      stim.tick_num = 8;
      stim.grant_max = 8;
      run_phase("reclaim_behind", 40);
      stim.cx_delay_span = 20;
      stim.tick_num = 3;
      stim.grant_max = 400;
      stim.cx_pct  = 20;
      stim.pr_pct  = 60;
      stim.gap_max = 8;
    end

    // A ranging window that shares link and serial with a GATE window must not be
    // reclaimed by the GATE's cancel, nor the GATE by the ranging window's.
    if (only == "" || only == "clash") begin
      stim.clash_pct = 100;
      stim.disc_pct = 50;
      stim.cx_pct = 100;
      stim.cx_delay_min = 20;
      stim.gap_max = 60;
      run_phase("clash", 400);
      stim.cx_delay_min = 0;
      stim.clash_pct = 0;
      stim.disc_pct = 10;
      stim.cx_pct = 20;
      stim.pr_pct = 60;
      stim.gap_max = 8;
    end

    // The wrap can fall in the gap between two windows, so the run is repeated from
    // another load until some window spans it.
    // Two placements in a row meet their predecessors, and both OVERLAP events must come
    // out with their links, first with the event taken at once and then held back.
    if (only == "" || only == "overlap_twice") begin
      int overlaps_before;
      int events_before;
      reset_dut();
      stim.disc_pct = 0;
      stim.gap_max = 0;
      stim.bundle_pct = 0;
      stim.cx_pct = 0;
      for (int round = 0; round < 2; round++) begin
        run_phase("overlap_twice_fill", 30);
        wait (!model.flight && model.tail.valid && later(model.tail.clear, model.now + 4000));
        stim.evt_ready_pct = (round == 0) ? 100 : 0;
        overlaps_before = n_overlap;
        events_before = n_overlap_evt;
        overlap_at.delete();
        @(negedge clk);
        overlap_allowed = 1;
        injections_left = 2;
        if (round == 1)
          fork
            begin
              repeat (40) @(negedge clk);
              stim.evt_ready_pct = 100;
            end
          join_none
        run_phase("overlap_twice", 2);
        repeat (60) @(negedge clk);
        overlap_allowed = 0;
        if (n_overlap - overlaps_before != 2 || n_overlap_evt - events_before != 2)
          fail($sformatf("overlap guard reported %0d times with %0d events, expected 2",
                         n_overlap - overlaps_before, n_overlap_evt - events_before));
        else if (round == 0 && overlap_at[1] - overlap_at[0] > 16)
          fail($sformatf("two overlaps %0d clocks apart", overlap_at[1] - overlap_at[0]));
        else if (round == 1 && overlap_at[1] - overlap_at[0] < 30)
          fail("second overlap did not wait for the first event to be taken");
        else
          $display("overlap guard fired twice, %0d clocks apart", overlap_at[1] - overlap_at[0]);
        // The forced SEI is still held as saved state, so a time load clears it.
        restart_at(model.now);
        repeat (4) @(negedge clk);
      end
      stim.evt_ready_pct = 50;
      stim.disc_pct = 10;
      stim.gap_max = 8;
      stim.bundle_pct = 50;
      stim.cx_pct = 20;
    end

    // SEI far ahead of now is carried through loads backwards and forwards, and the
    // first window after each load starts after the clear time of the last one before.
    if (only == "" || only == "load_carry") begin
      tq_t clear_lead;
      tq_t target;
      tq_t first_start;
      reset_dut();
      stim.disc_pct = 0;
      stim.gap_max  = 0;
      for (int round = 0; round < 6; round++) begin
        run_phase("load_carry_fill", 20);
        wait (!model.flight);
        @(negedge clk);
        if ($signed(model.tail.clear - model.now) < 1000) fail("timeline not ahead before the load");
        case (round % 3)
          0: target = model.now - 32'($urandom_range(20000, 1));
          1: target = model.now + 32'($urandom_range(20000, 1));
          default: target = $urandom;
        endcase
        restart_at(target);
        clear_lead = load_clear_seen - load_now_seen;
        reqs_left = 1;
        wait (pw_valid && pw_ready);
        first_start = pw_data[`KD_PW_START];
        if ($signed(first_start - (target + clear_lead)) < 0)
          fail("window after a time load starts before the last window before it cleared");
        @(negedge clk);
        wait (!model.flight);
      end
      stim.disc_pct = 10;
      stim.gap_max  = 8;
    end

    if (only == "" || only == "wrap") begin
      int wraps_before;
      wraps_before  = model.n_wraps;
      stim.tick_num = 16;
      for (int k = 0; k < 4 && model.n_wraps == wraps_before; k++) begin
        // SEI is carried through a load, so the run starts from reset.
        reset_dut();
        restart_at(32'hffff_f000 + 32'(k * 100));
        run_phase("wrap", 300);
      end
      stim.tick_num = 3;
    end

    if (only == "" || only == "load") begin
      // Loads this frequent keep time from reaching a SEI carried far ahead.
      reset_dut();
      stim.load_pct  = 40;
      stim.near_wrap = 1;
      run_phase("load", 300);
      stim.near_wrap = 0;
      run_phase("load_any", 200);
      stim.load_pct = 0;
      stim.load_emit_pct = 5;
      run_phase("load_at_emit", 300);
      stim.load_emit_pct = 0;
    end

    if (only == "" || only == "reset") begin
      stim.reset_pct = 30;
      run_phase("reset", 300);
      stim.reset_pct = 0;
    end

    $display("windows %0d followers %0d (leader presented %0d) holds %0d reclaims %0d (SEI behind %0d)",
             model.n_windows, model.n_followers, model.n_follow_presented, model.n_holds,
             model.n_reclaims, model.n_reclaim_behind);
    $display("loads in flight %0d wraps %0d reach starts %0d sei starts %0d messages %0d",
             model.n_loads_in_flight, model.n_wraps, model.n_reach_start, model.n_sei_start,
             model.n_messages);
    $display("cancels naming another type %0d loads in the first emit clock %0d", model.n_clash,
             model.n_load_at_emit);
    $display("loads with SEI ahead %0d loads withdrawing a placed window %0d", model.n_load_ahead,
             model.n_load_placed);
    $display("starts set by the spacing bound %0d bundle candidates led by it %0d",
             model.n_bound_starts, model.n_bound_leaders);
    if (only == "") begin
      if (model.n_followers == 0) fail("no follower placed");
      if (model.n_follow_presented == 0) fail("no follower after a presented leader");
      if (model.n_holds == 0) fail("no lookahead hold");
      if (model.n_reclaims == 0) fail("no reclaim");
      if (model.n_reclaim_behind == 0) fail("no reclaim restoring an SEI behind now");
      if (model.n_loads_in_flight == 0) fail("no time load with a request in flight");
      if (model.n_wraps == 0) fail("no window across the wrap of now");
      if (model.n_reach_start == 0 || model.n_sei_start == 0) fail("a start source never used");
      if (model.n_messages == 0) fail("no message");
      if (model.n_clash == 0)
        fail("no cancel naming the last window's link and serial with another type");
      if (model.n_load_at_emit == 0) fail("no time load in the first emit clock");
      if (model.n_load_ahead == 0) fail("no time load with SEI ahead of now");
      if (model.n_load_placed == 0) fail("no time load withdrawing a placed window");
      if (model.n_bound_starts == 0) fail("no start set by the spacing bound");
      if (model.n_bound_leaders == 0) fail("no bundle candidate placed as a leader by the bound");
    end

    finish_unit("kd_tl_unit");
  end

  initial begin
    #(64'd10 * WATCHDOG * 20);
    $display("TEST FAILED kd_tl_unit: watchdog");
    $fatal(1);
  end

endmodule
