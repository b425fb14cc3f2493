// One expected window as the burst monitor keeps it
class kd_expected;
  int        kind;
  int        link;
  int        onu;
  int        serial;
  bit        bundle;
  bit [31:0] s;
  bit [31:0] e;
  int        tol;      // RX_TOLERANCE of its placement
  int unsigned quanta;
  bit        matched;
  bit        silent;   // a part of a split window other than the last
endclass

// BURST MONITOR MODEL
// Judges every s_burst segment against the windows seen on m_gate, retires
// them at E + MISS_TIMEOUT and drives the link state of the reference model.
// A window cancelled in the GATE queue never shows on m_gate and is left
// out, which differs from the block only when windows lie closer together
// than RX_TOLERANCE. Each window is judged with the RX_TOLERANCE of its own
// placement. When a commit around the placement leaves two values, the one
// active when the window is seen is taken and the window is counted unsure.
class kd_bmon_model;
  kd_ref_model     model;
  kd_expected      list[$];
`ifdef KD_BMON_JUDGE
  int unsigned     judge_depth = `KD_BMON_JUDGE;
`else
  int unsigned     judge_depth = 8;      // KD_BMON_JUDGE, for an RTL that does not define it yet
`endif

  // OUTCOMES SEEN
  int unsigned     segments;
  int unsigned     dropped;
  int unsigned     on_time;
  int unsigned     early;
  int unsigned     late;
  int unsigned     retired;
  int unsigned     missed;
  int unsigned     rogues;
  int unsigned     disc_segments;
  int unsigned     collisions;
  int unsigned     tolerance_unsure;  // windows placed while two values of RX_TOLERANCE could apply
  int              last_rogue_onu = -1;
  bit [31:0]       last_segment_now;
  bit              collision_since_request;
  int unsigned     disc_delays;
  int unsigned     retire_log[$];        // links given a RETIRE re-poll, in order
  bit [31:0]       retire_now[$];
  int unsigned     list_max;             // most windows held at once
  int unsigned     full_waits;           // windows presented while the list was nearly full
  int unsigned     outside_pair;         // on-time segments whose window lies past the first two judged

  function new(kd_ref_model model);
    this.model = model;
  endfunction

  function void reset();
    list.delete();
    collision_since_request = 0;
  endfunction

  function void time_load();
    list.delete();
  endfunction

  // WINDOWS
  // A window presented now was placed no later, when every window still
  // held now was held already, so the list must have had room for it.
  function void add(kd_window w);
    kd_expected x = new();
    int i = list.size();
    int held = 0;
    int unsigned tolerance_low;
    int unsigned tolerance_high;
    bit [31:0] timeout = model.gp(`KD_GP_MISS_TMO);
    foreach (list[k]) if (tdiff(model.last_now, list[k].e + timeout) <= -2) held++;
    if (held >= `KD_BMON_DEPTH)
      tb_error($sformatf("window of link %0d at %0d placed while %0d windows were held", w.link, w.s, held));
    if (held >= `KD_BMON_DEPTH - 4) full_waits++;
    x.kind = w.kind;
    x.link = w.link;
    x.onu = w.onu;
    x.serial = w.serial;
    x.bundle = w.bundle;
    x.s = w.s;
    x.e = w.e;
    model.spacing_tolerance(w, tolerance_low, tolerance_high);
    x.tol = tolerance_low == tolerance_high ? int'(tolerance_low) : model.gp(`KD_GP_RX_TOL);
    if (tolerance_low != tolerance_high) tolerance_unsure++;
    x.quanta = w.quanta;
    x.silent = w.more;
    while (i > 0 && tdiff(list[i-1].s, x.s) > 0) i--;
    list.insert(i, x);
    if (list.size() > list_max) list_max = list.size();
    if (w.kind == `KD_GT_DISC) collision_since_request = 0;
  endfunction

  function bit [31:0] latest_end();
    bit [31:0] latest = 0;
    foreach (list[i]) latest = (i == 0) ? list[i].e : tmax(latest, list[i].e);
    return latest;
  endfunction

  // RETIREMENT
  function void advance(bit [31:0] now);
    bit [31:0] timeout = model.gp(`KD_GP_MISS_TMO);
    while (list.size() > 0 && tdiff(now, list[0].e + timeout) > 0) retire(list.pop_front(), now);
  endfunction

  function void retire(kd_expected x, bit [31:0] now);
    retired++;
    if (x.kind != `KD_GT_GATE) return;
    if (!x.matched) begin
      missed++;
      model.stat.retire_unmatched(x.link, x.quanta, now);
      model.bump(`KD_C_BURST_MISS);
      model.add_miss(x.link, now);
    end
    if (x.silent) return;
    retire_log.push_back(x.link);
    retire_now.push_back(now);
    model.retire(x.link, x.serial, now);
  endfunction

  // SEGMENTS
  // A segment is judged against the cursor window (the first whose E + T is
  // not before bs), the window after it, and every later window up to
  // KD_BMON_JUDGE from the cursor whose span [S - T, E + T] holds bs, each T
  // the window's own tolerance. Its own windows among them are tried in list
  // order, the first on-time one first.
  function void segment(bit [127:0] record, bit [31:0] now);
    bit [31:0] bs = record[`KD_B_START];
    bit [31:0] be = record[`KD_B_END];
    int link = record[`KD_B_LINK];
    bit unknown = record[`KD_B_UNKNOWN] || link >= `KD_NLINK;
    bit good = record[`KD_B_STATUS] == `KD_BS_OK;
    int first = -1;
    int judged[$];
    int own[$];
    int pick = -1;
    int onu;
    bit own_overlap = 0;
    bit any_overlap = 0;

    last_segment_now = now;
    if (record[`KD_B_TYPE] != `KD_BT_BURST || !model.enable) begin
      dropped++;
      return;
    end
    segments++;
    // matched windows that ended by bs are passed over
    foreach (list[i])
      if (tdiff(list[i].e + list[i].tol, bs) >= 0 && !(list[i].matched && tdiff(list[i].e, bs) <= 0)) begin
        first = i;
        break;
      end
    if (first >= 0)
      for (int i = first; i < list.size() && i < first + int'(judge_depth); i++)
        if (i < first + 2 || (tdiff(bs, list[i].s - list[i].tol) >= 0 && tdiff(bs, list[i].e + list[i].tol) <= 0))
          judged.push_back(i);

    // discovery window
    foreach (judged[k]) begin
      kd_expected x = list[judged[k]];
      if (x.kind == `KD_GT_DISC && tdiff(bs, x.s) >= 0 && tdiff(bs, x.e) < 0) begin
        disc_segments++;
        if (!good) begin
          collisions++;
          model.bump(`KD_C_DISC_COLL);
          if (!collision_since_request) disc_delays++;
          collision_since_request = 1;
        end
        return;
      end
    end

    // own windows, the first on-time one taken first
    if (!unknown)
      foreach (judged[k]) begin
        kd_expected x = list[judged[k]];
        if (x.kind != `KD_GT_DISC && x.link == link && !x.matched) own.push_back(k);
      end
    foreach (own[k]) begin
      kd_expected x = list[judged[own[k]]];
      bit [31:0] latest = (x.kind == `KD_GT_RANGE ? x.e : x.s) + x.tol;
      if (pick < 0 && tdiff(bs, x.s - x.tol) >= 0 && tdiff(bs, latest) <= 0) pick = own[k];
    end
    if (own.size() > 0) begin
      kd_expected x;
      if (pick < 0) pick = own[0];
      else if (pick >= 2) outside_pair++;
      x = list[judged[pick]];
      x.matched = 1;
      if (x.kind == `KD_GT_GATE) model.stat.match(link, record[`KD_B_USED], x.quanta, now);
      if (tdiff(bs, x.s - x.tol) < 0) begin
        early++;
        model.bump(`KD_C_BURST_EARLY);
        model.add_miss(link, now);
      end else if (tdiff(bs, (x.kind == `KD_GT_RANGE ? x.e : x.s) + x.tol) > 0) begin
        late++;
        model.bump(`KD_C_BURST_LATE);
        model.add_miss(link, now);
      end else begin
        on_time++;
        model.bump(`KD_C_BURST_OK);
        model.miss[link] = 0;
      end
      return;
    end

    if (unknown) begin
      rogue(8'hff, now);
      return;
    end
    if (!good) return;

    // rogue: no own window among those judged and no overlap with its own ONU
    // A matched window is no own window but still counts as overlapped, so a
    // second segment inside its link's matched window is ignored.
    onu = model.link_active[link].onu;
    foreach (judged[k]) begin
      kd_expected x = list[judged[k]];
      if (tdiff(bs, x.e) < 0 && tdiff(be, x.s) > 0) begin
        any_overlap = 1;
        if (x.kind != `KD_GT_DISC && x.onu == onu) own_overlap = 1;
      end
    end
    if (!any_overlap || !own_overlap) rogue(onu, now);
  endfunction

  function void rogue(int onu, bit [31:0] now);
    rogues++;
    last_rogue_onu = onu;
    model.bump(`KD_C_ROGUE);
    model.push_event(`KD_EVC_ROGUE, 0, onu);
    if (onu != 8'hff) model.block(onu, now);
  endfunction
endclass
