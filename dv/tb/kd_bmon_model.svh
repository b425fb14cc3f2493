// One expected window as the burst monitor keeps it
class kd_expected;
  int        kind;
  int        link;
  int        onu;
  int        serial;
  bit        bundle;
  bit [31:0] s;
  bit [31:0] e;
  int unsigned quanta;
  bit        matched;
endclass

// BURST MONITOR MODEL
// Judges every s_burst segment against the windows seen on m_gate, retires
// them at E + MISS_TIMEOUT and drives the link state of the reference model.
// A window cancelled in the GATE queue never shows on m_gate and is left
// out, which differs from the block only when windows lie closer together
// than RX_TOLERANCE.
class kd_bmon_model;
  kd_ref_model     model;
  kd_expected      list[$];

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
  int              last_rogue_onu = -1;
  bit [31:0]       last_segment_now;
  bit              collision_since_request;
  int unsigned     disc_delays;
  int unsigned     retire_log[$];        // links given a RETIRE re-poll, in order
  bit [31:0]       retire_now[$];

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
  function void add(kd_window w);
    kd_expected x = new();
    int i = list.size();
    x.kind = w.kind;
    x.link = w.link;
    x.onu = w.onu;
    x.serial = w.serial;
    x.bundle = w.bundle;
    x.s = w.s;
    x.e = w.e;
    x.quanta = w.quanta;
    while (i > 0 && tdiff(list[i-1].s, x.s) > 0) i--;
    list.insert(i, x);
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
    retire_log.push_back(x.link);
    retire_now.push_back(now);
    model.retire(x.link, x.serial, now);
  endfunction

  // SEGMENTS
  function void segment(bit [127:0] record, bit [31:0] now);
    bit [31:0] bs = record[`KD_B_START];
    bit [31:0] be = record[`KD_B_END];
    int link = record[`KD_B_LINK];
    bit unknown = record[`KD_B_UNKNOWN] || link >= `KD_NLINK;
    bit good = record[`KD_B_STATUS] == `KD_BS_OK;
    int tolerance = model.gp(`KD_GP_RX_TOL);
    int first = -1;
    int pair[$];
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
      if (tdiff(list[i].e + tolerance, bs) >= 0 && !(list[i].matched && tdiff(list[i].e, bs) <= 0)) begin
        first = i;
        break;
      end
    if (first >= 0) begin
      pair.push_back(first);
      if (first + 1 < list.size()) pair.push_back(first + 1);
    end

    // discovery window
    foreach (pair[k]) begin
      kd_expected x = list[pair[k]];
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

    // own window
    if (!unknown)
      foreach (pair[k]) begin
        kd_expected x = list[pair[k]];
        if (x.kind == `KD_GT_DISC || x.link != link || x.matched) continue;
        x.matched = 1;
        if (x.kind == `KD_GT_GATE) model.stat.match(link, record[`KD_B_USED], x.quanta, now);
        if (tdiff(bs, x.s - tolerance) < 0) begin
          early++;
          model.bump(`KD_C_BURST_EARLY);
          model.add_miss(link, now);
        end else if (tdiff(bs, (x.kind == `KD_GT_RANGE ? x.e : x.s) + tolerance) > 0) begin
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

    // rogue: no own window among the two and no overlap with its own ONU
    onu = model.link_active[link].onu;
    foreach (pair[k]) begin
      kd_expected x = list[pair[k]];
      if (x.link == link && x.matched) continue;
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
