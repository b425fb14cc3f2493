// One frame as its map header gave it
class kd_frame;
  int unsigned     number;
  bit [31:0]       start;
  bit [31:0]       length;
  int unsigned     windows;       // window entries of its map
  bit [31:0]       header_now;
  longint unsigned header_clock;
endclass

// A global parameter as software changed it. A commit lands between the
// status reads on either side of its swap clock, so each value is known to be
// active from sure and may be active from may.
class kd_param_step;
  bit [31:0] value;
  bit [31:0] may;
  bit [31:0] sure;
  bit        from_reset;
endclass

// FRAME TIMER AND FRAMED PLACEMENT MODEL
// Checks every map header against the frame timer and every window against
// the timeline rule with the frame steps and the split rule. The placement
// clock is not visible, so, as in the polling build, a start set by
// now + GATE_LEAD + RTT is only bounded by the request's intake and the
// close of the frame that holds it.
class kd_frame_model;
  kd_ref_model     model;
  kd_frame         frames[$];       // headers since the timer started or time was loaded
  kd_param_step    len_steps[$];
  kd_param_step    lead_steps[$];
  longint unsigned clock_at[bit [31:0]];  // first clock in which now held each value
  bit [31:0]       last_now;
  bit              started;
  bit [31:0]       start_low;       // now range of the timer start or of the last time load
  bit [31:0]       start_high;
  bit              restarted;       // the next header is the first after a start or a load
  bit              any_header;
  int unsigned     last_number;
  longint unsigned map_done_clock;  // last record of the previous map left
  bit              map_done_valid;
  bit              restart_due;
  bit [31:0]       restart_now;

  // EXPECTED COUNTS AND FIGURES
  int unsigned     late_maybe;      // headers one TQ from their deadline
  int unsigned     late_maps;
  int unsigned     splits;
  int unsigned     full_moves;      // moves past a full frame that may have been open
  int unsigned     full_closed;     // moves past a full frame that had closed, so by step 1
  int unsigned     frame_moves;     // leaders moved to a frame start
  int unsigned     close_checked;
  int unsigned     close_latency_max;
  int unsigned     maps_seen;
  int unsigned     max_windows;
  int unsigned     wrap_frames;     // frames that hold the wrap of local time
  int unsigned     wrap_splits;     // split windows that span it
  int unsigned     short_parts;     // parts cut before the frame end because their data ran out
  int              slack = 2;
  int              placed_counters[2] = '{`KD_C_FRAME_SPLIT, `KD_C_MAP_FULL};

  function new(kd_ref_model model);
    this.model = model;
    reset();
  endfunction

  function void reset();
    frames.delete();
    len_steps.delete();
    lead_steps.delete();
    len_steps.push_back(param_step(gp_reset(`KD_GP_FRAME_LEN), 0, 0, 1));
    lead_steps.push_back(param_step(gp_reset(`KD_GP_MAP_LEAD), 0, 0, 1));
    clock_at.delete();
    started = 0;
    restarted = 0;
    any_header = 0;
    map_done_valid = 0;
    restart_due = 0;
  endfunction

  function kd_param_step param_step(bit [31:0] value, bit [31:0] may, bit [31:0] sure, bit from_reset = 0);
    kd_param_step step = new();
    step.value = value;
    step.may = may;
    step.sure = sure;
    step.from_reset = from_reset;
    return step;
  endfunction

  // CLOCK BY CLOCK
  // Notes the clock of every time value, the timer start and every change
  // of FRAME_LEN and MAP_LEAD.
  function void note(bit [31:0] now, longint unsigned clock);
    if (!clock_at.exists(now)) clock_at[now] = clock;
    if (clock_at.size() > 400_000) clock_at.delete();
    last_now = now;
    if (len_steps[$].value != model.gp(`KD_GP_FRAME_LEN))
      len_steps.push_back(param_step(model.gp(`KD_GP_FRAME_LEN), model.land_low, now));
    if (lead_steps[$].value != model.gp(`KD_GP_MAP_LEAD))
      lead_steps.push_back(param_step(model.gp(`KD_GP_MAP_LEAD), model.land_low, now));
    if (!started && model.enable) begin
      // software sees the enable at its write response, a few clocks late
      started = 1;
      restarted = 1;
      start_low = now - 2;
      start_high = now;
    end
  endfunction

  // Values a parameter may have held at some time in [from, to].
  function void values_in(kd_param_step steps[$], bit [31:0] from, bit [31:0] to, ref bit [31:0] values[$]);
    values.delete();
    foreach (steps[i]) begin
      bit after_start = steps[i].from_reset || tdiff(steps[i].may, to) <= 0;
      bit before_end = i == steps.size() - 1 || tdiff(steps[i+1].sure, from) > 0;
      if (after_start && before_end) values.push_back(steps[i].value);
    end
  endfunction

  // A header presented before the load still belongs to the old grid, so the
  // restart waits until it has been checked.
  function void time_load(bit [31:0] now, bit header_presented);
    if (header_presented) begin
      restart_due = 1;
      restart_now = now;
      return;
    end
    restart(now);
  endfunction

  // Step times are on the old time base after a load, so only the values in
  // force are kept.
  function void restart(bit [31:0] now);
    restart_due = 0;
    len_steps = '{param_step(len_steps[$].value, 0, 0, 1)};
    lead_steps = '{param_step(lead_steps[$].value, 0, 0, 1)};
    frames.delete();
    restarted = 1;
    start_low = now;
    start_high = now + 2;
    map_done_valid = 0;
    clock_at.delete();
  endfunction

  // FRAME LOOKUP
  function kd_frame frame_of(bit [31:0] t);
    foreach (frames[i])
      if (tdiff(t, frames[i].start) >= 0 && tdiff(t, frames[i].start + frames[i].length) < 0) return frames[i];
    return null;
  endfunction

  function kd_frame frame_after(kd_frame f);
    foreach (frames[i]) if (frames[i].number == f.number + 1) return frames[i];
    return null;
  endfunction

  function bit frame_start(bit [31:0] t);
    foreach (frames[i]) if (frames[i].start == t || frames[i].start + frames[i].length == t) return 1;
    return 0;
  endfunction

  // MAP HEADER
  // Checks number, start, length and the close time of one header and
  // counts a late map.
  function string header(bit [127:0] record, bit [31:0] presented, longint unsigned clock);
    kd_frame f = new();
    bit [31:0] lengths[$];
    bit [31:0] leads[$];
    bit found = 0;
    int late_low;
    int late_high;
    bit [31:0] lead_high = 0;
    kd_value_set sets[$];
    string error = "";

    f.number = record[`KD_M_FRAME];
    f.start = record[`KD_M_FSTART];
    f.length = record[`KD_M_FLEN];
    f.header_now = presented;
    f.header_clock = clock;
    maps_seen++;
    if (record[123:112] != 0) error = $sformatf("header with flags or link 0x%03x", record[123:112]);
    if (!started) return $sformatf("map %0d before the frame timer started", f.number);

    // number, start and length
    if (restarted) begin
      // a load keeps the number of the earliest open frame, after any closed maps it discarded
      bit [31:0] low;
      bit [31:0] high;
      values_in(len_steps, start_low, start_high, lengths);
      values_in(lead_steps, start_low, start_high, leads);
      if (!any_header && f.number != 0) error = $sformatf("first map is frame %0d, not 0", f.number);
      if (any_header && (f.number <= last_number || f.number > last_number + 2 + `KD_MAP_CLOSE_Q))
        error = $sformatf("frame %0d after a time load, last frame sent %0d", f.number, last_number);
      foreach (lengths[i])
        foreach (leads[j]) begin
          low = start_low + leads[j] + lengths[i];
          high = start_high + leads[j] + lengths[i];
          if (f.length == lengths[i] && tdiff(f.start, low) >= 0 && tdiff(f.start, high) <= 0) found = 1;
        end
      if (!found)
        error = $sformatf("frame %0d starts at %0d, %0d long, after a timer start at %0d to %0d", f.number, f.start,
                          f.length, start_low, start_high);
    end else begin
      kd_frame last = frames[$];
      bit [31:0] fixed_from = f.start - model.gp(`KD_GP_LOOKAHEAD) - 2 * last.length;
      if (f.number != last.number + 1) error = $sformatf("frame %0d follows frame %0d", f.number, last.number);
      if (f.start != last.start + last.length)
        error = $sformatf("frame %0d starts at %0d, previous frame ends at %0d", f.number, f.start,
                          last.start + last.length);
      // fixed when the timeline first placed a window up to LOOKAHEAD ahead
      values_in(len_steps, fixed_from, presented, lengths);
      foreach (lengths[i]) if (lengths[i] == f.length) found = 1;
      if (!found) error = $sformatf("frame %0d is %0d long, FRAME_LEN was %p", f.number, f.length, lengths);
      if (len_steps.size() == 1 && f.length != last.length)
        error = $sformatf("frame %0d is %0d long after a frame of %0d, FRAME_LEN never changed", f.number, f.length,
                          last.length);
      // once the newest length has reached the grid it stays
      if (len_steps.size() > 1 && last.length == len_steps[$].value && f.length != last.length &&
          tdiff(last.header_now, len_steps[$].sure) > 0)
        error = $sformatf("frame %0d is %0d long after frame %0d took the new FRAME_LEN %0d", f.number, f.length,
                          last.number, last.length);
    end

    // close time
    values_in(lead_steps, f.start - 32'hffff, presented, leads);
    found = 0;
    foreach (leads[j]) begin
      bit [31:0] close = f.start - leads[j];
      bit link_free;
      if (!clock_at.exists(close)) begin
        found = 1;
        continue;
      end
      // the bound holds only when the previous map left before the close
      link_free = !map_done_valid || map_done_clock < clock_at[close];
      if (clock <= clock_at[close]) continue;
      if (link_free && clock - clock_at[close] > `KD_MAP_CLOSE_LAT) continue;
      found = 1;
      if (link_free) begin
        close_checked++;
        if (clock - clock_at[close] > close_latency_max) close_latency_max = clock - clock_at[close];
      end
    end
    if (!found)
      error = $sformatf("header of frame %0d at clock %0d, now %0d, outside its close time (MAP_LEAD %p)", f.number,
                        clock, presented, leads);

    // late map, with RTT_MAX and MAC_MARGIN of the close
    foreach (leads[j]) if (leads[j] > lead_high) lead_high = leads[j];
    model.sets_in(f.start - lead_high - slack, presented, sets);
    foreach (sets[i]) begin
      int late = tdiff(presented, f.start - sets[i].p[`KD_GP_RTT_MAX] - sets[i].p[`KD_GP_MAC_MARGIN]);
      if (i == 0 || late < late_low) late_low = late;
      if (i == 0 || late > late_high) late_high = late;
    end
    if (late_low > 1) begin
      late_maps++;
      model.bump(`KD_C_MAP_LATE);
    end else if (late_high >= 1) begin
      late_maybe++;
    end

    if (f.start + f.length < f.start) wrap_frames++;
    any_header = 1;
    restarted = 0;
    last_number = f.number;
    frames.push_back(f);
    if (frames.size() > 8) void'(frames.pop_front());
    if (restart_due) restart(restart_now);
    return error;
  endfunction

  // ENTRY AGAINST ITS FRAME
  function string entry(bit [127:0] record, kd_frame f);
    int kind = record[`KD_M_TYPE];
    bit [31:0] s = record[`KD_M_START];
    bit [31:0] e = record[`KD_M_STOP];
    bit [31:0] frame_end = f.start + f.length;
    if (kind == `KD_GT_REGISTER || kind == `KD_GT_DEREGISTER) begin
      if (record[63:0] != 0 || record[123:121] != 0)
        return $sformatf("message type %0d with times or flags 0x%032x", kind, record);
      return "";
    end
    if (kind != `KD_GT_GATE && (record[`KD_M_MORE] || record[`KD_M_CONT] || record[`KD_M_BUNDLE]))
      return $sformatf("type %0d window with split or follower flags", kind);
    if (tdiff(e, s) <= 0) return $sformatf("window [%0d, %0d) is empty", s, e);
    if (tdiff(s, f.start) < 0 || tdiff(s, frame_end) >= 0)
      return $sformatf("window start %0d outside frame %0d [%0d, %0d)", s, f.number, f.start, frame_end);
    // The part before ends by the frame start, so the spacing bound can move a
    // continued part at most 2 * RX_TOLERANCE + 1 past it.
    if (record[`KD_M_CONT]) begin
      int unsigned tolerance = umax(model.gp(`KD_GP_RX_TOL), umax(model.gp_shadow[`KD_GP_RX_TOL],
                                                                  model.gp_before[`KD_GP_RX_TOL]));
      if (tdiff(s, f.start) > int'(2 * tolerance + 1))
        return $sformatf("continued part starts at %0d, more than the spacing bound after the frame start %0d", s,
                         f.start);
    end
    if (record[`KD_M_MORE] && tdiff(e, frame_end) > 0)
      return $sformatf("part with more ends at %0d, after the frame end %0d", e, frame_end);
    if (tdiff(e, frame_end) > 0) begin
      // only an unsplittable window longer than the frame, or a part that
      // starts a frame and carries no data quantum, runs past the end
      bit long_window = kind != `KD_GT_GATE && tdiff(e, s) > f.length;
      bit empty_part = kind == `KD_GT_GATE && s == f.start;
      if (!long_window && !empty_part)
        return $sformatf("window [%0d, %0d) runs past the end %0d of frame %0d", s, e, frame_end, f.number);
    end
    return "";
  endfunction

  // PLACEMENT
  // Checks one whole window, all parts present, in placement order, and
  // moves the model timeline past it.
  function string place(kd_window w);
    kd_onu_entry_t o = (w.request != null) ? w.request.onu : model.onu_active[w.onu];
    bit [31:0] lead = model.placed_low(w, `KD_GP_GATE_LEAD);
    bit [31:0] lead_high = model.placed_high(w, `KD_GP_GATE_LEAD);
    bit [31:0] start = w.parts.size() > 0 ? w.parts[0].s : w.s;
    bit [31:0] now_high = w.now_high;
    bit [31:0] earliest;
    bit [31:0] latest;
    bit [31:0] heads;
    bit [31:0] tail_start;
    bit [31:0] bound;
    bit [31:0] bound_high;
    bit bound_sure;
    bit bounded = model.spacing_bound(w, bound, bound_high, bound_sure);
    bit [31:0] floor = (bounded && tdiff(bound, model.sei) > 0) ? bound : model.sei;
    kd_frame home;
    bit candidate = w.kind == `KD_GT_GATE && model.last_grant_valid && model.last_grant_onu == w.onu;
    bit tail_ok = model.tail_valid && model.tail_onu == w.onu;
    string error = "";

    if (w.request != null) w.grant = w.request.grant;
    if (w.kind == `KD_GT_DISC) o = '{default: 0};
    heads = 32'(o.laser_on) + o.sync;

    // the window was placed before the frame that holds it closed
    home = frame_of(start);
    if (home != null && tdiff(home.header_now, now_high) < 0) now_high = home.header_now;
    earliest = w.now_low + lead + w.rtt;
    latest = now_high + lead_high + w.rtt;

    if (w.bundle) begin
      if (!(candidate && tail_ok && tdiff(model.tail_end, earliest) >= 0))
        error = "bundle follower flag where the follower conditions cannot hold";
      else if (bounded && tdiff(model.tail_end, bound) < 0)
        error = $sformatf("follower on a tail that ends at %0d, before the spacing bound %0d", model.tail_end, bound);
      else if (start != model.tail_end)
        error = $sformatf("follower starts at %0d, tail ends at %0d", start, model.tail_end);
      else if (frame_start(start))
        error = $sformatf("follower starts on the frame start %0d", start);
      w.start_by_sei = 1;
    end else begin
      bit [31:0] natural = tmax(floor, earliest);
      w.start_by_sei = 0;
      if (candidate && tail_ok && bounded && tdiff(model.tail_end, earliest) >= 0 && tdiff(model.tail_end, bound) < 0)
        model.spacing_leaders++;
      if (tdiff(start, model.sei) < 0) begin
        error = $sformatf("start %0d before SEI %0d", start, model.sei);
      end else if (bounded && tdiff(start, bound) < 0) begin
        error = $sformatf("start %0d before the spacing bound %0d (reach %0d)", start, bound,
                          model.spacing_reach_low[0]);
      end else if (start == model.sei && tdiff(model.sei, earliest) >= 0) begin
        w.start_by_sei = 1;
        // a follower moved past a full frame starts at SEI when SEI is later
        if (candidate && tail_ok && frame_of(model.tail_end) != frame_of(start)) full_passed(w, model.tail_end, start);
      end else if (start == floor && tdiff(floor, earliest) >= 0) begin
        w.start_by_sei = 1;
        model.spacing_starts++;
      end else if (frame_start(start) && tdiff(natural, start) <= 0) begin
        // moved to a frame start by step 1, by the no-data rule or by a full map
        frame_moves++;
        w.start_by_sei = 1;
        if (tdiff(natural, start) < 0) full_passed(w, natural, start);
      end else if (model.unseen_windows > 0 && tdiff(start - w.rtt - lead_high, now_high) > slack) begin
        // SEI after a time load also counts windows the load discarded
        model.unseen_windows--;
        w.start_by_sei = 1;
      end else begin
        bit [31:0] placed = start - w.rtt - lead;
        if (model.placed_by_lead(w, start, now_high, slack)) begin
          // set by t + RTT
        end else if (!bound_sure && bounded && tdiff(start, floor) > 0 && tdiff(start, bound_high) <= 0) begin
          // RX_TOLERANCE changed around the placement
          model.spacing_unsure++;
          w.start_by_sei = 1;
        end else begin
          error = $sformatf("start %0d needs placement at %0d, outside [%0d, %0d] (SEI %0d, spacing bound %0s)", start,
                            placed, w.now_low, now_high, model.sei, bounded ? $sformatf("%0d", bound) : "none");
        end
      end
    end
    if (error == "" && w.start_by_sei && tdiff(start - model.placed_high(w, `KD_GP_LOOKAHEAD), now_high) > slack)
      error = $sformatf("start %0d placed more than LOOKAHEAD ahead of %0d", start, now_high);

    if (error == "") begin
      if (w.kind == `KD_GT_GATE) error = split_check(w, start, w.bundle ? 0 : heads, o);
      else if (w.length != heads + w.grant + o.report)
        error = $sformatf("length %0d, expected %0d (grant %0d)", w.length, heads + w.grant + o.report, w.grant);
      else if (home != null && !frame_start(start) && tdiff(w.e, home.start + home.length) > 0 &&
               w.length <= home.length)
        error = $sformatf("type %0d window [%0d, %0d) crosses the frame end %0d without being longer than the frame",
                          w.kind, w.s, w.e, home.start + home.length);
    end

    // split_check enters the parts of a GATE window itself
    if (w.kind != `KD_GT_GATE || error != "") model.spacing_enter(w, w.e);
    model.sei = w.e + o.laser_off + o.guard;
    model.tail_valid = w.kind == `KD_GT_GATE;
    model.tail_onu = w.onu;
    model.tail_end = w.e;
    if (w.kind == `KD_GT_GATE) begin
      model.last_grant_valid = 1;
      model.last_grant_onu = w.onu;
    end
    return error;
  endfunction

  // Full frames between the start the rule gave and the frame start the
  // window took. Step 3 counts MAP_FULL for each only while that frame is
  // open. Once it has closed, step 1 moves the window without a count. The
  // placement clock lies between the request's intake and the header of the
  // window's own map, which is after the close, so unless the request came
  // after the header of the full frame, either outcome is allowed and
  // settled against the counter.
  function void full_passed(kd_window w, bit [31:0] natural, bit [31:0] start);
    kd_frame f = frame_of(natural);
    while (f != null && tdiff(f.start, start) < 0) begin
      bit closed = tdiff(w.now_low, f.header_now) > 0;
      if (f.windows >= `KD_MAP_DEPTH) begin
        if (closed) full_closed++;
        else full_moves++;
        if (full_moves + full_closed <= 4)
          tb_info($sformatf("frame %0d [%0d, %0d) holds %0d windows, header at %0d: type %0d window of link %0d requested from %0d, rule start %0d, placed at %0d (SEI %0d), %s",
                            f.number, f.start, f.start + f.length, f.windows, f.header_now, w.kind, w.link,
                            w.now_low, natural, start, model.sei, closed ? "after its close" : "open or closed"));
      end
      f = frame_after(f);
    end
  endfunction

  // Rebuilds the parts from the first start and the grant, and compares.
  // Each part enters the spacing bound as it is checked, and a later part
  // starts at the frame end or at the bound, whichever is later.
  function string split_check(kd_window w, bit [31:0] start, bit [31:0] heads, kd_onu_entry_t o);
    bit [31:0] part_start = start;
    bit [31:0] h = heads;
    longint unsigned left = w.grant;
    int index = 0;
    forever begin
      kd_frame f = frame_of(part_start);
      bit [31:0] frame_end;
      bit [31:0] stop;
      bit last;
      longint unsigned room;
      if (f == null) return $sformatf("no frame known at %0d", part_start);
      frame_end = f.start + f.length;
      // 32-bit differences, so that a frame across the wrap of local time works
      room = (tdiff(frame_end - part_start, h) > 0) ? 32'(frame_end - part_start - h) : 0;
      last = tdiff(part_start + h + left + o.report, frame_end) <= 0 ||
             (part_start == f.start && (room == 0 || left == 0));
      // a first part carries a data quantum unless it starts a frame
      if (index == 0 && !last && (left == 0 || room == 0))
        return $sformatf("window at %0d split with no data quantum before the frame end %0d", part_start, frame_end);
      // a later part at the bound that would carry none starts at the frame end instead
      if (index > 0 && !last && part_start != f.start && (left == 0 || room == 0)) begin
        part_start = frame_end;
        continue;
      end
      if (index >= w.parts.size())
        return $sformatf("%0d parts, the grant %0d needs more from %0d", w.parts.size(), w.grant, part_start);
      // a part whose data runs out before the frame end stops there
      if (last) stop = part_start + h + 32'(left) + o.report;
      else if (left < room) stop = part_start + h + 32'(left);
      else stop = frame_end;
      if (w.parts[index].s != part_start || w.parts[index].e != stop)
        return $sformatf("part %0d is [%0d, %0d), expected [%0d, %0d) (grant %0d)", index, w.parts[index].s,
                         w.parts[index].e, part_start, stop, w.grant);
      if (w.parts[index].more == last || w.parts[index].cont != (index > 0))
        return $sformatf("part %0d flags more %0d continued %0d", index, w.parts[index].more, w.parts[index].cont);
      model.spacing_enter(w, stop);
      if (last) break;
      if (left < room) short_parts++;
      left -= umin(left, room);
      part_start = frame_end;
      h = 32'(o.laser_on) + o.sync;
      index++;
      begin
        bit [31:0] bound;
        bit [31:0] bound_high;
        bit sure;
        if (model.spacing_bound(w, bound, bound_high, sure) && tdiff(bound, part_start) > 0) begin
          model.spacing_parts++;
          // RX_TOLERANCE changed around the placement, so the part may use either
          if (!sure && index < w.parts.size() && tdiff(w.parts[index].s, bound) > 0 &&
              tdiff(w.parts[index].s, bound_high) <= 0) begin
            model.spacing_unsure++;
            part_start = w.parts[index].s;
          end else begin
            part_start = bound;
          end
        end
      end
    end
    if (index + 1 != w.parts.size()) return $sformatf("%0d parts, expected %0d", w.parts.size(), index + 1);
    if (w.parts.size() > 1) begin
      if (w.parts[$].e < w.parts[0].s) wrap_splits++;
      splits++;
      model.bump(`KD_C_FRAME_SPLIT);
    end
    return "";
  endfunction
endclass
