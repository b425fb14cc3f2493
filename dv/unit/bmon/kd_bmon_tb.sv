// Unit testbench of kd_bmon against a model of the expected-window list.
`include "kd_defs.vh"

// The model lives in the bench file, and lint does not follow class members through handles.
/* verilator lint_off DECLFILENAME */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */

typedef bit [31:0] tq_t;

// Outcome a window is given by the stimulus
typedef enum int {
  SEG_ONTIME,
  SEG_EARLY,
  SEG_LATE,
  SEG_NONE,
  SEG_ROGUE,      // a link of another ONU sends inside the window
  SEG_UNKNOWN,    // an undecoded source sends inside the window
  SEG_SIBLING,    // the other link of the window's ONU sends inside it
  SEG_COLLISION,  // the other link of the window's ONU sends with a bad status
  SEG_PROMPT,     // on time and not before S, for short windows
  SEG_EXACT,      // at S exactly
  SEG_DAMAGED     // the window's link sends with a bad status, on time, early or late
} seg_kind_t;

class kd_bmon_window;
  bit [3:0] kind;
  int link;
  int onu;
  bit [7:0] serial;
  tq_t s;
  tq_t e;
  int tol;  // RX_TOLERANCE of its placement clock
  int grant;
  bit more;  // a later part of the same window follows
  bit matched;
  bit cancelled;
  bit retired;
  seg_kind_t plan;
endclass

class kd_bmon_segment;
  bit [127:0] record;
  tq_t due;
  kd_bmon_window owner;
endclass

// MODEL
// The model judges every segment by the table of the specification, against the windows the
// stimulus placed, and retires windows in list order.
class kd_bmon_model;
  int timeout;
  int limit;
  kd_bmon_window list[$];
  int miss[int];
  bit quarantined[int];
  int count[`KD_NCNT];
  int retires[string];
  int events[int];
  bit blocked[int];
  longint used_of[int];
  longint wasted_of[int];
  int use_records;
  bit load_seen;
  bit first_known;
  tq_t first_start;
  int stale_ignored;
  int owed[$];  // links of the windows retired here and not yet by the monitor, oldest first

  // A time load empties the list without counting anything.
  function void time_load();
    list.delete();
    owed.delete();
    load_seen = 1;
    first_known = 0;
  endfunction

  function void placed(kd_bmon_window w);
    if (load_seen && !first_known) begin
      first_known = 1;
      first_start = w.s;
    end
    list.push_back(w);
  endfunction

  function void use_one(int link, int used, int wasted);
    if (!used_of.exists(link)) begin
      used_of[link] = 0;
      wasted_of[link] = 0;
    end
    used_of[link] += used;
    wasted_of[link] += wasted;
    use_records++;
  endfunction

  function int onu_of(int link);
    return link >> 1;
  endfunction

  function void miss_one(int link);
    if (quarantined.exists(link)) return;
    if (!miss.exists(link)) miss[link] = 0;
    if (miss[link] < 255) miss[link]++;
    if (miss[link] > limit) begin
      quarantined[link] = 1;
      count[`KD_C_MISS_QUAR]++;
      events[{`KD_EVC_MISS_QUAR, 4'd0, 8'd0, 8'(miss[link]), 8'(link)}]++;
      miss[link] = 0;
    end
  endfunction

  int outcomes[$];  // 0 none, 1 on time, 2 early, 3 late, 4 rogue, 5 undecoded, 6 collision
  int picked_slot;  // cursor slot of the window matched by the last segment, or -1
  int slots[$];
  tq_t judged_at[$];

  function void judge(bit [127:0] r);
    int before_ok = count[`KD_C_BURST_OK];
    int before_early = count[`KD_C_BURST_EARLY];
    int before_late = count[`KD_C_BURST_LATE];
    int before_rogue = count[`KD_C_ROGUE];
    int before_coll = count[`KD_C_DISC_COLL];
    bit undecoded = r[`KD_B_UNKNOWN];
    picked_slot = -1;
    judge_table(r);
    slots.push_back(picked_slot);
    if (count[`KD_C_BURST_OK] != before_ok) outcomes.push_back(1);
    else if (count[`KD_C_BURST_EARLY] != before_early) outcomes.push_back(2);
    else if (count[`KD_C_BURST_LATE] != before_late) outcomes.push_back(3);
    else if (count[`KD_C_ROGUE] != before_rogue) outcomes.push_back(undecoded ? 5 : 4);
    else if (count[`KD_C_DISC_COLL] != before_coll) outcomes.push_back(6);
    else outcomes.push_back(0);
    judged_at.push_back(r[`KD_B_START]);
  endfunction

  function void judge_table(bit [127:0] r);
    int first = -1;
    int pick = -1;
    int link = r[`KD_B_LINK];
    bit unknown = r[`KD_B_UNKNOWN];
    bit good = r[`KD_B_STATUS] == `KD_BS_OK;
    tq_t bs = r[`KD_B_START];
    tq_t be = r[`KD_B_END];
    int idx[$];
    int ontime = -1;
    bit same_onu = 0;
    bit stale = load_seen && (!first_known || $signed(bs - first_start) < 0);
    if (load_seen && first_known && !stale) load_seen = 0;
    for (int i = 0; i < list.size(); i++) begin
      if (list[i].retired) continue;
      if ((list[i].matched || list[i].cancelled) && $signed(bs - list[i].e) >= 0) continue;
      if ($signed(bs - (list[i].e + tq_t'(list[i].tol))) <= 0) begin
        first = i;
        break;
      end
    end
    // The cursor window and the one after it are judged whatever their spans, and the next six
    // only when their spans hold bs.
    if (first >= 0) for (int i = first; i < list.size() && i < first + `KD_BMON_JUDGE; i++) begin
      kd_bmon_window w = list[i];
      if (i < first + 2 || ($signed(bs - (w.s - tq_t'(w.tol))) >= 0 &&
                            $signed(bs - (w.e + tq_t'(w.tol))) <= 0))
        idx.push_back(i);
    end
    foreach (idx[k]) begin
      kd_bmon_window w;
      w = list[idx[k]];
      if (w.kind == `KD_GT_DISC && $signed(bs - w.s) >= 0 && $signed(bs - w.e) < 0) begin
        if (!good) count[`KD_C_DISC_COLL]++;
        return;
      end
    end
    foreach (idx[k]) begin
      kd_bmon_window w;
      w = list[idx[k]];
      if (!unknown && w.kind != `KD_GT_DISC && w.link == link && !w.cancelled && !w.matched) begin
        bit on_time;
        if (w.kind == `KD_GT_RANGE)
          on_time = $signed(bs - (w.s - tq_t'(w.tol))) >= 0 &&
              $signed(bs - (w.e + tq_t'(w.tol))) <= 0;
        else on_time = $signed(bs - (w.s - tq_t'(w.tol))) >= 0 &&
            $signed(bs - (w.s + tq_t'(w.tol))) <= 0;
        if (pick < 0) pick = idx[k];
        if (on_time && ontime < 0) ontime = idx[k];
      end
    end
    if (ontime >= 0) pick = ontime;
    if (pick >= 0) picked_slot = pick - first;
    if (pick >= 0) begin
      kd_bmon_window w = list[pick];
      int d = int'($signed(bs - w.s));
      int u = int'(r[`KD_B_USED]);
      w.matched = 1;
      if (w.kind == `KD_GT_GATE) use_one(link, u < w.grant ? u : w.grant, u < w.grant ? w.grant - u : 0);
      if (d < -w.tol) begin
        count[`KD_C_BURST_EARLY]++;
        miss_one(link);
      end else if (w.kind == `KD_GT_RANGE ? $signed(bs - w.e) > w.tol : d > w.tol) begin
        count[`KD_C_BURST_LATE]++;
        miss_one(link);
      end else begin
        count[`KD_C_BURST_OK]++;
        if (!quarantined.exists(link)) miss[link] = 0;
      end
      return;
    end
    if (stale) begin
      stale_ignored++;
      return;
    end
    if (unknown) begin
      count[`KD_C_ROGUE]++;
      events[{`KD_EVC_ROGUE, 20'd0, 8'hff}]++;
      return;
    end
    if (!good) return;
    foreach (idx[k]) begin
      kd_bmon_window w;
      w = list[idx[k]];
      if (!w.cancelled && w.kind != `KD_GT_DISC && $signed(bs - w.e) < 0 && $signed(be - w.s) > 0 &&
          w.onu == onu_of(link))
        same_onu = 1;
    end
    if (!same_onu) begin
      count[`KD_C_ROGUE]++;
      events[{`KD_EVC_ROGUE, 20'd0, 8'(onu_of(link))}]++;
      blocked[onu_of(link)] = 1;
    end
  endfunction

  // Retires every window whose E + MISS_TIMEOUT lies before now, oldest first.
  function void retire(tq_t now);
    while (list.size() > 0 && $signed(now - list[0].e) > timeout) begin
      kd_bmon_window w = list.pop_front();
      owed.push_back(w.link);
      if (w.kind == `KD_GT_GATE && !w.cancelled) begin
        string key = $sformatf("%0d/%0d", w.link, w.serial);
        if (!w.more) begin
          if (!retires.exists(key)) retires[key] = 0;
          retires[key]++;
        end
        if (!w.matched) begin
          count[`KD_C_BURST_MISS]++;
          miss_one(w.link);
          use_one(w.link, 0, w.grant);
        end
      end
    end
  endfunction
endclass

module kd_bmon_tb;

  localparam int NLINK = 256;
  localparam longint WATCHDOG = 400000;
  localparam int TOL = 8;
  localparam int TMO = 1000;
  localparam int LIMIT = 3;

  logic clk;
  logic rst_n = 0;
  logic [31:0] now = 0;
  logic ctrl_enable = 1;
  logic [`KD_GP_VW-1:0] gp = '0;
  logic s_burst_tvalid = 0;
  wire s_burst_tready;
  logic [`KD_REC_W-1:0] s_burst_tdata = '0;
  logic pw_valid = 0;
  wire pw_ready;
  logic [`KD_PW_W-1:0] pw_data = '0;
  logic cx_valid = 0;
  logic [`KD_CX_W-1:0] cx_data = '0;
  logic rc_valid = 0;
  logic [`KD_CX_W-1:0] rc_data = '0;
  logic tl_restart = 0;
  logic [NLINK*`KD_ST_W-1:0] st_vec;
  logic [NLINK*`KD_ONU_W-1:0] onu_vec;
  wire st_wr_valid;
  wire [`KD_LINK_W-1:0] st_wr_link;
  wire [`KD_ST_W-1:0] st_wr_from;
  wire [`KD_ST_W-1:0] st_wr_to;
  wire st_wr_taken;
  wire block_valid;
  wire [`KD_ONU_W-1:0] block_onu;
  wire rp_retire_valid;
  wire [`KD_LINK_W-1:0] rp_retire_link;
  wire [`KD_SERIAL_W-1:0] rp_retire_serial;
  wire disc_coll;
  wire us_valid;
  wire [`KD_US_W-1:0] us_data;
  wire evt_valid;
  logic evt_ready = 1;
  wire [31:0] evt_data;
  wire irq_rogue;
  wire irq_quarantine;
  wire [`KD_NCNT-1:0] cnt_inc;

  logic [`KD_ST_W-1:0] state[NLINK];

  kd_bmon #(
      .NLINK(NLINK)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .now             (now),
      .ctrl_enable     (ctrl_enable),
      .epoch           (8'd0),
      .gp_bank0        (gp),
      .gp_bank1        (gp),
      .s_burst_tvalid  (s_burst_tvalid),
      .s_burst_tready  (s_burst_tready),
      .s_burst_tdata   (s_burst_tdata),
      .pw_valid        (pw_valid),
      .pw_ready        (pw_ready),
      .pw_data         (pw_data),
      .cx_valid        (cx_valid),
      .cx_data         (cx_data),
      .rc_valid        (rc_valid),
      .rc_data         (rc_data),
      .tl_restart      (tl_restart),
      .st_vec          (st_vec),
      .onu_vec         (onu_vec),
      .st_wr_valid     (st_wr_valid),
      .st_wr_link      (st_wr_link),
      .st_wr_from      (st_wr_from),
      .st_wr_to        (st_wr_to),
      .st_wr_taken     (st_wr_taken),
      .block_valid     (block_valid),
      .block_onu       (block_onu),
      .rp_retire_valid (rp_retire_valid),
      .rp_retire_link  (rp_retire_link),
      .rp_retire_serial(rp_retire_serial),
      .disc_coll       (disc_coll),
      .us_valid        (us_valid),
      .us_data         (us_data),
      .evt_valid       (evt_valid),
      .evt_ready       (evt_ready),
      .evt_data        (evt_data),
      .irq_rogue       (irq_rogue),
      .irq_quarantine  (irq_quarantine),
      .cnt_inc         (cnt_inc)
  );

  initial clk = 0;
  always #5 clk = ~clk;

  // LINK CONTEXT
  // Link l belongs to ONU l / 2, and a quarantine write is taken while the link is ACTIVE.
  always @(*) begin
    for (int l = 0; l < NLINK; l++) begin
      st_vec[l*`KD_ST_W+:`KD_ST_W] = state[l];
      onu_vec[l*`KD_ONU_W+:`KD_ONU_W] = 7'(l >> 1);
    end
  end
  assign st_wr_taken = st_wr_valid && state[st_wr_link] == st_wr_from;

  kd_bmon_model model = new;
  kd_bmon_window placed[$];  // pushed or still to push, in start order
  kd_bmon_segment due[$];
  int next_push = 0;

  `include "kd_unit_util.svh"

  longint cycle = 0;
  int seen[`KD_NCNT];
  int seen_retires[string];
  int seen_events[int];
  bit seen_blocked[int];
  longint seen_used[int];
  longint seen_wasted[int];
  int seen_use_records = 0;
  int more_pct = 0;
  bit hold_stim = 0;  // no window and no segment is driven
  int backlog_max = 0;
  int accepted = 0;
  bit burst_fired = 0;  // transfers at the last rising edge
  bit pw_fired = 0;
  bit [7:0] serial[NLINK];
  int planned[seg_kind_t];
  int n_cancel = 0;
  int n_reclaim = 0;
  int blocks = 0;
  int blocks_of[int];  // block pulses per ONU
  int beyond_two = 0;  // segments matched to a window past the first two
  int lead = 3000;  // TQ by which a window is placed ahead of its start
  int list_max = 0;
  longint full_waits = 0;  // clocks with the list full and a window waiting
  int pushes = 0;

  // MONITOR
  always @(posedge clk) begin
    cycle++;
    if (rst_n) begin
      for (int i = 0; i < `KD_NCNT; i++) if (cnt_inc[i]) seen[i]++;
      if (rp_retire_valid) begin
        string key;
        key = $sformatf("%0d/%0d", rp_retire_link, rp_retire_serial);
        if (!seen_retires.exists(key)) seen_retires[key] = 0;
        seen_retires[key]++;
      end
      if (evt_valid && evt_ready) begin
        if (!seen_events.exists(evt_data)) seen_events[evt_data] = 0;
        seen_events[evt_data]++;
      end
      if (dut.head_pop && model.owed.size() > 0) void'(model.owed.pop_front());
      if (block_valid) begin
        seen_blocked[block_onu] = 1;
        blocks++;
        if (!blocks_of.exists(block_onu)) blocks_of[block_onu] = 0;
        blocks_of[block_onu]++;
      end
      if (us_valid) begin
        automatic int l = us_data[`KD_US_LINK];
        if (!seen_used.exists(l)) begin
          seen_used[l] = 0;
          seen_wasted[l] = 0;
        end
        seen_used[l] += us_data[`KD_US_USED];
        seen_wasted[l] += us_data[`KD_US_WASTED];
        seen_use_records++;
      end
      if (irq_rogue !== cnt_inc[`KD_C_ROGUE]) fail("irq_rogue differs from the ROGUE count");
      if (irq_quarantine !== cnt_inc[`KD_C_MISS_QUAR]) fail("irq_quarantine differs from MISS_QUAR");
      if (st_wr_taken) state[st_wr_link] <= st_wr_to;
      if (st_wr_valid && (st_wr_from != `KD_ST_ACTIVE || st_wr_to != `KD_ST_QUARANTINED))
        fail("state write other than ACTIVE to QUARANTINED");
      if (s_burst_tvalid && s_burst_tready) accepted++;
      if (dut.state_reg == 3'd6) begin
        if (model.outcomes.size() == 0) fail("segment judged that the model does not know");
        else begin
          int expect_outcome;
          tq_t bs;
          int expect_slot;
          expect_outcome = model.outcomes.pop_front();
          bs = model.judged_at.pop_front();
          expect_slot = model.slots.pop_front();
          if (dut.outcome_reg != 3'(expect_outcome))
            fail($sformatf("segment at %0d judged %0d, model %0d", bs, dut.outcome_reg,
                           expect_outcome));
          else if (expect_slot >= 0 && int'(dut.outcome_pick_reg) != expect_slot)
            fail($sformatf("segment at %0d judged against slot %0d, model %0d", bs,
                           dut.outcome_pick_reg, expect_slot));
          else if (expect_slot >= 2) beyond_two++;
        end
      end
      if (int'(dut.list_count) > list_max) list_max = int'(dut.list_count);
      if (pw_valid && !pw_ready && int'(dut.list_count) == `KD_BMON_DEPTH) full_waits++;
      if (pw_valid && pw_ready) pushes++;
      burst_fired = s_burst_tvalid && s_burst_tready;
      pw_fired = pw_valid && pw_ready;
    end
  end

  // STIMULUS
  // Windows are placed well ahead of their start, and each window's segment is sent once the
  // window has ended, so the model sees segments in receive order.
  function automatic bit [127:0] segment(int link, tq_t bs, tq_t be, bit unknown, bit [1:0] status);
    bit [127:0] r = '0;
    r[`KD_B_TYPE] = `KD_BT_BURST;
    r[`KD_B_UNKNOWN] = unknown;
    r[`KD_B_STATUS] = status;
    r[`KD_B_LINK] = 8'(link);
    r[`KD_B_USED] = 24'($urandom_range(1000, 0));
    r[`KD_B_START] = bs;
    r[`KD_B_END] = be;
    return r;
  endfunction

  function automatic void plan_segments(kd_bmon_window w);
    kd_bmon_segment g = new;
    tq_t bs;
    int other;
    g.due = w.e + 2;
    g.owner = w;
    if (w.plan == SEG_DAMAGED) begin
      case ($urandom_range(2, 0))
        0: bs = w.s + tq_t'($urandom_range(2 * TOL, 0) - TOL);
        1: bs = w.s - tq_t'(TOL + 1 + $urandom_range(3, 0));
        default: bs = w.s + tq_t'(TOL + 1 + $urandom_range(3, 0));
      endcase
      g.record = segment(w.link, bs, w.e, 0, $urandom_range(1, 0) ? `KD_BS_COLLISION : `KD_BS_ERROR);
      due.push_back(g);
      return;
    end
    case (w.plan)
      SEG_ONTIME: bs = w.s + tq_t'($urandom_range(2 * TOL, 0) - TOL);
      SEG_PROMPT: bs = w.s + tq_t'($urandom_range(TOL, 0));
      SEG_EXACT: bs = w.s;
      SEG_EARLY: bs = w.s - tq_t'(TOL + 1 + $urandom_range(3, 0));
      SEG_LATE: bs = w.s + tq_t'(TOL + 1 + $urandom_range(3, 0));
      default: bs = w.s + 1;
    endcase
    case (w.plan)
      SEG_NONE: return;
      SEG_ROGUE: begin
        other = (w.link + 2 + 2 * $urandom_range(20, 0)) % NLINK;
        g.record = segment(other, bs, w.e - 1, 0, `KD_BS_OK);
      end
      SEG_UNKNOWN: g.record = segment($urandom_range(255, 0), bs, w.e - 1, 1, `KD_BS_OK);
      SEG_SIBLING: g.record = segment(w.link ^ 1, bs, w.e - 1, 0, `KD_BS_OK);
      SEG_COLLISION: g.record = segment(w.link ^ 1, bs, w.e - 1, 0, `KD_BS_COLLISION);
      default: g.record = segment(w.link, bs, w.e, 0, `KD_BS_OK);
    endcase
    due.push_back(g);
  endfunction

  // Builds n windows from `from` on, for links in [link_lo, link_hi], each len TQ long.
  function automatic void build(int n, tq_t from, int link_lo, int link_hi, int len_lo, int len_hi,
                                int mix);
    tq_t t = from;
    for (int i = 0; i < n; i++) begin
      kd_bmon_window w = new;
      int roll = $urandom_range(99, 0);
      w.kind = `KD_GT_GATE;
      w.link = link_lo + (i % (link_hi - link_lo + 1));
      w.onu = w.link >> 1;
      serial[w.link]++;
      w.serial = serial[w.link];
      w.s = t;
      w.e = t + tq_t'($urandom_range(len_hi, len_lo));
      w.tol = TOL;
      w.grant = $urandom_range(1000, 0);
      w.more = $urandom_range(99, 0) < more_pct;
      if (mix == 4) w.plan = SEG_DAMAGED;
      else if (mix == 3) w.plan = SEG_EXACT;
      else if (mix == 0) w.plan = SEG_PROMPT;
      else if (mix != 1 || roll < 50) w.plan = SEG_ONTIME;
      else if (roll < 58) w.plan = SEG_EARLY;
      else if (roll < 66) w.plan = SEG_LATE;
      else if (roll < 74) w.plan = SEG_NONE;
      else if (roll < 80) w.plan = SEG_ROGUE;
      else if (roll < 86) w.plan = SEG_UNKNOWN;
      else if (roll < 93) w.plan = SEG_SIBLING;
      else w.plan = SEG_COLLISION;
      if (mix == 2 && w.link == link_lo) w.plan = SEG_NONE;
      planned[w.plan]++;
      placed.push_back(w);
      if (mix == 3) t = w.e + ((i % 2 == 0) ? 0 : 3);
      else t = w.e + tq_t'($urandom_range(4, mix == 0 ? 2 : 0));
    end
  endfunction

  // Builds n groups of close windows. Each group holds size_lo to size_hi windows of len_lo to
  // len_hi TQ, spaced gap_lo to gap_hi TQ apart, on links drawn from [link_lo, link_hi]; the
  // first present_max windows drawn as present send a segment on time by up to RX_TOLERANCE,
  // and the others send nothing. Groups lie more than twice the tolerance apart, and the
  // segments of a group are sent after its last window in start order.
  bit close_built = 0;  // segments were queued when the windows were built
  int close_present = 0;
  int close_missing = 0;

  function automatic void build_close(int n, tq_t from, int link_lo, int link_hi, int size_lo,
                                      int size_hi, int len_lo, int len_hi, int gap_lo,
                                      int gap_hi, int present_max, bit distinct_onus);
    tq_t t = from;
    for (int g = 0; g < n; g++) begin
      kd_bmon_window group[$];
      kd_bmon_segment segs[$];
      int size = $urandom_range(size_hi, size_lo);
      int present = $urandom_range(present_max, 1);
      int used_onu[int];
      for (int i = 0; i < size; i++) begin
        kd_bmon_window w = new;
        do w.link = $urandom_range(link_hi, link_lo);
        while (distinct_onus && used_onu.exists(w.link >> 1));
        used_onu[w.link>>1] = 1;
        w.kind = `KD_GT_GATE;
        w.onu = w.link >> 1;
        serial[w.link]++;
        w.serial = serial[w.link];
        w.s = t;
        w.e = t + tq_t'($urandom_range(len_hi, len_lo));
        w.tol = TOL;
        w.grant = $urandom_range(1000, 0);
        w.plan = SEG_NONE;
        group.push_back(w);
        t = w.e + tq_t'($urandom_range(gap_hi, gap_lo));
      end
      group.shuffle();
      for (int i = 0; i < size; i++) begin
        if (i < present) begin
          kd_bmon_segment seg = new;
          tq_t bs = group[i].s + tq_t'($urandom_range(2 * TOL, 0) - TOL);
          group[i].plan = SEG_ONTIME;
          seg.owner = group[i];
          seg.record = segment(group[i].link, bs, bs + (group[i].e - group[i].s), 0, `KD_BS_OK);
          segs.push_back(seg);
          close_present++;
        end else close_missing++;
        planned[group[i].plan]++;
      end
      segs.sort() with (item.record[`KD_B_START]);
      foreach (segs[i]) begin
        segs[i].due = t + tq_t'(TOL + len_hi + 2);
        due.push_back(segs[i]);
      end
      group.sort() with (item.s);
      foreach (group[i]) placed.push_back(group[i]);
      t = t + tq_t'(3 * TOL + $urandom_range(20, 1));
    end
  endfunction

  // Builds n groups of short windows placed as the timeline places them when RX_TOLERANCE
  // changes under it: window i of a group carries tols[i], and every window starts after
  // the latest E + T of the windows eight or more places before it plus its own T. The
  // windows of a group belong to distinct ONUs of links 128 to 191, and every window but
  // one missing per group gets a segment on time at S - T, S + T or in between.
  tq_t spaced_reach[$];  // latest E + T up to each window built, newest last

  function automatic void build_spaced(int n, tq_t from, int tols[$]);
    tq_t t = from;
    for (int g = 0; g < n; g++) begin
      kd_bmon_window group[$];
      kd_bmon_segment segs[$];
      int used_onu[int];
      int missing = $urandom_range(tols.size() - 1, 0);
      tq_t last_due = t;
      foreach (tols[i]) begin
        kd_bmon_window w = new;
        tq_t reach;
        do w.link = $urandom_range(191, 128);
        while (used_onu.exists(w.link >> 1));
        used_onu[w.link>>1] = 1;
        w.kind = `KD_GT_GATE;
        w.onu = w.link >> 1;
        w.tol = tols[i];
        serial[w.link]++;
        w.serial = serial[w.link];
        if (spaced_reach.size() >= 8 &&
            $signed(spaced_reach[spaced_reach.size()-8] + tq_t'(w.tol) + 1 - t) > 0)
          t = spaced_reach[spaced_reach.size()-8] + tq_t'(w.tol) + 1;
        w.s = t;
        w.e = t + tq_t'($urandom_range(6, 2));
        w.grant = $urandom_range(1000, 0);
        reach = w.e + tq_t'(w.tol);
        if (spaced_reach.size() > 0 && $signed(spaced_reach[$] - reach) > 0) reach = spaced_reach[$];
        spaced_reach.push_back(reach);
        if (spaced_reach.size() > 8) void'(spaced_reach.pop_front());
        if (i == missing) begin
          w.plan = SEG_NONE;
          close_missing++;
        end else begin
          kd_bmon_segment seg = new;
          int roll = $urandom_range(2, 0);
          tq_t bs = roll == 0 ? w.s - tq_t'(w.tol) : roll == 1 ? w.s + tq_t'(w.tol) :
              w.s + tq_t'($urandom_range(2 * w.tol, 0) - w.tol);
          w.plan = SEG_ONTIME;
          seg.owner = w;
          seg.record = segment(w.link, bs, bs + (w.e - w.s), 0, `KD_BS_OK);
          segs.push_back(seg);
          close_present++;
        end
        planned[w.plan]++;
        group.push_back(w);
        if ($signed(w.e + tq_t'(w.tol) - last_due) > 0) last_due = w.e + tq_t'(w.tol);
        t = w.e + tq_t'($urandom_range(2, 0));
      end
      segs.sort() with (item.record[`KD_B_START]);
      foreach (segs[i]) begin
        segs[i].due = last_due + 8;
        due.push_back(segs[i]);
      end
      foreach (group[i]) placed.push_back(group[i]);
      t = last_due + tq_t'($urandom_range(200, 100));
    end
  endfunction

  // One discovery window of 100 TQ at t, and one segment from link that starts offset TQ from
  // its S and lasts length TQ. With sibling set, a GATE window of link 1 (ONU 0) that gets no
  // segment ends 10 TQ before S.
  function automatic void discovery_case(tq_t t, int link, int offset, int length,
                                         bit [1:0] status, bit sibling);
    kd_bmon_window d = new;
    kd_bmon_segment g = new;
    tq_t bs = t + tq_t'(offset);
    if (sibling) begin
      kd_bmon_window w = new;
      w.kind = `KD_GT_GATE;
      w.link = 1;
      w.onu = 0;
      serial[1]++;
      w.serial = serial[1];
      w.s = t - 40;
      w.e = t - 10;
      w.tol = TOL;
      w.grant = 100;
      w.plan = SEG_NONE;
      placed.push_back(w);
    end

    d.kind = `KD_GT_DISC;
    d.link = 0;
    d.onu = 0;
    d.serial = 0;
    d.s = t;
    d.e = t + 100;
    d.tol = TOL;
    d.grant = 0;
    d.plan = SEG_NONE;
    placed.push_back(d);

    g.owner = d;
    g.record = segment(link, bs, bs + tq_t'(length), 0, status);
    g.due = bs + tq_t'(length) + 2;
    due.push_back(g);
  endfunction

  function automatic int tally(int counts[int], int key);
    return counts.exists(key) ? counts[key] : 0;
  endfunction

  int cancel_pct = 0;
  int tick_div = 1;  // clocks per TQ
  int reclaim_pct = 0;
  bit reclaim_next = 0;
  bit can_reclaim = 0;
  kd_bmon_window last_of[int];  // window pushed last for each link  // the timeline keeps the state before its last window only

  // One clock of stimulus, at the falling edge.
  task automatic drive_step();
    cx_valid <= 0;
    rc_valid <= 0;
    if (cycle % tick_div == 0) now <= now + 1;
    model.retire(now);

    if (pw_fired) pw_valid <= 0;
    if (reclaim_next) begin
      // the timeline reclaims the window it placed last, one clock after the cancel
      kd_bmon_window w = model.list[$];
      rc_valid <= 1;
      rc_data <= '0;
      rc_data[`KD_CX_TYPE] <= w.kind;
      rc_data[`KD_CX_LINK] <= 8'(w.link);
      rc_data[`KD_CX_SERIAL] <= w.serial;
      void'(model.list.pop_back());
      for (int i = due.size() - 1; i >= 0; i--) if (due[i].owner == w) due.delete(i);
      reclaim_next = 0;
      n_reclaim++;
    end else if (hold_stim) begin
    end else if ((!pw_valid || pw_fired) && next_push < placed.size() &&
        $signed(placed[next_push].s - now) < lead) begin
      kd_bmon_window w = placed[next_push];
      if (can_reclaim && model.list.size() > 0 && $urandom_range(99, 0) < reclaim_pct &&
          $signed(model.list[$].s - now) > 200 && (!pw_valid || pw_fired)) begin
        // the GATE queue cancels the last window and the timeline reclaims it
        kd_bmon_window last = model.list[$];
        cx_valid <= 1;
        cx_data <= '0;
        cx_data[`KD_CX_TYPE] <= last.kind;
        cx_data[`KD_CX_LINK] <= 8'(last.link);
        cx_data[`KD_CX_SERIAL] <= last.serial;
        reclaim_next = 1;
        can_reclaim = 0;
      end else begin
        pw_valid <= 1;
        pw_data <= '0;
        pw_data[`KD_PW_TYPE] <= w.kind;
        pw_data[`KD_PW_LINK] <= 8'(w.link);
        pw_data[`KD_PW_ONU] <= 7'(w.onu);
        pw_data[`KD_PW_SERIAL] <= w.serial;
        pw_data[`KD_PW_START] <= w.s;
        pw_data[`KD_PW_END] <= w.e;
        pw_data[`KD_PW_GRANT] <= 24'(w.grant);
        pw_data[`KD_PW_MORE] <= w.more;
        pw_data[`KD_PW_TOL] <= 16'(w.tol);
        // The active value follows the window placed last, as after a commit. The monitor
        // must judge each window with the value it carries.
        gp[32*`KD_GP_RX_TOL+:32] <= w.tol;
        model.placed(w);
        next_push++;
        can_reclaim = 1;
        last_of[w.link] = w;
        if (!close_built) plan_segments(w);
      end
    end else if (model.list.size() > 2 && $urandom_range(99, 0) < cancel_pct) begin
      // The GATE queue cancels a window that has not started yet, which is always the last
      // window of its link, and its ONU then sends nothing.
      int i = $urandom_range(model.list.size() - 2, 0);
      kd_bmon_window w = model.list[i];
      if (!w.cancelled && !w.matched && $signed(w.s - now) > 100 && last_of[w.link] == w) begin
        w.cancelled = 1;
        for (int j = due.size() - 1; j >= 0; j--) if (due[j].owner == w) due.delete(j);
        cx_valid <= 1;
        cx_data <= '0;
        cx_data[`KD_CX_TYPE] <= w.kind;
        cx_data[`KD_CX_LINK] <= 8'(w.link);
        cx_data[`KD_CX_SERIAL] <= w.serial;
        n_cancel++;
      end
    end

    if (burst_fired) s_burst_tvalid <= 0;
    if (!hold_stim && (!s_burst_tvalid || burst_fired)) begin
      int ready = 0;
      bit racing = 0;
      foreach (due[i]) if ($signed(now - due[i].due) >= 0) ready++;
      if (ready > backlog_max) backlog_max = ready;
      // A segment of a link waits while a window of that link is about to retire or has
      // retired in the model and not yet in the monitor, which retires windows one at a time
      // and after segments already taken. The miss count depends on the order of the two.
      if (due.size() > 0) begin
        int link = due[0].record[`KD_B_LINK];
        racing = model.list.size() > 0 && model.list[0].link == link &&
            $signed(now - model.list[0].e) >= TMO - 3;
        foreach (model.owed[i]) if (model.owed[i] == link) racing = 1;
      end
      if (due.size() > 0 && $signed(now - due[0].due) >= 0 && !racing) begin
        kd_bmon_segment g = due.pop_front();
        s_burst_tvalid <= 1;
        s_burst_tdata  <= g.record;
        model.judge(g.record);
      end
    end
  endtask

  initial
    forever begin
      @(negedge clk);
      if (rst_n) drive_step();
    end

  // Stops the stimulus once the bus is quiet and pulses tl_restart for two clocks, as the
  // timeline does for a load. Segments of the forgotten windows are still sent afterwards.
  task automatic time_load();
    hold_stim = 1;
    do @(negedge clk); while (s_burst_tvalid || pw_valid || reclaim_next || dut.state_reg != 0);
    tl_restart <= 1;
    model.time_load();
    can_reclaim = 0;
    repeat (2) @(negedge clk);
    tl_restart <= 0;
    hold_stim = 0;
  endtask

  task automatic run_phase(string name, int n, int link_lo, int link_hi, int len_lo, int len_hi,
                           int mix, int load_after = -1);
    longint start = cycle;
    int taken_before = accepted;
    int first_push = next_push;
    bit loaded = 0;
    if (n > 0) build(n, now + 500, link_lo, link_hi, len_lo, len_hi, mix);
    while (next_push < placed.size() || due.size() > 0 || s_burst_tvalid || model.list.size() > 0)
    begin
      if (!loaded && load_after >= 0 && next_push - first_push >= load_after) begin
        time_load();
        loaded = 1;
      end
      @(posedge clk);
      if (cycle - start > WATCHDOG) begin
        fail($sformatf("watchdog in phase %s", name));
        return;
      end
    end
    repeat (20) @(posedge clk);
    $display("phase %s done after %0d clocks, %0d segments, largest backlog %0d", name,
             cycle - start, accepted - taken_before, backlog_max);
  endtask

  // Counts of one group of windows against the bursts the stimulus planned
  task automatic check_group(string name, string where, int ok_before, int miss_before,
                             int rogue_before, int late_before, int present_before,
                             int missing_before, int blocks_before);
    if (seen[`KD_C_BURST_OK] - ok_before != close_present - present_before)
      fail($sformatf("%s: %0d BURST_OK for %0d present bursts", name,
                     seen[`KD_C_BURST_OK] - ok_before, close_present - present_before));
    if (seen[`KD_C_BURST_MISS] - miss_before != close_missing - missing_before)
      fail($sformatf("%s: %0d BURST_MISS for %0d missing bursts", name,
                     seen[`KD_C_BURST_MISS] - miss_before, close_missing - missing_before));
    if (seen[`KD_C_ROGUE] != rogue_before || blocks != blocks_before)
      fail($sformatf("%s: rogue alarm %s", name, where));
    if (seen[`KD_C_BURST_LATE] + seen[`KD_C_BURST_EARLY] != late_before)
      fail($sformatf("%s: early or late burst %s", name, where));
  endtask

  // One phase of close windows, checked against the model and against the counts the
  // stimulus planned.
  task automatic close_case(string name, int n, int size_lo, int size_hi, int len_lo,
                            int len_hi, int gap_lo, int gap_hi, int present_max,
                            bit distinct_onus, bit need_beyond);
    int ok_before = seen[`KD_C_BURST_OK];
    int miss_before = seen[`KD_C_BURST_MISS];
    int rogue_before = seen[`KD_C_ROGUE];
    int late_before = seen[`KD_C_BURST_LATE] + seen[`KD_C_BURST_EARLY];
    int present_before = close_present;
    int missing_before = close_missing;
    int beyond_before = beyond_two;
    int blocks_before = blocks;
    close_built = 1;
    build_close(n, now + 500, 96, 127, size_lo, size_hi, len_lo, len_hi, gap_lo, gap_hi,
                present_max, distinct_onus);
    run_phase(name, 0, 0, 0, 0, 0, 0);
    close_built = 0;
    compare(name);
    check_group(name, "among close windows", ok_before, miss_before, rogue_before, late_before,
                present_before, missing_before, blocks_before);
    if (need_beyond && beyond_two == beyond_before)
      fail($sformatf("%s: no burst matched past the first two windows", name));
    $display("%s: %0d present, %0d missing, %0d matched past the first two", name,
             close_present - present_before, close_missing - missing_before,
             beyond_two - beyond_before);
  endtask

  // Groups of windows spaced and judged with two tolerances, checked against the model and
  // against the counts the stimulus planned: every present burst on time, one miss per
  // group, and no rogue alarm.
  task automatic tolerance_case(string name, int n, int tols[$]);
    int ok_before = seen[`KD_C_BURST_OK];
    int miss_before = seen[`KD_C_BURST_MISS];
    int rogue_before = seen[`KD_C_ROGUE];
    int late_before = seen[`KD_C_BURST_LATE] + seen[`KD_C_BURST_EARLY];
    int present_before = close_present;
    int missing_before = close_missing;
    int blocks_before = blocks;
    close_built = 1;
    spaced_reach.delete();
    build_spaced(n, now + 500, tols);
    run_phase(name, 0, 0, 0, 0, 0, 0);
    close_built = 0;
    compare(name);
    check_group(name, "under a changed tolerance", ok_before, miss_before, rogue_before, late_before,
                present_before, missing_before, blocks_before);
    $display("%s: %0d present, %0d missing", name, close_present - present_before,
             close_missing - missing_before);
  endtask

  task automatic compare(string name);
    int checked[] = '{`KD_C_BURST_OK, `KD_C_BURST_EARLY, `KD_C_BURST_LATE, `KD_C_BURST_MISS,
                   `KD_C_ROGUE, `KD_C_MISS_QUAR, `KD_C_DISC_COLL, `KD_C_BURST_DROP};
    foreach (checked[i])
      if (seen[checked[i]] != model.count[checked[i]])
        fail($sformatf("%s: counter %0d counted %0d, model %0d", name, checked[i], seen[checked[i]],
                       model.count[checked[i]]));
    foreach (model.retires[k])
      if (!seen_retires.exists(k) || seen_retires[k] != model.retires[k])
        fail($sformatf("%s: RETIRE re-poll %s missing", name, k));
    if (seen_retires.size() != model.retires.size())
      fail($sformatf("%s: %0d RETIRE re-polls, model %0d", name, seen_retires.size(),
                     model.retires.size()));
    foreach (model.events[k])
      if (!seen_events.exists(k) || seen_events[k] != model.events[k])
        fail($sformatf("%s: event 0x%08x seen %0d times, model %0d", name, k,
                       seen_events.exists(k) ? seen_events[k] : 0, model.events[k]));
    if (seen_events.size() != model.events.size())
      fail($sformatf("%s: %0d event kinds, model %0d", name, seen_events.size(),
                     model.events.size()));
    if (seen_blocked.size() != model.blocked.size())
      fail($sformatf("%s: %0d ONUs blocked, model %0d", name, seen_blocked.size(),
                     model.blocked.size()));
    if (seen_use_records != model.use_records)
      fail($sformatf("%s: %0d window-use records, model %0d", name, seen_use_records,
                     model.use_records));
    foreach (model.used_of[l])
      if (!seen_used.exists(l) || seen_used[l] != model.used_of[l] ||
          seen_wasted[l] != model.wasted_of[l])
        fail($sformatf("%s: link %0d used %0d wasted %0d, model %0d and %0d", name, l,
                       seen_used.exists(l) ? seen_used[l] : 0,
                       seen_wasted.exists(l) ? seen_wasted[l] : 0, model.used_of[l],
                       model.wasted_of[l]));
    for (int l = 0; l < NLINK; l++) begin
      int expect_miss = model.miss.exists(l) && !model.quarantined.exists(l) ? model.miss[l] : 0;
      if (int'(dut.miss_count_reg[l*8+:8]) != expect_miss)
        fail($sformatf("%s: link %0d miss count %0d, model %0d", name, l,
                       dut.miss_count_reg[l*8+:8], expect_miss));
    end
    if (seen_used.size() != model.used_of.size())
      fail($sformatf("%s: window use for %0d links, model %0d", name, seen_used.size(),
                     model.used_of.size()));
  endtask

  initial begin
    string only;
    if (!$value$plusargs("test=%s", only)) only = "";
    for (int l = 0; l < NLINK; l++) state[l] = `KD_ST_ACTIVE;
    gp[32*`KD_GP_RX_TOL+:32] = TOL;
    gp[32*`KD_GP_MISS_TMO+:32] = TMO;
    gp[32*`KD_GP_MISS_LIMIT+:32] = LIMIT;
    model.timeout = TMO;
    model.limit = LIMIT;
    repeat (4) @(negedge clk);
    rst_n <= 1;
    repeat (2) @(negedge clk);

    // One on-time segment per window, windows of 12 TQ, so one segment every 12 clocks.
    if (only == "" || only == "rate") begin
      run_phase("rate", 1500, 0, 255, 9, 10, 0);
      if (backlog_max > 2) fail($sformatf("segments backed up to %0d at one per 12 clocks", backlog_max));
      backlog_max = 0;
      compare("rate");
    end

    // Every outcome of the table, with cancellations and reclaims of the tail.
    if (only == "" || only == "mixed") begin
      cancel_pct  = 1;
      reclaim_pct = 5;
      more_pct    = 15;
      run_phase("mixed", 1500, 0, 63, 20, 60, 1);
      cancel_pct  = 0;
      reclaim_pct = 0;
      more_pct    = 0;
      compare("mixed");
    end

    // Bundles of two 3 TQ windows with a 3 TQ guard, shorter than the tolerance, as a silent
    // ONU with two links gets them. Every segment is on time and none is rogue.
    if (only == "" || only == "short") begin
      int rogue_before;
      rogue_before = model.count[`KD_C_ROGUE];
      tick_div = 4;
      run_phase("short", 600, 0, 255, 3, 3, 3);
      tick_div = 1;
      compare("short");
      if (model.count[`KD_C_ROGUE] != rogue_before) fail("rogue alarm among short bundles");
    end

    // A time load in the middle of a run. The segments of the forgotten windows start before
    // the first window placed after the load and are ignored, not judged rogue.
    if (only == "" || only == "load") begin
      int stale_before;
      stale_before = model.stale_ignored;
      run_phase("load", 400, 128, 191, 20, 40, 1, 200);
      compare("load");
      if (model.stale_ignored == stale_before) fail("no segment ignored after the time load");
      $display("segments ignored after the load %0d", model.stale_ignored - stale_before);
    end

    // Every window's own link sends with status collision or errored, on time, early or late.
    // Each segment matches its window, so every window counts exactly one of BURST_OK,
    // BURST_EARLY and BURST_LATE, and none is missed or rogue.
    if (only == "" || only == "damaged") begin
      int judged_before;
      int ok_before;
      int off_before;
      int miss_before;
      int rogue_before;
      judged_before = seen[`KD_C_BURST_OK] + seen[`KD_C_BURST_EARLY] + seen[`KD_C_BURST_LATE];
      ok_before = seen[`KD_C_BURST_OK];
      off_before = seen[`KD_C_BURST_EARLY] + seen[`KD_C_BURST_LATE];
      miss_before = seen[`KD_C_BURST_MISS];
      rogue_before = seen[`KD_C_ROGUE];
      run_phase("damaged", 300, 192, 255, 20, 60, 4);
      compare("damaged");
      if (seen[`KD_C_BURST_OK] + seen[`KD_C_BURST_EARLY] + seen[`KD_C_BURST_LATE] - judged_before != 300)
        fail($sformatf("damaged: %0d segments judged by time for 300 windows",
                       seen[`KD_C_BURST_OK] + seen[`KD_C_BURST_EARLY] + seen[`KD_C_BURST_LATE] -
                       judged_before));
      if (seen[`KD_C_BURST_OK] == ok_before) fail("damaged: no segment on time");
      if (seen[`KD_C_BURST_EARLY] + seen[`KD_C_BURST_LATE] == off_before)
        fail("damaged: no segment early or late");
      if (seen[`KD_C_BURST_MISS] != miss_before) fail("damaged: window missed");
      if (seen[`KD_C_ROGUE] != rogue_before) fail("damaged: rogue alarm");
    end

    // Segments of ONU 0 around discovery windows, which carry ONU 0 but name no ONU. A good
    // segment that starts before S and runs into the window is a rogue, unless it also lies
    // in a window of ONU 0's other link.
    if (only == "" || only == "discovery") begin
      int rogue_before;
      int coll_before;
      int miss_before;
      int ok_before;
      int late_before;
      int blocks_before;
      int onu0_before;
      int onu5_before;
      int event0_before;
      int event5_before;
      int event0;
      int event5;
      tq_t t;
      event0 = {`KD_EVC_ROGUE, 20'd0, 8'd0};
      event5 = {`KD_EVC_ROGUE, 20'd0, 8'd5};
      rogue_before = seen[`KD_C_ROGUE];
      coll_before = seen[`KD_C_DISC_COLL];
      miss_before = seen[`KD_C_BURST_MISS];
      ok_before = seen[`KD_C_BURST_OK];
      late_before = seen[`KD_C_BURST_EARLY] + seen[`KD_C_BURST_LATE];
      blocks_before = blocks;
      onu0_before = tally(blocks_of, 0);
      onu5_before = tally(blocks_of, 5);
      event0_before = tally(seen_events, event0);
      event5_before = tally(seen_events, event5);

      close_built = 1;
      t = now + 500;
      discovery_case(t, 0, -5, 40, `KD_BS_OK, 0);  // rogue, ONU 0
      discovery_case(t + 400, 1, -20, 30, `KD_BS_OK, 0);  // rogue, ONU 0
      discovery_case(t + 800, 0, 10, 40, `KD_BS_OK, 0);  // in the window
      discovery_case(t + 1200, 1, 3, 40, `KD_BS_COLLISION, 0);  // DISC_COLL
      discovery_case(t + 1600, 0, -5, 40, `KD_BS_ERROR, 0);  // not good
      discovery_case(t + 2000, 0, -20, 30, `KD_BS_OK, 1);  // in link 1's window
      discovery_case(t + 2400, 10, -5, 40, `KD_BS_OK, 0);  // rogue, ONU 5
      run_phase("discovery", 0, 0, 0, 0, 0, 0);
      close_built = 0;
      compare("discovery");

      if (seen[`KD_C_ROGUE] - rogue_before != 3)
        fail($sformatf("discovery: %0d rogue alarms, 3 expected", seen[`KD_C_ROGUE] - rogue_before));
      if (tally(seen_events, event0) - event0_before != 2 ||
          tally(seen_events, event5) - event5_before != 1)
        fail("discovery: ROGUE events are not two for ONU 0 and one for ONU 5");
      if (blocks - blocks_before != 3 || tally(blocks_of, 0) - onu0_before != 2 ||
          tally(blocks_of, 5) - onu5_before != 1)
        fail("discovery: blocks are not two of ONU 0 and one of ONU 5");
      if (seen[`KD_C_DISC_COLL] - coll_before != 1)
        fail($sformatf("discovery: %0d DISC_COLL, 1 expected", seen[`KD_C_DISC_COLL] - coll_before));
      if (seen[`KD_C_BURST_MISS] - miss_before != 1) fail("discovery: link 1's window not missed once");
      if (seen[`KD_C_BURST_OK] != ok_before ||
          seen[`KD_C_BURST_EARLY] + seen[`KD_C_BURST_LATE] != late_before)
        fail("discovery: a segment matched a discovery window");
    end

    // Link 64 misses every window and is quarantined once.
    if (only == "" || only == "quarantine") begin
      run_phase("quarantine", 200, 64, 71, 20, 40, 2);
      compare("quarantine");
      if (model.count[`KD_C_MISS_QUAR] == 0) fail("no quarantine after misses");
    end

    // Two ONUs with windows 0 to RX_TOLERANCE apart, one burst missing and the other on time
    // by up to the tolerance. The present burst counts BURST_OK, the missing window one miss,
    // and nothing is rogue.
    if (only == "" || only == "close") begin
      gp[32*`KD_GP_MISS_LIMIT+:32] = 255;
      model.limit = 255;
      close_case("close", 400, 2, 2, 4, 20, 0, TOL, 1, 1, 0);
      close_case("close_long", 200, 2, 2, 30, 60, 0, TOL, 1, 1, 0);
      close_case("crowd", 300, 3, 8, 2, 4, 0, 2, 2, 1, 1);
      close_case("crowd_links", 300, 2, 6, 2, 6, 0, 4, 1, 0, 0);
      gp[32*`KD_GP_MISS_LIMIT+:32] = LIMIT;
      model.limit = LIMIT;
    end

    // A commit raises or lowers RX_TOLERANCE between the windows of a group, so windows
    // placed under both values lie in the list next to each other's ONUs. The last pattern
    // lowers the value to 0 and raises it again, so the later windows are spaced from a
    // reach carried over the windows of the lower value.
    if (only == "" || only == "tolerance_change") begin
      gp[32*`KD_GP_MISS_LIMIT+:32] = 255;
      model.limit = 255;
      tolerance_case("tolerance_raise", 150, '{8, 8, 8, 8, 8, 8, 8, 8, 40, 40, 40, 40, 40, 40, 40, 40});
      tolerance_case("tolerance_lower", 150, '{40, 40, 40, 40, 40, 40, 40, 40, 8, 8, 8, 8, 8, 8, 8, 8});
      tolerance_case("tolerance_lower_raise", 150,
                     '{40, 0, 0, 0, 0, 0, 0, 0, 0, 40, 40, 40, 40, 40, 40, 40});
      gp[32*`KD_GP_MISS_LIMIT+:32] = LIMIT;
      gp[32*`KD_GP_RX_TOL+:32] = TOL;
      model.limit = LIMIT;
    end

    // MISS_LIMIT at 255: link 80 misses 300 windows in a row, its count stays at 255 and it is
    // never quarantined, and one on-time burst then clears the count.
    if (only == "" || only == "saturate") begin
      int quar_before;
      quar_before = seen[`KD_C_MISS_QUAR];
      gp[32*`KD_GP_MISS_LIMIT+:32] = 255;
      model.limit = 255;
      repeat (4) @(posedge clk);
      run_phase("saturate", 600, 80, 81, 20, 40, 2);
      compare("saturate");
      if (dut.miss_count_reg[80*8+:8] != 8'hff || model.miss[80] != 255)
        fail($sformatf("miss count of link 80 is %0d after 300 misses, model %0d",
                       dut.miss_count_reg[80*8+:8], model.miss[80]));
      if (seen[`KD_C_MISS_QUAR] != quar_before || state[80] != `KD_ST_ACTIVE)
        fail("link quarantined with MISS_LIMIT at 255");
      run_phase("saturate_clear", 4, 80, 81, 20, 40, 0);
      compare("saturate_clear");
      if (dut.miss_count_reg[80*8+:8] != 8'd0) fail("on-time burst left the miss count set");
      gp[32*`KD_GP_MISS_LIMIT+:32] = LIMIT;
      model.limit = LIMIT;
      repeat (4) @(posedge clk);
    end

    // Windows placed up to 60000 TQ ahead fill the 512-entry list, the placement waits, and
    // every window is taken, judged and retired once as the list drains.
    if (only == "" || only == "full") begin
      int pushes_before;
      int windows_before;
      pushes_before = pushes;
      windows_before = placed.size();
      full_waits = 0;
      list_max = 0;
      lead = 60000;
      run_phase("full", 2000, 0, 255, 20, 40, 1);
      lead = 3000;
      compare("full");
      if (list_max != `KD_BMON_DEPTH) fail($sformatf("list held at most %0d windows", list_max));
      if (full_waits == 0) fail("no window waited at a full list");
      if (pushes - pushes_before != placed.size() - windows_before)
        fail($sformatf("%0d windows taken, %0d placed", pushes - pushes_before,
                       placed.size() - windows_before));
      $display("full list: %0d clocks waiting", full_waits);
    end

    $display("plans: ontime %0d early %0d late %0d none %0d rogue %0d unknown %0d sibling %0d collision %0d damaged %0d",
             planned[SEG_ONTIME], planned[SEG_EARLY], planned[SEG_LATE], planned[SEG_NONE],
             planned[SEG_ROGUE], planned[SEG_UNKNOWN], planned[SEG_SIBLING], planned[SEG_COLLISION],
             planned[SEG_DAMAGED]);
    $display("cancels %0d reclaims %0d ok %0d early %0d late %0d miss %0d rogue %0d quarantines %0d",
             n_cancel, n_reclaim, seen[`KD_C_BURST_OK], seen[`KD_C_BURST_EARLY],
             seen[`KD_C_BURST_LATE], seen[`KD_C_BURST_MISS], seen[`KD_C_ROGUE],
             seen[`KD_C_MISS_QUAR]);
    $display("window-use records %0d", seen_use_records);
    if (only == "") begin
      if (n_cancel == 0) fail("no cancellation");
      if (seen_use_records == 0) fail("no window-use record");
      if (n_reclaim == 0) fail("no reclaim");
      if (seen[`KD_C_BURST_EARLY] == 0 || seen[`KD_C_BURST_LATE] == 0) fail("no early or late segment");
      if (seen[`KD_C_ROGUE] == 0) fail("no rogue segment");
    end

    finish_unit("kd_bmon_unit");
  end

  initial begin
    #(64'd10 * WATCHDOG * 10);
    $display("TEST FAILED kd_bmon_unit: watchdog");
    $fatal(1);
  end

endmodule
