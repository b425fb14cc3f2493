// TRAFFIC SOURCES
typedef enum int {
  KD_SRC_SILENT,
  KD_SRC_ON_OFF,
  KD_SRC_BACKLOG,
  KD_SRC_RATE
} kd_source_mode_e;

// One link's upstream queue, fed by an on-off source. Frames are generated
// lazily up to the time the ONU looks at the queue.
class kd_source;
  kd_rand          rng;
  kd_source_mode_e mode;
  int unsigned     frame_gap = 40;     // TQ between frames while on
  int unsigned     on_mean = 2000;     // TQ
  int unsigned     off_mean = 6000;    // TQ
  longint unsigned limit_bytes = 400_000;
  int unsigned     overhead = 20;      // preamble and gap per frame, bytes
  real             rate;               // rate mode, bytes per TQ with overhead

  bit              on;
  bit              started;
  bit [31:0]       next_toggle;
  bit [31:0]       next_frame;
  int unsigned     frames[$];
  longint unsigned queued;             // bytes, overhead included
  longint unsigned offered;
  longint unsigned dropped;
  real             credit;             // rate mode, bytes owed to the queue
  bit [31:0]       last_advance;

  function new(kd_rand rng, kd_source_mode_e mode);
    this.rng = rng;
    this.mode = mode;
  endfunction

  function void flush();
    frames.delete();
    queued = 0;
    started = 0;
  endfunction

  function void add_frame();
    int unsigned bytes = rng.range(64, 1518);
    offered += bytes;
    if (queued + bytes + overhead > limit_bytes) begin
      dropped += bytes;
      return;
    end
    frames.push_back(bytes);
    queued += bytes + overhead;
  endfunction

  function void advance(bit [31:0] t);
    if (mode == KD_SRC_SILENT) return;
    if (mode == KD_SRC_BACKLOG) begin
      while (queued + 1538 + overhead <= limit_bytes) add_frame();
      return;
    end
    if (mode == KD_SRC_RATE) begin
      advance_rate(t);
      return;
    end
    if (!started) begin
      started = 1;
      on = rng.chance(500);
      next_toggle = t + rng.range(1, on ? on_mean : off_mean);
      next_frame = t;
    end
    forever begin
      if (on && tdiff(next_frame, next_toggle) < 0 && tdiff(t, next_frame) >= 0) begin
        add_frame();
        next_frame += rng.range(frame_gap / 2, frame_gap * 3 / 2);
      end else if (tdiff(t, next_toggle) >= 0) begin
        on = !on;
        next_frame = next_toggle;
        next_toggle += rng.range(1, 2 * (on ? on_mean : off_mean));
      end else begin
        break;
      end
    end
  endfunction

  // Constant byte rate with random frame sizes, so the load offered over any
  // interval is exact to within one frame.
  function void advance_rate(bit [31:0] t);
    if (!started) begin
      started = 1;
      credit = -real'(rng.range(0, 1538));
      last_advance = t;
    end
    if (tdiff(t, last_advance) <= 0) return;
    credit += rate * tdiff(t, last_advance);
    last_advance = t;
    while (credit > 0) begin
      longint unsigned offered_from = offered;
      add_frame();
      credit -= real'(offered - offered_from + overhead);
    end
  endfunction

  // Sends whole frames that fit; returns the frame bytes sent.
  function longint unsigned fill(longint unsigned capacity);
    longint unsigned sent = 0;
    while (frames.size() > 0 && frames[0] + overhead <= capacity) begin
      capacity -= frames[0] + overhead;
      queued -= frames[0] + overhead;
      sent += frames[0];
      void'(frames.pop_front());
    end
    return sent;
  endfunction
endclass

// UPSTREAM ITEM
// A record that reaches the OLT at time arrival: a REPORT or REGISTER_ACK for
// s_rpt, or a burst segment for s_burst.
class kd_upstream;
  bit [31:0]  arrival;
  bit [31:0]  burst_end;
  bit [127:0] record;
  bit         injected;      // a test's fault, exempt from the receive-order check
endclass

// ONU MODEL
// The ONU clock runs one downstream delay behind the OLT, so a GATE record
// that leaves at OLT time T finds the ONU at local time T, and a transmission
// at ONU time x arrives at OLT time x + RTT.
class kd_onu;
  int              index;
  int unsigned     rtt;              // true round-trip time, TQ
  int unsigned     rtt_nominal;
  int unsigned     drift_permille;   // chance of a one-TQ step per window
  int unsigned     drift_span = 4;   // largest offset from the nominal RTT
  kd_onu_entry_t   params;
  kd_rand          rng;
  kd_source        sources[int];
  int              llids[int];
  bit              registered[int];
  longint unsigned used_bytes;
  int              late_gates;
  bit              late_ok;
  bit              idle_late;        // leave a window idle that can no longer be reached
  int unsigned     idle_parts;

  // FAULTS
  int unsigned     mute_windows;     // GATE windows left unanswered
  int unsigned     garble_windows;   // bursts received errored, REPORT lost
  int unsigned     shift_windows;    // windows sent tx_shift TQ off their start
  int              tx_shift;         // ONU transmit error, TQ
  int unsigned     answered;         // GATE windows answered
  int unsigned     overcount_windows;  // bursts whose used quanta exceed the data received
  int unsigned     overcount;          // quanta added to each of them
  bit              range_mute;       // ranging GATEs left unanswered
  int unsigned     range_nacks;      // ranging GATEs answered with a NACK
  int unsigned     range_shift_acks; // REGISTER_ACKs sent range_shift TQ off the transmit start
  int              range_shift;
  int unsigned     range_stamp_errors; // REGISTER_ACKs whose timestamp is range_stamp_error TQ early
  int unsigned     range_stamp_error;
  bit              shift_injected;   // shifted bursts may overlap their neighbours at the receiver

  // DISCOVERY
  bit              discovering;
  bit [47:0]       mac_address;
  int unsigned     skip;             // discovery windows to let pass
  int unsigned     skip_max = 3;
  int unsigned     disc_answers;
  int unsigned     disc_collisions;

  function new(int index, kd_rand rng);
    this.index = index;
    this.rng = rng;
  endfunction

  function void add_link(int link, int llid, kd_source source);
    sources[link] = source;
    llids[link] = llid;
    registered[link] = 0;
  endfunction

  function void reset();
    foreach (sources[i]) sources[i].flush();
    foreach (registered[i]) registered[i] = 0;
    rtt = rtt_nominal;
  endfunction

  function void step_drift();
    if (drift_permille == 0 || !rng.chance(drift_permille)) return;
    if (rng.chance(500) && rtt < rtt_nominal + drift_span) rtt++;
    else if (rtt > rtt_nominal - drift_span) rtt--;
  endfunction

  // Reacts to one downstream record; returns what it sends upstream.
  function void gate(bit [127:0] record, bit [31:0] now, int unsigned quanta_scale,
                     ref kd_upstream reports[$], ref kd_upstream bursts[$],
                     output longint unsigned used);
    int kind = record[`KD_G_TYPE];
    int link = record[`KD_G_LINK];
    bit bundle = record[`KD_G_BUNDLE];
    bit [31:0] start = record[`KD_G_START];
    bit [31:0] length = record[`KD_G_LENGTH];
    kd_upstream item;
    used = 0;

    if (kind == `KD_GT_REGISTER) begin
      registered[link] = 1;
      return;
    end
    if (kind != `KD_GT_GATE && kind != `KD_GT_RANGE) return;
    if (tdiff(start, now) < 0) begin
      late_gates++;
      if (idle_late) begin
        idle_parts++;
        return;
      end
      // A test that stalls m_gate past MAC_MARGIN lets the ONU answer as if on time.
      if (!late_ok) begin
        tb_error($sformatf("GATE for link %0d reached ONU %0d at %0d, after its start %0d", link, index,
                           now, start));
        return;
      end
    end
    // A follower continues the leader's burst, which cannot drift within itself.
    if (!bundle) step_drift();

    if (kind == `KD_GT_RANGE && range_mute) return;
    if (kind == `KD_GT_RANGE) begin
      if (!registered[link]) begin
        tb_error($sformatf("ranging GATE for link %0d without a REGISTER", link));
        return;
      end
      item = new();
      item.arrival = start + rtt;
      item.record = 0;
      item.record[`KD_R_TYPE] = `KD_RT_REG_ACK;
      item.record[`KD_R_LINK] = 8'(link);
      item.record[`KD_R_LLID] = 15'(llids[link]);
      item.record[`KD_R_TSTAMP] = start;
      item.record[`KD_R_RXTIME] = start + rtt;
      if (range_nacks > 0) begin
        range_nacks--;
        item.record[`KD_R_FLAG_NACK] = 1;
      end else if (range_stamp_errors > 0) begin
        range_stamp_errors--;
        item.record[`KD_R_TSTAMP] = start - range_stamp_error;
      end else if (range_shift_acks > 0) begin
        range_shift_acks--;
        item.record[`KD_R_TSTAMP] = start + range_shift;
        item.record[`KD_R_RXTIME] = start + range_shift + rtt;
        item.arrival = start + range_shift + rtt;
      end
      reports.push_back(item);
      item = new();
      item.arrival = start + rtt;
      item.burst_end = item.arrival + params.laser_on + params.sync + params.report;
      item.record = 0;
      item.record[`KD_B_TYPE] = `KD_BT_BURST;
      item.record[`KD_B_LINK] = 8'(link);
      item.record[`KD_B_START] = item.arrival;
      item.record[`KD_B_END] = item.burst_end;
      bursts.push_back(item);
      return;
    end

    if (mute_windows > 0) begin
      mute_windows--;
      return;
    end
    answered++;
    begin
      bit [31:0] overhead = bundle ? 0 : 32'(params.laser_on) + params.sync;
      int shift = 0;
      bit garble = 0;
      bit [31:0] data = length - overhead - params.report;
      bit [31:0] stamp = start + length - params.report;
      kd_source source = sources[link];
      source.advance(start + overhead);
      used = source.fill((longint'(data) << 16) / quanta_scale);
      used_bytes += used;
      source.advance(stamp);
      if (shift_windows > 0) begin
        shift_windows--;
        shift = tx_shift;
      end
      if (garble_windows > 0) begin
        garble_windows--;
        garble = 1;
      end

      item = new();
      item.arrival = stamp + rtt;
      item.record = 0;
      item.record[`KD_R_TYPE] = `KD_RT_REPORT;
      item.record[`KD_R_LINK] = 8'(link);
      item.record[`KD_R_LLID] = 15'(llids[link]);
      item.record[`KD_R_QBYTES] = 32'(source.queued);
      item.record[`KD_R_TSTAMP] = stamp;
      item.record[`KD_R_TSTAMP] = stamp + shift;
      item.record[`KD_R_RXTIME] = stamp + rtt + shift;
      item.arrival += shift;
      if (!garble) reports.push_back(item);

      item = new();
      item.arrival = start + rtt + shift;
      item.burst_end = item.arrival + length;
      item.record = 0;
      item.record[`KD_B_TYPE] = `KD_BT_BURST;
      item.record[`KD_B_CONT] = bundle;
      item.record[`KD_B_LINK] = 8'(link);
      item.record[`KD_B_USED] = 24'((used * quanta_scale) >> 16);
      if (overcount_windows > 0) begin
        overcount_windows--;
        item.record[`KD_B_USED] = 24'(data + overcount);
      end
      item.record[`KD_B_START] = item.arrival;
      item.record[`KD_B_END] = item.burst_end;
      if (garble) item.record[`KD_B_STATUS] = `KD_BS_ERROR;
      if (shift != 0 && shift_injected) item.injected = 1;
      bursts.push_back(item);
    end
  endfunction

  // Sends one part of a map window at S - RTT, with the RTT the entry
  // carries. A leader part and a continued
  // part begin with laser-on and sync, a follower's first part does not,
  // and only the last part ends with the REPORT.
  function void map_part(bit [127:0] entry, bit [31:0] now, int unsigned quanta_scale,
                         ref kd_upstream reports[$], ref kd_upstream bursts[$], output longint unsigned used);
    int link = entry[`KD_M_LINK];
    bit follower = entry[`KD_M_BUNDLE] && !entry[`KD_M_CONT];
    bit last = !entry[`KD_M_MORE];
    bit [31:0] length = entry[`KD_M_STOP] - entry[`KD_M_START];
    bit [31:0] send = entry[`KD_M_START] - entry[`KD_M_RTT];
    bit [31:0] overhead = follower ? 0 : 32'(params.laser_on) + params.sync;
    bit [31:0] closing = last ? 32'(params.report) : 0;
    bit [31:0] data;
    kd_source source = sources[link];
    kd_upstream item;
    used = 0;

    if (tdiff(send, now) < 0) begin
      late_gates++;
      idle_parts++;
      return;
    end
    if (!entry[`KD_M_BUNDLE] && !entry[`KD_M_CONT]) step_drift();
    if (mute_windows > 0) begin
      if (last) mute_windows--;
      return;
    end
    if (length < overhead + closing) begin
      tb_error($sformatf("part of link %0d is %0d TQ, below its overheads %0d", link, length, overhead + closing));
      return;
    end
    data = length - overhead - closing;
    answered++;
    source.advance(send + overhead);
    used = source.fill((longint'(data) << 16) / quanta_scale);
    used_bytes += used;

    if (last) begin
      bit [31:0] stamp = send + length - params.report;
      source.advance(stamp);
      item = new();
      item.arrival = stamp + rtt;
      item.record = 0;
      item.record[`KD_R_TYPE] = `KD_RT_REPORT;
      item.record[`KD_R_LINK] = 8'(link);
      item.record[`KD_R_LLID] = 15'(llids[link]);
      item.record[`KD_R_QBYTES] = 32'(source.queued);
      item.record[`KD_R_TSTAMP] = stamp;
      item.record[`KD_R_RXTIME] = stamp + rtt;
      reports.push_back(item);
    end

    item = new();
    item.arrival = send + rtt;
    item.burst_end = item.arrival + length;
    item.record = 0;
    item.record[`KD_B_TYPE] = `KD_BT_BURST;
    item.record[`KD_B_CONT] = follower;
    item.record[`KD_B_LINK] = 8'(link);
    item.record[`KD_B_USED] = 24'((used * quanta_scale) >> 16);
    item.record[`KD_B_START] = item.arrival;
    item.record[`KD_B_END] = item.burst_end;
    bursts.push_back(item);
  endfunction

  // Answers a discovery GATE with a REGISTER_REQ at a random offset within
  // the spread. Sends nothing while registered or skipping.
  function void discovery(bit [127:0] record, int unsigned spread, output kd_upstream request,
                          output kd_upstream segment);
    bit [31:0] send;
    bit [31:0] length = 32'(params.laser_on) + params.sync + params.report;
    request = null;
    segment = null;
    if (!discovering) return;
    if (skip > 0) begin
      skip--;
      return;
    end
    disc_answers++;
    send = record[`KD_G_START] + rng.range(0, spread);
    request = new();
    request.arrival = send + rtt + length;
    request.record = 0;
    request.record[`KD_R_TYPE] = `KD_RT_REG_REQ;
    request.record[`KD_R_MAC] = mac_address;
    request.record[`KD_R_TSTAMP] = send;
    request.record[`KD_R_RXTIME] = send + rtt;
    segment = new();
    segment.arrival = send + rtt;
    segment.burst_end = send + rtt + length;
    segment.record = 0;
    segment.record[`KD_B_TYPE] = `KD_BT_BURST;
    segment.record[`KD_B_UNKNOWN] = 1;
    segment.record[`KD_B_START] = segment.arrival;
    segment.record[`KD_B_END] = segment.burst_end;
  endfunction

  function void collided();
    disc_collisions++;
    skip = rng.range(0, skip_max);
  endfunction
endclass
