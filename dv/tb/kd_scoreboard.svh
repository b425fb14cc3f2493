// A window as it was sent, kept for checks across a time load
class kd_sent_window;
  int              kind;
  int              link;
  bit [31:0]       s;
  bit [31:0]       e;
  bit [31:0]       spacing;  // laser-off and guard of its ONU, none for discovery
  longint unsigned clock;    // presentation, of its map header in the framed build
endclass

// SCOREBOARD
// Feeds the reference model from both record streams, compares every m_gate
// record with it and keeps the invariants and the measured figures.
class kd_scoreboard;
  kd_ref_model       model;
  kd_mac             mac;
  kd_onu             onus[`KD_NONU];
  virtual kd_time_if tb;

  kd_window          waiting[$];       // in start order, not yet checked against the timeline
  int unsigned       slack_tq = 64;    // an output stall plus margin, TQ
  int unsigned       reports_seen;
  int unsigned       gates_seen;
  int unsigned       windows_checked;
  int unsigned       followers;
  int unsigned       sei_starts;
  int unsigned       deregisters;
  bit [127:0]        deregister_records[$];
  longint unsigned   deregister_clocks[$];  // presentation of each
  int unsigned       disc_windows;
  bit [31:0]         disc_times[$];    // now at each discovery GATE
  int unsigned       gates_per_link[`KD_NLINK];
  longint unsigned   last_gate_clock[`KD_NLINK];
  longint unsigned   presented_clock;  // set by the sink before each gate() call
  longint unsigned   load_clock;
  bit [31:0]         load_before;      // now in the clock of the last load
  bit [31:0]         load_value;
  bit                load_seen;
  int unsigned       stale_sent;
  int unsigned       wrapped_windows;
  int unsigned       bad_gates;        // GATEs without a matching request
  int unsigned       lead_rtt[`KD_NONU];  // RTT of each ONU's latest leader GATE
  bit [127:0]        early_records[$];    // ranging records ahead of the commit software has not seen land
  bit [31:0]         early_presented[$];
  longint unsigned   early_clock[$];
  kd_bmon_model      bmon;
  int unsigned       disc_requests;    // REGISTER_REQs the ONU models sent
  int unsigned       disc_collisions;  // collision segments the receiver made

  // MAPS
  kd_frame_model     frames;           // framed build only
  bit                map_open;
  kd_frame           map_frame;
  int                map_left;         // entries still to come
  int unsigned       map_windows;
  bit                map_messages;
  bit                map_has_start;
  bit [31:0]         map_last_start;
  bit [31:0]         map_header_now;
  longint unsigned   map_header_clock;
  bit                map_stale;        // header presented before the last time load
  bit                map_presented;    // a record is presented and not yet taken
  bit                map_stale_header;
  bit [31:0]         load_now;
  kd_window          split[int];       // windows continued in the next map, by link
  int unsigned       map_latency_max;  // s_rpt transfer to the header of the map, clocks
  longint unsigned   map_latency_sum;
  int unsigned       entry_latency_max;  // the same to the first entry of the window
  longint unsigned   entry_latency_sum;
  int unsigned       map_latency_count;
  int unsigned       stale_entries;
  bit [31:0]         disc_entry_rtt;   // RTT the discovery entry carries
  bit [127:0]        map_ranging[$];   // ranging entries, taken after the map's REGISTER
  bit [31:0]         map_ranging_presented[$];
  longint unsigned   map_ranging_clock[$];

  // SPACING
  bit [31:0]         spaced_reach[$];  // latest E + T up to each of the last eight windows and parts checked, lowest T
  int unsigned       spacing_checked;

  // SENT WINDOWS
  bit                keep_sent;        // log every window sent, with its presentation clock
  kd_sent_window     sent[$];

  // LATENCY
  bit                keep_rx;          // keep the receive time of every REPORT
  bit [31:0]         rx_times[$];
  int unsigned       latency_max;
  longint unsigned   latency_sum;
  int unsigned       latency_count;
  bit                keep_latency;     // log the transfer clock and latency of every REPORT's GATE
  longint unsigned   latency_from[$];
  int unsigned       latency_log[$];

  // UTILIZATION
  int                util_link = -1;   // link whose windows delimit the cycles
  bit                util_enable;
  bit                util_started;
  bit [31:0]         util_from;
  longint unsigned   util_grant_run;
  longint unsigned   util_used_run;
  longint unsigned   util_own_run;
  longint unsigned   util_grant;
  longint unsigned   util_used;
  longint unsigned   util_own;         // granted to util_link itself
  longint unsigned   util_time;
  int unsigned       util_cycles;
  int unsigned       util_rtt_starts;  // measured windows of util_link set by t + RTT

  // COVERAGE
  int                cov_kind;
  int                cov_grant;
  bit                cov_bundle;
  bit                cov_sei;
  covergroup cg_window;
    kind: coverpoint cov_kind {
      bins gate = {`KD_GT_GATE};
      bins range = {`KD_GT_RANGE};
    }
    grant: coverpoint cov_grant {
      bins zero = {0};
      bins partial = {1};
      bins capped = {2};
    }
    bundle: coverpoint cov_bundle;
    start_by_sei: coverpoint cov_sei;
    bundle_x_start: cross bundle, start_by_sei;
  endgroup

  function new(kd_ref_model model, kd_mac mac, virtual kd_time_if tb);
    this.model = model;
    this.mac = mac;
    this.tb = tb;
    cg_window = new();
    bmon = new(model);
  endfunction

  function void reset();
    waiting.delete();
    if (frames != null) frames.reset();
    map_open = 0;
    map_frame = null;
    map_presented = 0;
    map_stale_header = 0;
    split.delete();
    map_ranging.delete();
    map_ranging_presented.delete();
    map_ranging_clock.delete();
    early_records.delete();
    early_presented.delete();
    early_clock.delete();
    sent.delete();
    spaced_reach.delete();
    util_started = 0;
    bmon.reset();
  endfunction

  // s_rpt HANDSHAKE
  function void report(bit [127:0] record, bit [31:0] now, longint unsigned clock);
    kd_request request;
    reports_seen++;
    if (keep_rx && record[`KD_R_TYPE] == `KD_RT_REPORT) rx_times.push_back(record[`KD_R_RXTIME]);
    void'(model.report(record, now, clock, request));
  endfunction

  // m_gate HANDSHAKE
  function void gate(bit [127:0] record, bit [31:0] presented, bit [31:0] now, longint unsigned clock);
    int kind = record[`KD_G_TYPE];
    int link = record[`KD_G_LINK];
    int onu = record[`KD_G_ONU];
    kd_link_entry_t entry = model.link_active[link];
    kd_window window;
    kd_request request;
    longint unsigned used;
    string where = $sformatf("m_gate type %0d link %0d", kind, link);

    // Ranging starts in the clock the commit lands, and software sees the
    // landing a few clocks later, so these records wait for the model.
    if ((kind == `KD_GT_REGISTER || kind == `KD_GT_RANGE) && model.commit_open &&
        (link != model.range_link || early_records.size() > 0)) begin
      early_records.push_back(record);
      early_presented.push_back(presented);
      early_clock.push_back(presented_clock);
      return;
    end

    // A discovery or ranging GATE presented before a time load leaves on the
    // old timeline, and the ranging unit failed its attempt at the load.
    if ((kind == `KD_GT_DISC || kind == `KD_GT_RANGE) && load_seen && frames == null &&
        presented_clock <= load_clock) begin
      gates_seen++;
      model.bump(`KD_C_GATE_SENT);
      if (kind == `KD_GT_DISC) model.bump(`KD_C_DISC_OPEN);
      log_sent(kind, link, onu, record[`KD_G_START] + model.gp(`KD_GP_RTT_MIN), record[`KD_G_LENGTH], presented_clock);
      return;
    end

    gates_seen++;
    model.bump(`KD_C_GATE_SENT);
    if (kind == `KD_GT_DISC) begin
      kd_value_set chosen;
      if (link != 0 || onu != 0 || record[`KD_G_LLID] != `KD_LLID_BCAST || record[`KD_G_SERIAL] != 0 ||
          record[`KD_G_BUNDLE])
        tb_error($sformatf("%s: discovery GATE fields 0x%032x", where, record));
      window = new();
      window.kind = kind;
      window.link = 0;
      window.onu = 0;
      window.start = record[`KD_G_START];
      window.length = record[`KD_G_LENGTH];
      window.presented = presented;
      window.now_high = (frames != null) ? map_header_now : now;
      // a framed window may be placed up to LOOKAHEAD ahead, long before its map leaves
      window.now_low = (frames != null) ? window.start + disc_entry_rtt - kept_high(`KD_GP_LOOKAHEAD) -
                                          kept_high(`KD_GP_MAP_LEAD) : model.disc_last_now;
      disc_values(window);
      chosen = window.sets[0];
      window.rtt = chosen.p[`KD_GP_RTT_MIN];
      window.grant = disc_grant(chosen);
      window.s = window.start + window.rtt;
      window.e = window.s + window.length;
      window.cycle = -1;
      model.disc_valid = 1;
      model.disc_s = window.s;
      model.disc_e = window.e;
      model.disc_place(window.s, window.e, now, chosen.p[`KD_GP_RX_TOL], chosen.p[`KD_GP_RTT_MAX]);
      model.disc_last_now = now;
      model.bump(`KD_C_DISC_OPEN);
      disc_windows++;
      disc_times.push_back(now);
      log_sent(kind, 0, 0, window.s, window.length, sent_clock());
      insert(window);
      bmon.add(window);
      discover(record);
      return;
    end
    if (kind == `KD_GT_DEREGISTER) begin
      // a cancelled GATE of a removed link closes its token without a new grant
      deregisters++;
      deregister_records.push_back(record);
      deregister_clocks.push_back(presented_clock);
      if (model.commit_open) begin
        // the landing is seen by software a few clocks after the drain
        model.early_deregister.push_back(record);
        return;
      end
      model.deregister(record, now);
      return;
    end
    if (kind != `KD_GT_GATE && kind != `KD_GT_RANGE && kind != `KD_GT_REGISTER) begin
      tb_error($sformatf("%s: unknown record type", where));
      return;
    end
    if (record[`KD_G_LLID] != entry.llid || onu != entry.onu)
      tb_error($sformatf("%s: LLID 0x%0x ONU %0d, expected 0x%0x ONU %0d", where,
                         record[`KD_G_LLID], onu, entry.llid, entry.onu));

    if (kind == `KD_GT_REGISTER) begin
      if (link != model.range_link || model.range_register_seen || model.range_window_valid || model.range_quitting)
        tb_error($sformatf("%s: REGISTER not expected (ranging link %0d)", where, model.range_link));
      if (record[63:0] != 0) tb_error($sformatf("%s: REGISTER with start or length", where));
      model.range_register_seen = 1;
      model.range_freeze(link, now);
      deliver(record, now, used);
      return;
    end

    window = new();
    window.kind = kind;
    window.link = link;
    window.onu = onu;
    window.llid = record[`KD_G_LLID];
    window.serial = record[`KD_G_SERIAL];
    window.bundle = record[`KD_G_BUNDLE];
    window.start = record[`KD_G_START];
    window.length = record[`KD_G_LENGTH];
    window.presented = presented;
    window.now_high = now;

    if (kind == `KD_GT_RANGE) begin
      if (link != model.range_link || !model.range_register_seen || model.range_window_valid) begin
        tb_error($sformatf("%s: ranging GATE not expected (ranging link %0d)", where, model.range_link));
        return;
      end
      if (window.bundle) tb_error($sformatf("%s: ranging window marked as follower", where));
      begin
        kd_range_set v = model.range_resolve(window.length, link, frames != null, record[`KD_M_RTT]);
        window.rtt = v.rtt_min;
        window.grant = v.rtt_max - v.rtt_min;
        window.own_onu = 1;
        window.onu_entry = v.onu;
      end
      window.now_low = model.range_low;
      window.cycle = -1;
      window.s = window.start + window.rtt;
      window.e = window.s + window.length;
      model.range_window_valid = 1;
      model.range_s = window.s;
      model.range_e = window.e;
    end else begin
      if (load_seen && presented_clock <= load_clock && model.stale.exists(link)) begin
        // presented before the time load, so it leaves on the old timeline
        if (model.stale[link].serial != window.serial)
          tb_error($sformatf("%s: presented GATE serial %0d, expected %0d", where, window.serial, model.stale[link].serial));
        log_sent(kind, link, onu, window.start + (window.bundle ? lead_rtt[onu] : model.stale[link].rtt), window.length,
                 presented_clock);
        model.stat.present(link, gate_quanta(record, model.stale[link].onu), presented);
        model.stale.delete(link);
        stale_sent++;
        return;
      end
      request = model.match_gate(link, window.serial, now);
      if (request == null) begin
        bad_gates++;
        tb_error($sformatf("%s: grant without an accepted request (state %0d, awaiting %0d)", where,
                           model.state[link], model.awaiting[link]));
        return;
      end
      if (window.serial != request.serial)
        tb_error($sformatf("%s: serial %0d, expected %0d", where, window.serial, request.serial));
      check_grant(request, window, clock);
      window.quanta = gate_quanta(record, request.onu);
      model.stat.present(link, window.quanta, presented);
      window.rtt = request.rtt;
      window.grant = request.grant;
      window.now_low = request.now_low;
      window.cycle = request.cycle;
      window.request = request;
      // A follower's GATE carries S - RTT_lead, so that the ONU sends one
      // unbroken burst even when drift has moved the links' own RTTs apart.
      // Its leader always leaves first, on the same or an earlier deadline.
      if (!window.bundle) lead_rtt[onu] = window.rtt;
      window.s = window.start + (window.bundle ? lead_rtt[onu] : window.rtt);
      window.e = window.s + window.length;
      if (request.intake_clock != 0) begin
        int unsigned latency = clock - request.intake_clock;
        if (latency > latency_max) latency_max = latency;
        latency_sum += latency;
        latency_count++;
        if (keep_latency) begin
          latency_from.push_back(request.intake_clock);
          latency_log.push_back(latency);
        end
      end
      model.gate_sent(window);
      gates_per_link[link]++;
      last_gate_clock[link] = clock;
    end
    if (tdiff(window.e, window.s) > 0 && window.e < window.s) wrapped_windows++;
    log_sent(kind, link, onu, window.s, window.length, sent_clock());

    deliver(record, now, used);
    window.used_bytes = used;
    insert(window);
    bmon.add(window);
  endfunction

  // DISCOVERY VALUES
  // A discovery window takes DISC_PERIOD, RTT_MIN, RTT_MAX, DISC_OH and
  // DISC_SPREAD from its placement clock, which lies in [now_low, now_high]
  // and, because t + RTT is the earliest start, no later than
  // S - RTT_MIN - GATE_LEAD. Of the epochs that can hold that clock, those
  // whose values give the window's length, and its RTT in the framed build,
  // stay as its sets. Their spans are cut to the placement bound.
  function int unsigned disc_grant(kd_value_set v);
    return v.p[`KD_GP_RTT_MAX] - v.p[`KD_GP_RTT_MIN] + v.p[`KD_GP_DISC_OH] + v.p[`KD_GP_DISC_SPREAD];
  endfunction

  function void disc_values(kd_window w);
    kd_value_set sets[$];
    bit any_on = 0;
    int slack = model.place_slack;
    model.sets_in(w.now_low - slack, w.now_high + slack, sets);
    foreach (sets[i]) begin
      kd_value_set v = sets[i];
      bit [31:0] rtt = v.p[`KD_GP_RTT_MIN];
      bit [31:0] latest = w.start - v.p[`KD_GP_GATE_LEAD];
      if (v.p[`KD_GP_DISC_PERIOD] == 0) continue;
      any_on = 1;
      if (w.length != disc_grant(v)) continue;
      if (frames != null && rtt != disc_entry_rtt) continue;
      if (tdiff(latest, v.from) < -slack) continue;
      if (w.sets.size() > 0 && w.sets[0].p[`KD_GP_RTT_MIN] != rtt) continue;
      if (tdiff(latest, v.to) < 0) v.to = latest;
      w.sets.push_back(v);
    end
    w.sets_final = 1;
    if (w.sets.size() > 1) model.epoch_pairs++;
    if (w.sets.size() > 0) return;
    if (!any_on) tb_error("discovery GATE with discovery windows off");
    else tb_error($sformatf("discovery window at %0d of %0d TQ, RTT %0d, fits the values of no epoch in [%0d, %0d]",
                            w.start, w.length, frames != null ? disc_entry_rtt : sets[$].p[`KD_GP_RTT_MIN], w.now_low,
                            w.now_high));
    w.sets.push_back(sets[$]);
  endfunction

  // Highest value of a parameter over the epochs the model keeps
  function bit [31:0] kept_high(int index);
    bit [31:0] high = model.commit_open ? model.gp_shadow[index] : 0;
    foreach (model.epochs[i]) if (model.epochs[i].p[index] > high) high = model.epochs[i].p[index];
    return high;
  endfunction

  // m_map HANDSHAKE
  function void map(bit [127:0] record, bit last, bit [31:0] presented, longint unsigned clock_presented,
                    bit [31:0] now, longint unsigned clock);
    string error;
    if (!map_open) begin
      if (record[`KD_M_TYPE] != `KD_MT_HEADER) begin
        tb_error($sformatf("m_map record type %0d where a header was due", record[`KD_M_TYPE]));
        return;
      end
      error = frames.header(record, presented, clock_presented);
      if (error != "") tb_error($sformatf("map header: %s", error));
      map_frame = (frames.frames.size() > 0) ? frames.frames[$] : null;
      map_left = record[`KD_M_COUNT];
      map_windows = 0;
      map_messages = 0;
      map_has_start = 0;
      map_stale = map_stale_header;
      map_stale_header = 0;
      map_header_now = presented;
      map_header_clock = clock_presented;
      if (last != (map_left == 0))
        tb_error($sformatf("map of frame %0d: tlast %0d on a header of %0d entries", record[`KD_M_FRAME], last, map_left));
      map_open = !last;
      if (last) map_finished(clock);
      return;
    end

    map_left--;
    if (last != (map_left == 0))
      tb_error($sformatf("map of frame %0d: tlast %0d with %0d entries still due", map_frame != null ? map_frame.number : 0,
                         last, map_left));
    map_entry(record, presented, clock_presented, now, clock);
    if (last) begin
      map_open = 0;
      map_finished(clock);
      // A ranging window can share its map with the REGISTER sent before it,
      // which comes after the windows, so ranging entries are taken last.
      while (map_ranging.size() > 0) begin
        presented_clock = map_ranging_clock.pop_front();
        gate(map_ranging.pop_front(), map_ranging_presented.pop_front(), now, clock);
      end
    end
  endfunction

  function void map_finished(longint unsigned clock);
    model.bump(`KD_C_MAP_SENT);
    frames.map_done_clock = clock;
    frames.map_done_valid = 1;
  endfunction

  function void map_entry(bit [127:0] record, bit [31:0] presented, longint unsigned clock_presented, bit [31:0] now,
                          longint unsigned clock);
    int kind = record[`KD_M_TYPE];
    bit [31:0] start = record[`KD_M_START];
    bit [127:0] translated;
    string error;

    if (map_frame != null) begin
      error = frames.entry(record, map_frame);
      if (error != "") tb_error($sformatf("map of frame %0d: %s", map_frame.number, error));
    end
    if (kind == `KD_GT_GATE || kind == `KD_GT_DISC || kind == `KD_GT_RANGE) begin
      if (map_messages) tb_error("window entry after a REGISTER or DEREGISTER entry");
      if (map_has_start && tdiff(start, map_last_start) <= 0)
        tb_error($sformatf("window entry at %0d after one at %0d", start, map_last_start));
      map_has_start = 1;
      map_last_start = start;
      map_windows++;
      if (map_frame != null) map_frame.windows++;
      if (map_windows > `KD_MAP_DEPTH) tb_error($sformatf("map holds %0d windows", map_windows));
      if (frames.max_windows < map_windows) frames.max_windows = map_windows;
    end else if (kind == `KD_GT_REGISTER || kind == `KD_GT_DEREGISTER) begin
      map_messages = 1;
    end else begin
      tb_error($sformatf("m_map entry of type %0d", kind));
      return;
    end

    if (map_stale && kind != `KD_GT_REGISTER && kind != `KD_GT_DEREGISTER) begin
      stale_entry(record);
      return;
    end
    if (kind == `KD_GT_GATE) begin
      map_gate(record, presented, clock_presented, now, clock);
      return;
    end

    // The other entries are checked as the m_gate records they replace, each
    // with the RTT it carries, which must be RTT_MIN of its own placement for a
    // discovery window and of its attempt for a ranging window.
    if (kind == `KD_GT_DISC) disc_entry_rtt = record[`KD_M_RTT];
    translated = record;
    translated[123:121] = 0;
    if (kind != `KD_GT_REGISTER && kind != `KD_GT_DEREGISTER) begin
      translated[`KD_G_START] = start - record[`KD_M_RTT];
      translated[`KD_G_LENGTH] = record[`KD_M_STOP] - start;
    end
    if (kind == `KD_GT_RANGE) begin
      map_ranging.push_back(translated);
      map_ranging_presented.push_back(presented);
      map_ranging_clock.push_back(clock_presented);
      return;
    end
    presented_clock = clock_presented;
    gate(translated, presented, now, clock);
  endfunction

  // A window sent after a time load belongs to the old timeline. Its link
  // lost the token at the load and restarts with a START re-poll.
  function void stale_entry(bit [127:0] record);
    int link = record[`KD_M_LINK];
    kd_request r = model.inflight[link];
    stale_entries++;
    gates_seen++;
    model.bump(`KD_C_GATE_SENT);
    if (record[`KD_M_TYPE] == `KD_GT_DISC) model.bump(`KD_C_DISC_OPEN);
    log_sent(record[`KD_M_TYPE], link, record[`KD_M_ONU], record[`KD_M_START], record[`KD_M_STOP] - record[`KD_M_START],
             map_header_clock);
    if (record[`KD_M_TYPE] == `KD_GT_GATE) model.stat.present(link, part_quanta(record), map_header_now);
    if (record[`KD_M_TYPE] != `KD_GT_GATE || record[`KD_M_CONT]) return;
    if (r == null || r.serial != record[`KD_M_SERIAL]) return;
    model.inflight[link] = null;
    model.busy[link] = 0;
    model.serial[link] = r.serial;
    stale_sent++;
    if (model.link_is_active(link)) begin
      model.demand[link] = 0;
      model.bump(`KD_C_REPOLL);
      void'(model.accept(link, `KD_KIND_START, load_now, 0));
    end
  endfunction

  function void map_gate(bit [127:0] record, bit [31:0] presented, longint unsigned clock_presented, bit [31:0] now,
                         longint unsigned clock);
    int link = record[`KD_M_LINK];
    int onu = record[`KD_M_ONU];
    kd_link_entry_t entry = model.link_active[link];
    kd_window part = new();
    kd_window w;
    kd_upstream replies[$];
    kd_upstream segments[$];
    longint unsigned used;

    part.kind = `KD_GT_GATE;
    part.link = link;
    part.onu = onu;
    part.llid = record[`KD_M_LLID];
    part.serial = record[`KD_M_SERIAL];
    part.bundle = record[`KD_M_BUNDLE];
    part.more = record[`KD_M_MORE];
    part.cont = record[`KD_M_CONT];
    part.s = record[`KD_M_START];
    part.e = record[`KD_M_STOP];
    part.start = part.s;
    part.length = part.e - part.s;
    part.presented = presented;
    part.now_high = map_header_now;
    part.header_clock = map_header_clock;
    part.entry_clock = clock_presented;
    part.entry_rtt = record[`KD_M_RTT];
    part.quanta = part_quanta(record);
    log_sent(`KD_GT_GATE, link, onu, part.s, part.length, map_header_clock);
    model.stat.present(link, part.quanta, presented);
    gates_seen++;
    model.bump(`KD_C_GATE_SENT);
    if (part.llid != entry.llid || onu != entry.onu)
      tb_error($sformatf("map entry of link %0d: LLID 0x%0x ONU %0d, expected 0x%0x ONU %0d", link, part.llid, onu,
                         entry.llid, entry.onu));

    if (part.cont) begin
      if (!split.exists(link) || split[link].serial != part.serial) begin
        tb_error($sformatf("continued part of link %0d serial %0d without its first part", link, part.serial));
        return;
      end
      w = split[link];
    end else begin
      if (split.exists(link)) tb_error($sformatf("link %0d starts a window while its split window is open", link));
      w = new();
      w.kind = `KD_GT_GATE;
      w.link = link;
      w.onu = onu;
      w.llid = part.llid;
      w.serial = part.serial;
      w.bundle = part.bundle;
      w.presented = presented;
      w.now_high = map_header_now;
      w.header_clock = map_header_clock;
      w.entry_clock = clock_presented;
      w.entry_rtt = part.entry_rtt;
    end
    if (part.entry_rtt != w.entry_rtt)
      tb_error($sformatf("parts of link %0d carry RTT %0d and %0d", link, w.entry_rtt, part.entry_rtt));
    w.parts.push_back(part);

    if (onus[onu] == null) begin
      tb_error($sformatf("map entry for ONU %0d, which has no model", onu));
    end else begin
      onus[onu].map_part(record, now, model.gp(`KD_GP_QSCALE), replies, segments, used);
      foreach (replies[i]) mac.push_report(replies[i]);
      foreach (segments[i]) mac.push_burst(segments[i]);
      w.used_bytes += used;
    end
    bmon.add(part);
    if (part.more) begin
      split[link] = w;
      return;
    end
    split.delete(link);
    map_window(w, now, clock);
  endfunction

  // Data quanta of one part: a follower's first part pays no laser-on and
  // sync, and only the last part pays the report time.
  function int unsigned part_quanta(bit [127:0] record);
    kd_onu_entry_t o = model.onu_active[record[`KD_M_ONU]];
    bit follower = record[`KD_M_BUNDLE] && !record[`KD_M_CONT];
    bit [31:0] overhead = (follower ? 0 : 32'(o.laser_on) + o.sync) + (record[`KD_M_MORE] ? 0 : 32'(o.report));
    bit [31:0] length = record[`KD_M_STOP] - record[`KD_M_START];
    return (length > overhead) ? length - overhead : 0;
  endfunction

  // A whole window: its grant is the sum of its parts' data quanta.
  function void map_window(kd_window w, bit [31:0] now, longint unsigned clock);
    kd_request request = model.match_gate(w.link, w.serial, now);
    int unsigned data = 0;
    string error;
    if (request == null) begin
      bad_gates++;
      tb_error($sformatf("map window of link %0d: grant without an accepted request (state %0d, awaiting %0d)", w.link,
                         model.state[w.link], model.awaiting[w.link]));
      return;
    end
    if (w.serial != request.serial)
      tb_error($sformatf("map window of link %0d: serial %0d, expected %0d", w.link, w.serial, request.serial));
    foreach (w.parts[i]) begin
      kd_onu_entry_t o = request.onu;
      int unsigned heads = (i == 0 && w.bundle) ? 0 : 32'(o.laser_on) + o.sync;
      int unsigned closing = (i == w.parts.size() - 1) ? o.report : 0;
      if (w.parts[i].length < heads + closing) begin
        tb_error($sformatf("link %0d part %0d is %0d TQ, below its overheads %0d", w.link, i, w.parts[i].length,
                           heads + closing));
        return;
      end
      data += w.parts[i].length - heads - closing;
    end
    error = model.gate_grant(request, data, clock);
    if (error != "") begin
      foreach (w.parts[i])
        error = {error, $sformatf(", part [%0d, %0d) more %0d cont %0d", w.parts[i].s, w.parts[i].e, w.parts[i].more,
                                  w.parts[i].cont)};
      tb_error(error);
    end
    // a bundle is one burst, sent with its leader's RTT
    if (!w.bundle) lead_rtt[w.onu] = request.rtt;
    if (w.entry_rtt != lead_rtt[w.onu])
      tb_error($sformatf("map window of link %0d carries RTT %0d, expected %0d", w.link, w.entry_rtt, lead_rtt[w.onu]));

    w.rtt = request.rtt;
    w.grant = request.grant;
    w.now_low = request.now_low;
    w.cycle = request.cycle;
    w.request = request;
    w.s = w.parts[0].s;
    w.e = w.parts[$].e;
    w.start = w.s;
    w.length = w.e - w.s;
    if (request.intake_clock != 0) begin
      int unsigned to_header = w.header_clock - request.intake_clock;
      int unsigned to_entry = w.entry_clock - request.intake_clock;
      if (to_header > map_latency_max) map_latency_max = to_header;
      if (to_entry > entry_latency_max) entry_latency_max = to_entry;
      map_latency_sum += to_header;
      entry_latency_sum += to_entry;
      map_latency_count++;
    end
    model.gate_sent(w);
    gates_per_link[w.link]++;
    last_gate_clock[w.link] = clock;
    insert(w);
  endfunction

  // s_burst HANDSHAKE
  function void burst(bit [127:0] record, bit [31:0] now);
    bmon.segment(record, now);
  endfunction

  // DISCOVERY ANSWERS
  // REGISTER_REQ bursts that overlap at the OLT reach it as one segment with
  // status collision, and none of their REGISTER_REQs is received.
  function void discover(bit [127:0] record);
    kd_upstream requests[$];
    kd_upstream segments[$];
    kd_onu who[$];
    int unsigned spread = model.gp(`KD_GP_DISC_SPREAD);
    int i = 0;
    foreach (onus[o]) begin
      kd_upstream request;
      kd_upstream segment;
      int k;
      if (onus[o] == null) continue;
      onus[o].discovery(record, spread, request, segment);
      if (request == null) continue;
      k = segments.size();
      while (k > 0 && tdiff(segments[k-1].arrival, segment.arrival) > 0) k--;
      segments.insert(k, segment);
      requests.insert(k, request);
      who.insert(k, onus[o]);
    end
    while (i < segments.size()) begin
      int j = i;
      bit [31:0] last_end = segments[i].burst_end;
      while (j + 1 < segments.size() && tdiff(segments[j+1].arrival, last_end) < 0) begin
        j++;
        last_end = tmax(last_end, segments[j].burst_end);
      end
      if (j == i) begin
        disc_requests++;
        who[i].discovering = 0;
        mac.push_report(requests[i]);
        mac.push_burst(segments[i]);
      end else begin
        kd_upstream merged = new();
        merged.arrival = segments[i].arrival;
        merged.burst_end = last_end;
        merged.record = segments[i].record;
        merged.record[`KD_B_STATUS] = `KD_BS_COLLISION;
        merged.record[`KD_B_END] = last_end;
        disc_collisions++;
        for (int k = i; k <= j; k++) who[k].collided();
        mac.push_burst(merged);
      end
      i = j + 1;
    end
  endfunction

  // The grant is read back from the length, in every mode, as soon as the
  // GATE leaves, because the link's next request may depend on its carry.
  function void check_grant(kd_request request, kd_window window, longint unsigned clock);
    kd_onu_entry_t o = request.onu;
    bit [31:0] overhead = 32'(o.report) + (window.bundle ? 0 : 32'(o.laser_on) + o.sync);
    string error;
    if (window.length < overhead) begin
      tb_error($sformatf("link %0d GATE length %0d below its overheads %0d", window.link, window.length, overhead));
      return;
    end
    error = model.gate_grant(request, window.length - overhead, clock);
    if (error != "") tb_error(error);
  endfunction

  // Data quanta of a GATE record: its length less the overheads it pays
  function int unsigned gate_quanta(bit [127:0] record, kd_onu_entry_t o);
    bit [31:0] overhead = 32'(o.report) + (record[`KD_G_BUNDLE] ? 0 : 32'(o.laser_on) + o.sync);
    bit [31:0] length = record[`KD_G_LENGTH];
    return (length > overhead) ? length - overhead : 0;
  endfunction

  function void deliver(bit [127:0] record, bit [31:0] now, output longint unsigned used);
    kd_upstream replies[$];
    kd_upstream segments[$];
    int onu = record[`KD_G_ONU];
    used = 0;
    if (onus[onu] == null) begin
      tb_error($sformatf("record for ONU %0d, which has no model", onu));
      return;
    end
    onus[onu].gate(record, now, model.gp(`KD_GP_QSCALE), replies, segments, used);
    foreach (replies[i]) mac.push_report(replies[i]);
    foreach (segments[i]) mac.push_burst(segments[i]);
  endfunction

  // SENT WINDOW LOG
  function longint unsigned sent_clock();
    return (frames != null) ? map_header_clock : presented_clock;
  endfunction

  function void log_sent(int kind, int link, int onu, bit [31:0] s, bit [31:0] length, longint unsigned clock);
    kd_sent_window w;
    kd_onu_entry_t o = model.onu_active[onu];
    if (!keep_sent) return;
    w = new();
    w.kind = kind;
    w.link = link;
    w.s = s;
    w.e = s + length;
    w.spacing = (kind == `KD_GT_DISC) ? 0 : 32'(o.laser_off) + o.guard;
    w.clock = clock;
    sent.push_back(w);
  endfunction

  // TIME LOAD
  // Windows of the old timeline are checked before the model restarts, and
  // upstream traffic still on the fibre is lost with the old time base.
  function void load(bit [31:0] now, int presented_link, longint unsigned clock, bit [31:0] old_now);
    load_before = old_now;
    load_value = now;
    model.answers_at_load(clock);
    // The burst monitor forgets its windows at a load, so it must not see the
    // loaded time first, which would retire them all.
    step(now, 1, 0);
    model.time_load(now, presented_link, old_now);
    spaced_reach.delete();
    bmon.time_load();
    load_seen = 1;
    load_clock = clock;
    mac.reports.delete();
    mac.bursts.delete();
    mac.burst_seen = 0;
    foreach (onus[i])
      if (onus[i] != null) foreach (onus[i].sources[l]) onus[i].sources[l].started = 0;
    if (frames != null) begin
      // a map whose header has left is still sent whole, on the old timeline
      frames.time_load(now, map_presented && !map_open);
      if (map_open) map_stale = 1;
      if (map_presented && !map_open) map_stale_header = 1;
      split.delete();
      load_now = now;
    end
  endfunction

  function void insert(kd_window window);
    int i = waiting.size();
    while (i > 0 && tdiff(waiting[i-1].s, window.s) > 0) i--;
    waiting.insert(i, window);
  endfunction

  // TIMELINE CHECK
  // A window placed before window w starts before w, and its GATE leaves by its
  // deadline, which is before S_w - MAC_MARGIN. Once now passes that, plus the
  // longest output stall, every predecessor of w has been seen.
  function void step(bit [31:0] now, bit flush = 0, bit retire = 1);
    if (frames != null) frames.note(now, tb.cycle);
    while (!model.commit_open && early_records.size() > 0) begin
      presented_clock = early_clock.pop_front();
      gate(early_records.pop_front(), early_presented.pop_front(), now, tb.cycle);
    end
    model.reports_held = mac.hold;
    model.answers_due(tb.cycle);
    model.advance(now);
    if (retire) bmon.advance(now);
    while (waiting.size() > 0 &&
           (flush || tdiff(now, waiting[0].s - model.gp(`KD_GP_MAC_MARGIN) + slack_tq) > 0))
      check_window(waiting.pop_front());
  endfunction

  // Every window and part m starts with S_m - T_m later than E_n + T_n of every
  // window n eight or more places before it, each T the RX_TOLERANCE of its own
  // placement, taken at the lowest value that can apply.
  function void check_spacing(kd_window w, bit [31:0] s, bit [31:0] e);
    int unsigned low;
    int unsigned high;
    bit [31:0] reach;
    model.spacing_tolerance(w, low, high);
    spacing_checked++;
    if (spaced_reach.size() == 8 && tdiff(s - low, spaced_reach[0]) <= 0)
      tb_error($sformatf("type %0d window of link %0d at %0d starts within its RX_TOLERANCE (%0d) of the reach %0d eight windows before",
                         w.kind, w.link, s, low, spaced_reach[0]));
    reach = e + low;
    if (spaced_reach.size() > 0 && tdiff(spaced_reach[$], reach) > 0) reach = spaced_reach[$];
    spaced_reach.push_back(reach);
    if (spaced_reach.size() > 8) void'(spaced_reach.pop_front());
  endfunction

  function void check_window(kd_window w);
    string error = (frames != null) ? frames.place(w) : model.place(w);
    int unsigned gmax = model.gp(`KD_GP_GMAX);
    windows_checked++;
    if (error != "")
      tb_error($sformatf("window link %0d serial %0d S %0d: %s", w.link, w.serial, w.s, error));
    if (w.parts.size() > 0) foreach (w.parts[i]) check_spacing(w, w.parts[i].s, w.parts[i].e);
    else check_spacing(w, w.s, w.e);
    if (w.bundle) followers++;
    if (w.start_by_sei) sei_starts++;
    // A cycle never spans two epochs, so it is held to the budget of its own.
    if (w.cycle >= 0 && model.cycle_sum.exists(w.cycle) && model.cycle_budget.exists(w.cycle) &&
        model.cycle_sum[w.cycle] > model.cycle_budget[w.cycle])
      tb_error($sformatf("cycle %0d grants sum to %0d, above its budget %0d", w.cycle, model.cycle_sum[w.cycle],
                         model.cycle_budget[w.cycle]));

    cov_kind = w.kind;
    cov_grant = (w.grant == 0) ? 0 : (w.grant < gmax) ? 1 : 2;
    cov_bundle = w.bundle;
    cov_sei = w.start_by_sei;
    cg_window.sample();

    if (util_enable && w.kind == `KD_GT_GATE && w.link == util_link) begin
      if (util_started && !w.start_by_sei) util_rtt_starts++;
      if (util_started) begin
        util_grant += util_grant_run;
        util_used += util_used_run;
        util_own += util_own_run;
        util_time += tdiff(w.s, util_from);
        util_cycles++;
      end
      util_started = 1;
      util_from = w.s;
      util_grant_run = 0;
      util_used_run = 0;
      util_own_run = 0;
    end
    // Granted data time is taken from the window the design sent.
    if (util_started && w.kind == `KD_GT_GATE) begin
      kd_onu_entry_t o = (w.request != null) ? w.request.onu : model.onu_active[w.onu];
      int data = int'(w.length) - o.report - (w.bundle ? 0 : o.laser_on + o.sync);
      if (data > 0) util_grant_run += data;
      if (data > 0 && w.link == util_link) util_own_run += data;
      util_used_run += w.used_bytes;
    end
  endfunction
endclass
