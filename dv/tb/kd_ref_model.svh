// TABLE ENTRIES
typedef struct packed {
  bit [14:0] llid;
  bit [6:0]  onu;
  bit [7:0]  weight;
  bit [23:0] f;
  bit [23:0] a;
  bit [23:0] p;
  bit        enable;
} kd_link_entry_t;

// A DEREGISTER record owed, with the ONU and LLID it must carry
typedef struct packed {
  bit [7:0]  link;
  bit [6:0]  onu;
  bit [14:0] llid;
} kd_deregister_t;

typedef struct packed {
  bit [15:0] guard;
  bit [15:0] report;
  bit [15:0] laser_on;
  bit [15:0] laser_off;
  bit [15:0] sync;
} kd_onu_entry_t;

function automatic bit [31:0] gp_mask(int index);
  case (index)
    `KD_GP_MODE:        return 32'h3;
    `KD_GP_GMAX:        return 32'hff_ffff;
    `KD_GP_BUDGET:      return 32'hff_ffff;
    `KD_GP_MIN_GRANT:   return 32'hff_ffff;
    `KD_GP_QSCALE:      return 32'h1_ffff;
    `KD_GP_LOOKAHEAD:   return 32'hffff_ffff;
    `KD_GP_MISS_LIMIT:  return 32'hff;
    `KD_GP_RETRIES:     return 32'hf;
    `KD_GP_DISC_PERIOD: return 32'hffff_ffff;
    `KD_GP_BACKOFF:     return 32'h1f;
    `KD_GP_FRAME_LEN:   return 32'hff_ffff;
    default:            return 32'hffff;
  endcase
endfunction

function automatic bit [31:0] gp_reset(int index);
  case (index)
    `KD_GP_GMAX:        return 7812;
    `KD_GP_BUDGET:      return 125000;
    `KD_GP_QSCALE:      return 3277;
    `KD_GP_GATE_LEAD:   return 256;
    `KD_GP_MAC_MARGIN:  return 64;
    `KD_GP_LOOKAHEAD:   return 262144;
    `KD_GP_RTT_MAX:     return 12500;
    `KD_GP_RX_TOL:      return 8;
    `KD_GP_DRIFT_LIMIT: return 16;
    `KD_GP_MISS_TMO:    return 1000;
    `KD_GP_MISS_LIMIT:  return 3;
    `KD_GP_RETRIES:     return 3;
    `KD_GP_DISC_OH:     return 64;
    `KD_GP_BACKOFF:     return 6;
    `KD_GP_FRAME_LEN:   return 7812;
    `KD_GP_MAP_LEAD:    return 12800;
    default:            return 0;
  endcase
endfunction

typedef class kd_table_state;

// One accepted request between the intake and its GATE record
class kd_request;
  int                link;
  int                kind;
  int unsigned       demand;
  int unsigned       grant;
  int unsigned       rtt;
  int                serial;
  int                cycle;
  bit                new_cycle;
  int                epoch;
  bit [31:0]         now_low;       // earliest possible intake clock, in TQ
  longint unsigned   intake_clock;  // s_rpt handshake clock, 0 for re-polls
  int                unserved;
  int unsigned       wanted;        // grant before the ledger
  bit                ledger_bound;
  kd_onu_entry_t     onu;           // ONU overheads of the request's epoch
  bit                after_load;    // accepted before a time load, not yet seen

  // ALLOCATION
  int                mode;
  longint unsigned   base;
  longint unsigned   excess;
  longint unsigned   weight;
  longint unsigned   levels[$];     // one per table order the intake may have seen
  longint unsigned   caps[$];       // ledger cap under the same order
  real               ideal;         // base plus the share at the exact real level
  longint unsigned   reserve;
  longint unsigned   floor_grant;     // grant without the carry, for comparison
  bit                reserve_assured;  // an unserved base holds an assured part
  longint unsigned   carry_low;     // carry before the request
  longint unsigned   carry_high;
  bit                loose;         // intake slot not visible, grant only bounded
  bit                logged;        // kept for a commit that may move it
  bit                before_point;  // a later request may be the commit point
  bit                seen;
  int unsigned       observed;
  longint unsigned   gate_clock;
  kd_table_state     saved;        // table as it was, for a commit point
  int                pending_old;   // earlier requests whose GATE had not left
  bit                served_at[`KD_NLINK];

  // REPORT AS DECIDED AT s_rpt
  bit [127:0]        record;
  bit [31:0]         window_s;
  bit [31:0]         window_e;
  int unsigned       rtt_before;
  int unsigned       demand_before;

  // RE-POLL NEXT TO A FALL OF CTRL.ENABLE
  bit [31:0]         issue_by;      // latest now at which the intake can have issued it
  bit                uncertain;     // may have been left pending by the fall
  bit                served_prior[`KD_NLINK];  // served bits before the cycle it opened
  int                cycle_prior;
  bit                idle_prior;    // taken the open due after a landing on an idle intake

  // RE-POLL RELEASE BY A RISE OF CTRL.ENABLE
  bit                in_release;    // grant held until the release's intake order is known
  int                release_index = -1;  // place in the release's round-robin order
  bit                release_late;  // a START behind a dropped window entry
  bit [31:0]         start;         // S of its window
endclass

// Level table, live bits, carries and stored demands at one request
class kd_table_state;
  longint unsigned demand[`KD_NLINK];
  longint unsigned weight[`KD_NLINK];
  longint unsigned base[`KD_NLINK];
  bit              live[`KD_NLINK];
  longint unsigned carry_low[`KD_NLINK];
  longint unsigned carry_high[`KD_NLINK];
  int unsigned     stored[`KD_NLINK];
endclass

// A table write whose place among the s_rpt requests is not visible
class kd_table_write;
  int              link;
  longint unsigned demand;
  longint unsigned weight;
  longint unsigned base;
  longint unsigned old_demand;
  longint unsigned old_weight;
  longint unsigned old_base;
  bit              old_live;
  bit              live;
  int              left;          // later requests that may still precede it
endclass

// Global values of one epoch and the span of now in which they can have
// been active. A commit lands between the last COMMIT_STATUS read that shows
// the old epoch and the first that shows the new one, so both ends of the
// span are bounds, not clocks.
class kd_value_set;
  bit [31:0] p[`KD_NGP];
  int        epoch;
  bit [31:0] from;
  bit [31:0] to;
  bit        open_from;   // active since reset or the last time load
  bit        open_to;  // still active, or its commit is still pending

  function kd_value_set copy();
    kd_value_set c = new();
    c.p = p;
    c.epoch = epoch;
    c.from = from;
    c.to = to;
    c.open_from = open_from;
    c.open_to = open_to;
    return c;
  endfunction
endclass

// One placed window as seen on m_gate
class kd_window;
  int              kind;
  int              link;
  int              onu;
  int              llid;
  int              serial;
  bit              bundle;
  bit [31:0]       start;
  bit [31:0]       length;
  bit [31:0]       s;
  bit [31:0]       e;
  int unsigned     grant;
  int unsigned     rtt;
  bit [31:0]       now_low;
  bit [31:0]       now_high;
  bit [31:0]       presented;
  int              cycle;
  int unsigned     used_bytes;
  int unsigned     quanta;         // data quanta G of a GATE window
  bit              start_by_sei;
  bit              own_onu;        // a ranging window's frozen overheads
  kd_onu_entry_t   onu_entry;
  kd_request       request;
  kd_value_set     sets[$];        // values of the epochs its placement clock can lie in
  bit              sets_final;     // taken once no commit was pending

  // FRAMED BUILD
  kd_window        parts[$];      // map entries of the window, in order
  bit              more;
  bit              cont;
  longint unsigned header_clock;  // presentation of the header of the map that holds it
  longint unsigned entry_clock;
  int unsigned     entry_rtt;     // RTT the map entry carries
endclass

// Values one ranging attempt runs on, frozen when its REGISTER is taken
class kd_range_set;
  bit [31:0]     rtt_min;
  bit [31:0]     rtt_max;
  bit [31:0]     tolerance;
  bit [31:0]     timeout;
  kd_onu_entry_t onu;

  function bit same(kd_range_set other);
    return rtt_min == other.rtt_min && rtt_max == other.rtt_max && tolerance == other.tolerance &&
        timeout == other.timeout && onu == other.onu;
  endfunction

  function bit [31:0] length();
    return 32'(onu.laser_on) + onu.sync + (rtt_max - rtt_min) + onu.report;
  endfunction
endclass

class kd_ref_model;
  // PARAMETERS, SHADOW AND ACTIVE
  bit [31:0]       gp_shadow[`KD_NGP];
  bit [31:0]       gp_active[`KD_NGP];
  kd_link_entry_t  link_shadow[`KD_NLINK];
  kd_link_entry_t  link_active[`KD_NLINK];
  bit              link_dirty[`KD_NLINK];
  kd_onu_entry_t   onu_shadow[`KD_NONU];
  kd_onu_entry_t   onu_active[`KD_NONU];
  bit              enable;
  int              epoch;

  // LINK STATE
  int              state[`KD_NLINK];
  bit              blocked[`KD_NONU];
  bit              busy[`KD_NLINK];
  bit              awaiting[`KD_NLINK];
  int              serial[`KD_NLINK];
  int unsigned     rtt[`KD_NLINK];
  int unsigned     demand[`KD_NLINK];
  bit [31:0]       window_s[`KD_NLINK];
  bit [31:0]       window_e[`KD_NLINK];
  longint unsigned carry[`KD_NLINK];       // lowest carry the link may hold
  longint unsigned carry_high[`KD_NLINK];  // highest, equal to carry once exact
  longint unsigned carry_max = (64'd1 << 24) - 1;  // 8 integer and 16 fraction bits
  kd_request       inflight[`KD_NLINK];
  int              last_request_cycle[`KD_NLINK];

  // LEVEL TABLE
  kd_level_model   level_table;
  bit              live[`KD_NLINK];
  kd_table_write   floating[$];
  int              float_depth = 2;
  bit              replaying;
  kd_request       deferred[$];      // GATEs seen while a commit may still move them
  int unsigned     grants_checked;
  int unsigned     grants_loose;
  int unsigned     grants_ordered;   // matched only under the later table order
  int unsigned     ledger_binds_reserve;
  int unsigned     ledger_binds_assured;
  int unsigned     ledger_cut_max;    // largest cut of a wanted grant
  int unsigned     ledger_cut_base;   // cuts below the request's base
  int unsigned     old_epoch_overlaps;  // old-epoch GATEs still queued at a commit point
  kd_request       hold_request;     // request released at the last commit point
  longint unsigned fair_from_cycle = 64'hffff_ffff;
  longint unsigned fair_to_cycle;
  longint unsigned fair_granted[`KD_NLINK];
  real             fair_ideal[`KD_NLINK];
  longint unsigned fair_floor[`KD_NLINK];   // the same grants rounded down without a carry
  int unsigned     fair_requests;

  // POLLING CYCLE AND LEDGER
  bit              served[`KD_NLINK];
  int              cycle;
  bit              idle_landed;        // the next granting request opens a cycle if any link is served
  int unsigned     ledger;
  int unsigned     cycle_sum[int];
  int unsigned     cycle_budget[int];  // B of the epoch of each cycle

  // TIMELINE
  bit [31:0]       sei;
  bit              tail_valid;
  int              tail_onu;
  bit [31:0]       tail_end;
  bit [31:0]       leader_deadline;        // with the highest MAC_MARGIN of the leader's placement
  bit [31:0]       leader_deadline_high;   // with the lowest
  bit [31:0]       leader_presented;
  bit              last_grant_valid;
  int              last_grant_onu;

  // SPACING BOUND
  // A cancelled window stays counted in the block but never shows on m_gate,
  // so for eight placements after one the bound held here can be lower than
  // the block's.
  bit [31:0]       spacing_reach_low[$];   // latest E + T up to each of the last eight windows, lowest T
  bit [31:0]       spacing_reach_high[$];  // the same with the highest T that can apply
  int unsigned     spacing_loose;      // placements left whose bound may rest on an unseen window
  int unsigned     spacing_starts;     // leader starts set by the bound
  int unsigned     spacing_leaders;    // bundle candidates placed as leaders because of the bound
  int unsigned     spacing_parts;      // later parts of split windows moved past the frame end by the bound
  int unsigned     spacing_unsure;     // starts taken from the block while the bound was uncertain

  // RANGING
  int              range_link;
  int              range_attempts;
  bit              range_register_seen;
  bit              range_window_valid;
  bit [31:0]       range_s;
  bit [31:0]       range_e;
  bit [31:0]       range_low;
  bit [6:0]        range_onu;      // carried by the attempt's REGISTER
  bit [14:0]       range_llid;
  bit              range_quitting; // given up, DEREGISTER waiting for CTRL.ENABLE
  // A commit that lands between the REGISTER's placement and its presentation
  // is not visible, so both value sets stay candidates until the ranging
  // window's length tells them apart.
  kd_range_set     range_sets[$];
  bit [31:0]       gp_before[`KD_NGP];
  kd_onu_entry_t   onu_before[`KD_NONU];
  bit              landed;
  bit [31:0]       landed_now;
  int unsigned     range_land_slack = 100;  // TQ from a landing to the REGISTER that may predate it
  int unsigned     range_ambiguous;         // attempts that started with two candidate sets
  int unsigned     range_acks_failed;
  int unsigned     range_timeouts;
  // A time load up to answer_meet clocks after a REGISTER_ACK's transfer
  // comes first, so an answer to the placed window waits out those clocks.
  int unsigned     answer_meet = 3;
  bit [127:0]      answers[$];
  bit [31:0]       answers_now[$];
  longint unsigned answers_clock[$];
  longint unsigned answer_clock;         // s_rpt transfer of the last REGISTER_ACK
  int unsigned     answers_seen;
  int unsigned     answers_met;          // dropped by a load that came first

  // DISCOVERY
  // The last discovery window is taken from m_gate, a few clocks after its placement,
  // so a REGISTER_REQ that arrives between the two is judged against the one before.
  bit              disc_valid;
  bit [31:0]       disc_s;
  bit [31:0]       disc_e;
  bit [31:0]       disc_last_now;
  // Windows whose REGISTER_REQs can still arrive, oldest first
  bit [31:0]       disc_open_s[$];
  bit [31:0]       disc_open_e[$];          // E + RX_TOLERANCE
  bit [31:0]       disc_open_leave[$];      // E + RX_TOLERANCE + RTT_MAX
`ifdef KD_DISC_OPEN
  int unsigned     disc_open_depth = `KD_DISC_OPEN;
`else
  int unsigned     disc_open_depth = 8;     // KD_DISC_OPEN, for an RTL that does not define it yet
`endif
  int unsigned     disc_open_max;
  int unsigned     disc_older;              // REGISTER_REQs taken by a window older than the last
  bit [31:0]       disc_gone_s[$];          // windows that have left, for late REGISTER_REQs
  bit [31:0]       disc_gone_e[$];
  bit [31:0]       disc_gone_at[$];
  bit              track_regf;              // keep the expected registration FIFO
  bit [127:0]      regf[$];
  int unsigned     regf_max;

  // COMMIT IN FLIGHT
  bit              commit_open;
  bit [31:0]       land_low;        // now before the last status read that showed the old epoch
  bit [31:0]       land_high;       // now after the first that showed the new one
  bit              land_seen;
  int unsigned     load_serial;     // time loads so far, to discard bounds taken across one
  kd_value_set     epochs[$];       // value sets of the latest epochs, oldest first
  int unsigned     epoch_pairs;     // windows judged with the values of two epochs
  int              commit_cycle;
  kd_request       commit_log[$];
  int              commit_cycles_max;

  // CANCELS, TIME LOAD, DRAIN
  int              unseen_windows;   // cancelled windows that may still hold timeline space
  kd_request       stale[int];       // presented at a time load, leaves on the old timeline
  int              place_slack = 2;
  int              ledger_binds;
  int              ledger_bind_cycle;
  int              deregisters_due;    // DEREGISTERs taken by the discovery unit
  bit [127:0]      early_deregister[$];
  bit              drained[`KD_NLINK];  // drain finished, DEREGISTER not yet taken
  kd_deregister_t  owed[$];

  // COUNTERS AND EVENTS
  int unsigned     count[`KD_NCNT];
  bit [31:0]       events[$];
  int              two_cycle_misses;
  bit              reports_held;     // the MAC holds REPORTs back

  // BURST MONITOR
  int unsigned     miss[`KD_NLINK];
  int              retire_pending[`KD_NLINK];  // serial of a RETIRE waiting for enable, or -1
  int              cancel_pending[`KD_NLINK];  // serial of a CANCEL waiting for enable, or -1
  bit              cancel_closed[`KD_NLINK];   // its window's token closed while it waited
  int              presented_link = -1;        // GATE on m_gate not yet taken
  int unsigned     retires_served;
  int unsigned     block_cancels;
  bit              retire_wait;      // REPORTs can be lost, so an awaiting link waits for its retirement
  int              repoll_last;      // link of the last re-poll the intake took, where its round-robin resumes
  bit [31:0]       last_now;
  int              evt_fill = -1;    // event FIFO occupancy while software reads none, or -1

  // ENABLE EDGES
  // The intake issues one record every 16 clocks at worst, alternating with
  // s_rpt, so the k-th re-poll of a release is issued within about 6k TQ.
  int unsigned     repoll_slack_tq = 16;
  int unsigned     release_step_tq = 6;
  int unsigned     release_slack;
  int unsigned     settle_tq = 1000;   // a re-poll issued before the fall shows its GATE by then
  bit [31:0]       fall_now;
  int unsigned     uncertain_repolls;
  int unsigned     repolls_left;       // given up as left pending by a fall
  int unsigned     repolls_kept;       // shown issued by their GATE after a fall
  kd_request       last_accepted;

  // RE-POLL RELEASE
  // The requests taken from a rise until every released re-poll has shown
  // its GATE are logged, and their grants wait for the intake order.
  kd_request       release_log[$];
  bit              release_open;
  bit              releasing;          // inside release_repolls
  int              release_head = -1;  // log entries up to the last released GATE, or -1
  int unsigned     release_unseen;     // released re-polls without a GATE
  int unsigned     release_count;
  kd_table_state   release_saved;
  bit              release_served[`KD_NLINK];
  int              release_cycle;
  bit              release_idle_landed;
  int unsigned     release_ledger;
  int unsigned     releases_replayed;
  int unsigned     releases_abandoned;
  int unsigned     release_reports;    // REPORTs taken between two released re-polls
  int unsigned     release_moved;      // grants that differ from those of the model's first order

  // STATISTICS
  kd_stat_model    stat;

  function new();
    level_table = new();
    stat = new();
    reset();
  endfunction

  function void reset();
    foreach (gp_shadow[i]) begin
      gp_shadow[i] = gp_reset(i);
      gp_active[i] = gp_reset(i);
    end
    foreach (link_dirty[i]) begin
      link_dirty[i] = 0;
      state[i] = `KD_ST_FREE;
      busy[i] = 0;
      awaiting[i] = 0;
      serial[i] = 0;
      rtt[i] = 0;
      demand[i] = 0;
      carry[i] = 0;
      carry_high[i] = 0;
      live[i] = 0;
      fair_granted[i] = 0;
      fair_ideal[i] = 0;
      fair_floor[i] = 0;
      inflight[i] = null;
      served[i] = 0;
      last_request_cycle[i] = 0;
    end
    foreach (blocked[i]) blocked[i] = 0;
    enable = 0;
    epoch = 0;
    cycle = 0;
    idle_landed = 0;
    ledger = 0;
    cycle_sum.delete();
    cycle_budget.delete();
    sei = 0;
    tail_valid = 0;
    last_grant_valid = 0;
    spacing_reach_low.delete();
    spacing_reach_high.delete();
    spacing_loose = 0;
    range_link = -1;
    range_register_seen = 0;
    range_window_valid = 0;
    answers.delete();
    answers_now.delete();
    answers_clock.delete();
    disc_valid = 0;
    disc_last_now = 0;
    disc_open_s.delete();
    disc_open_e.delete();
    disc_open_leave.delete();
    disc_gone_s.delete();
    disc_gone_e.delete();
    disc_gone_at.delete();
    regf.delete();
    range_sets.delete();
    landed = 0;
    epochs_restart();
    foreach (count[i]) count[i] = 0;
    events.delete();
    two_cycle_misses = 0;
    commit_open = 0;
    commit_log.delete();
    unseen_windows = 0;
    stale.delete();
    ledger_binds = 0;
    ledger_bind_cycle = -1;
    deregisters_due = 0;
    early_deregister.delete();
    owed.delete();
    foreach (drained[i]) drained[i] = 0;
    range_quitting = 0;
    level_table.reset();
    floating.delete();
    deferred.delete();
    replaying = 0;
    hold_request = null;
    foreach (miss[i]) begin
      miss[i] = 0;
      retire_pending[i] = -1;
      cancel_pending[i] = -1;
      cancel_closed[i] = 0;
    end
    presented_link = -1;
    repoll_last = `KD_NLINK - 1;
    uncertain_repolls = 0;
    last_accepted = null;
    release_log.delete();
    release_open = 0;
    releasing = 0;
    stat.reset();
  endfunction

  function bit [31:0] gp(int index);
    return gp_active[index];
  endfunction

  function bit link_is_active(int link);
    return state[link] == `KD_ST_ACTIVE && !blocked[link_active[link].onu];
  endfunction

  function int active_links();
    int n = 0;
    foreach (state[i]) if (link_is_active(i)) n++;
    return n;
  endfunction

  function void bump(int index);
    if (count[index] != 32'hffff_ffff) count[index]++;
  endfunction

  function void push_event(int code, int info, int id);
    bit [31:0] word = 0;
    if (evt_fill >= 0) begin
      // software reads no event, so the FIFO fills and the rest are lost
      if (evt_fill >= `KD_EVT_DEPTH) bump(`KD_C_EVT_OVF);
      else evt_fill++;
    end
    word[`KD_EV_CODE] = 4'(code);
    word[`KD_EV_INFO] = 16'(info);
    word[`KD_EV_ID] = 8'(id);
    events.push_back(word);
  endfunction

  // COMMIT VALIDATION
  function int validate();
    longint unsigned base_sum = 0;
    longint unsigned limited_sum = 0;
    longint unsigned span;
    bit [31:0] p[`KD_NGP] = gp_shadow;
    bit tiered = p[`KD_GP_MODE] == `KD_MODE_TIERED;

    if (p[`KD_GP_MODE] == 3) return `KD_CE_MODE;
    if (p[`KD_GP_RTT_MIN] > p[`KD_GP_RTT_MAX]) return `KD_CE_RTT_RANGE;
    if (p[`KD_GP_GMAX] > p[`KD_GP_BUDGET]) return `KD_CE_GMAX;
    if (p[`KD_GP_MAC_MARGIN] + `KD_TL_OUT_LAT_TQ > p[`KD_GP_GATE_LEAD]) return `KD_CE_MARGIN;
    foreach (link_shadow[i])
      if (link_shadow[i].enable && link_shadow[i].weight == 0) return `KD_CE_WEIGHT;
    if (tiered)
      foreach (link_shadow[i])
        if (link_shadow[i].enable && link_shadow[i].p != 0 &&
            longint'(link_shadow[i].f) + link_shadow[i].a > link_shadow[i].p)
          return `KD_CE_FA_PEAK;
    foreach (link_shadow[i])
      if (state[i] != `KD_ST_FREE &&
          (link_shadow[i].onu != link_active[i].onu || link_shadow[i].llid != link_active[i].llid))
        return `KD_CE_REBIND;
    foreach (link_shadow[i])
      if (state[i] == `KD_ST_DRAINING && link_shadow[i].enable) return `KD_CE_DRAINING;

    span = p[`KD_GP_BUDGET];
    foreach (link_shadow[i]) begin
      kd_onu_entry_t o;
      longint unsigned fa;
      if (!link_shadow[i].enable) continue;
      fa = tiered ? longint'(link_shadow[i].f) + link_shadow[i].a : 0;
      base_sum += umax(fa, p[`KD_GP_MIN_GRANT]);
      limited_sum += umax(p[`KD_GP_GMAX], p[`KD_GP_MIN_GRANT]);
      o = onu_shadow[link_shadow[i].onu];
      span += longint'(o.laser_on) + o.sync + o.report + o.laser_off + o.guard;
    end
    if (base_sum > p[`KD_GP_BUDGET]) return `KD_CE_BASE_SUM;
    if (p[`KD_GP_MODE] == `KD_MODE_LIMITED && limited_sum > p[`KD_GP_BUDGET])
      return `KD_CE_LIMITED_SUM;
    if (p[`KD_GP_DISC_PERIOD] != 0)
      span += longint'(p[`KD_GP_RTT_MAX]) - p[`KD_GP_RTT_MIN] + p[`KD_GP_DISC_OH] + p[`KD_GP_DISC_SPREAD];
    if (longint'(p[`KD_GP_LOOKAHEAD]) < longint'(p[`KD_GP_GATE_LEAD]) + p[`KD_GP_RTT_MAX] + span)
      return `KD_CE_LOOKAHEAD;
    if (framed_build && p[`KD_GP_MAP_LEAD] < longint'(p[`KD_GP_RTT_MAX]) + p[`KD_GP_MAC_MARGIN] + 16)
      return `KD_CE_MAP_LEAD;
    if (framed_build && p[`KD_GP_FRAME_LEN] < `KD_FRAME_LEN_MIN) return `KD_CE_FRAME_LEN;
    return `KD_CE_NONE;
  endfunction

  // COMMIT LANDING
  function void apply_commit(bit [31:0] now);
    kd_value_set next = new();
    gp_before = gp_active;
    onu_before = onu_active;
    landed = 1;
    landed_now = now;
    gp_active = gp_shadow;
    foreach (link_shadow[i]) begin
      link_active[i] = link_shadow[i];
      link_dirty[i] = 0;
    end
    onu_active = onu_shadow;
    epoch = (epoch + 1) % 256;
    epochs[$].to = land_seen ? land_high : now;
    epochs[$].open_to = 0;
    next.p = gp_active;
    next.epoch = epoch;
    next.from = land_low;
    next.open_to = 1;
    epochs.push_back(next);
    // A window is checked only near its start, which can lie thousands of TQ
    // after its placement, so the history covers many commits.
    if (epochs.size() > 64) void'(epochs.pop_front());
    bump(`KD_C_COMMIT);
    foreach (state[i]) begin
      if (link_active[i].enable && state[i] == `KD_ST_FREE) begin
        state[i] = `KD_ST_RANGING;
        carry[i] = 0;
        carry_high[i] = 0;
      end else if (!link_active[i].enable && state[i] != `KD_ST_FREE) begin
        state[i] = `KD_ST_DRAINING;
        drain_check(i);
      end
    end
    // a link removed between attempts gets no retry
    if (range_link >= 0 && state[range_link] != `KD_ST_RANGING && !range_quitting && !range_register_seen &&
        !range_window_valid)
      range_link = -1;
    range_next(now);
  endfunction

  // VALUES BY EPOCH
  function void epochs_restart();
    kd_value_set active = new();
    active.p = gp_active;
    active.epoch = epoch;
    active.open_from = 1;
    active.open_to = 1;
    epochs.delete();
    epochs.push_back(active);
  endfunction

  // Value sets that can have been active at some clock in [low, high], each
  // with its span cut to that interval. A pending commit adds the shadow
  // values from its write on. With one commit near the interval these are
  // the sets of the two epochs around it.
  function void sets_in(bit [31:0] low, bit [31:0] high, ref kd_value_set sets[$]);
    kd_value_set all[$] = epochs;
    sets.delete();
    if (commit_open) begin
      kd_value_set pending = new();
      pending.p = gp_shadow;
      pending.epoch = (epoch + 1) % 256;
      pending.from = land_low;
      pending.open_to = 1;
      all.push_back(pending);
    end
    foreach (all[i]) begin
      kd_value_set cut;
      if (!all[i].open_from && tdiff(all[i].from, high) > 0) continue;
      if (!all[i].open_to && tdiff(all[i].to, low) < 0) continue;
      cut = all[i].copy();
      if (all[i].open_from || tdiff(all[i].from, low) < 0) cut.from = low;
      if (all[i].open_to || tdiff(all[i].to, high) > 0) cut.to = high;
      cut.open_from = 0;
      cut.open_to = 0;
      sets.push_back(cut);
    end
    // an interval before the oldest set kept is judged with that set
    if (sets.size() == 0) begin
      kd_value_set oldest = all[0].copy();
      oldest.from = low;
      oldest.to = high;
      oldest.open_from = 0;
      oldest.open_to = 0;
      sets.push_back(oldest);
    end
  endfunction

  // The sets of window w's placement, taken from its intake and GATE unless
  // the scoreboard has already chosen them. A commit lands only once no
  // request of an older epoch than the current one waits for the timeline,
  // so a GATE window is placed in its request's epoch or the next one.
  // Sets taken while a commit is pending are taken again once it has landed.
  function void placement_sets(kd_window w);
    kd_value_set found[$];
    if (w.sets_final) return;
    sets_in(w.now_low - place_slack, w.now_high + place_slack, found);
    if (w.request != null) begin
      kd_value_set kept[$];
      foreach (found[i])
        if (found[i].epoch == w.request.epoch || found[i].epoch == (w.request.epoch + 1) % 256)
          kept.push_back(found[i]);
      if (kept.size() == 0) begin
        string met = "";
        foreach (found[i]) met = {met, $sformatf(" %0d [%0d, %0d]", found[i].epoch, found[i].from, found[i].to)};
        tb_error($sformatf("window of link %0d: no value set of epoch %0d or the next meets [%0d, %0d], only%s",
                           w.link, w.request.epoch, w.now_low, w.now_high, met));
      end else begin
        found = kept;
      end
    end
    w.sets = found;
    w.sets_final = !commit_open;
    if (w.sets_final && found.size() > 1) epoch_pairs++;
  endfunction

  function bit [31:0] placed_low(kd_window w, int index);
    placement_sets(w);
    placed_low = w.sets[0].p[index];
    foreach (w.sets[i]) if (w.sets[i].p[index] < placed_low) placed_low = w.sets[i].p[index];
  endfunction

  function bit [31:0] placed_high(kd_window w, int index);
    placement_sets(w);
    placed_high = w.sets[0].p[index];
    foreach (w.sets[i]) if (w.sets[i].p[index] > placed_high) placed_high = w.sets[i].p[index];
  endfunction

  // Whether start s can have been set by t + RTT, with the GATE_LEAD of one
  // set and a placement clock inside that set's span and before high.
  function bit placed_by_lead(kd_window w, bit [31:0] s, bit [31:0] high, int slack);
    placement_sets(w);
    foreach (w.sets[i]) begin
      bit [31:0] placed = s - w.rtt - w.sets[i].p[`KD_GP_GATE_LEAD];
      bit [31:0] latest = (tdiff(w.sets[i].to, high) < 0) ? w.sets[i].to : high;
      if (tdiff(placed, w.sets[i].from) >= -slack && tdiff(placed, latest) <= slack) return 1;
    end
    return 0;
  endfunction

  // DRAIN AND DEREGISTER
  // A finished drain leaves the link DRAINING until the discovery unit takes
  // its DEREGISTER, which it does only while CTRL.ENABLE is 1. The take comes
  // a few clocks after the drain or the rise, and the model frees the link at
  // once, so a status read or commit check within those clocks is not judged.
  function void drain_check(int link);
    if (state[link] != `KD_ST_DRAINING || busy[link] || awaiting[link] || drained[link]) return;
    drained[link] = 1;
    owe_deregister(link, link_active[link].onu, link_active[link].llid);
    if (enable) drain_free(link);
  endfunction

  function void drain_free(int link);
    drained[link] = 0;
    state[link] = `KD_ST_FREE;
    push_event(`KD_EVC_DRAIN_DONE, 0, link);
    bump(`KD_C_DRAIN_DONE);
    deregisters_due++;
  endfunction

  function void owe_deregister(int link, bit [6:0] onu, bit [14:0] llid);
    kd_deregister_t d;
    d.link = 8'(link);
    d.onu = onu;
    d.llid = llid;
    owed.push_back(d);
  endfunction

  // The rise lets every waiting DEREGISTER go, the ranging unit's included.
  function void deregisters_released(bit [31:0] now);
    foreach (drained[i]) if (drained[i]) drain_free(i);
    if (range_quitting) range_give_up(now);
  endfunction

  // COMMIT WITH TRAFFIC
  // The commit lands at the first request that opens a cycle after it is
  // written, and software sees the landing a few clocks later. The model
  // keeps the requests accepted in between and, at the landing, moves the
  // ones from the opening request on to the new epoch.
  function void commit_begin(bit [31:0] now);
    release_abandon("commit");
    commit_open = 1;
    land_low = now;
    land_seen = 0;
    commit_cycle = cycle;
    commit_log.delete();
  endfunction

  function void deregister(bit [127:0] record, bit [31:0] now);
    int link = record[`KD_G_LINK];
    int found[$];
    if (state[link] == `KD_ST_DRAINING && inflight[link] != null) void'(vanish(link, now));
    if (state[link] != `KD_ST_FREE)
      tb_error($sformatf("DEREGISTER for link %0d in state %0d", link, state[link]));
    found = owed.find_first_index(d) with (d.link == link);
    if (found.size() == 0) begin
      tb_error($sformatf("DEREGISTER for link %0d, which owes none", link));
      return;
    end
    if (record[`KD_G_LLID] != owed[found[0]].llid || record[`KD_G_ONU] != owed[found[0]].onu)
      tb_error($sformatf("DEREGISTER for link %0d carries LLID 0x%0x ONU %0d, expected LLID 0x%0x ONU %0d", link,
                         record[`KD_G_LLID], record[`KD_G_ONU], owed[found[0]].llid, owed[found[0]].onu));
    owed.delete(found[0]);
  endfunction

  function void commit_land(bit [31:0] now);
    int first = commit_log.size();
    int unsigned run = 0;
    bit [31:0] old_gp[`KD_NGP] = gp_active;
    kd_table_state saved = null;
    commit_open = 0;
    // The held request was taken before the swap, so a request that opened a
    // cycle after the first read showing the new epoch is not the commit point.
    for (int i = commit_log.size() - 1; i >= 0; i--)
      if (commit_log[i].new_cycle && (!land_seen || tdiff(commit_log[i].now_low, land_high) <= place_slack)) begin
        first = i;
        break;
      end
    if (cycle - commit_cycle > commit_cycles_max) commit_cycles_max = cycle - commit_cycle;
    hold_request = null;
    if (first == commit_log.size()) begin
      // No request was held, so the commit landed on an idle intake and the
      // next granting request opens a cycle if any link is served. Requests
      // logged before software saw the landing are taken as earlier than it,
      // as their epoch is.
      if (commit_log.size() > 0)
        tb_info($sformatf("%0d requests taken between the commit and its idle landing count as before it",
                          commit_log.size()));
      idle_landed = 1;
      foreach (deferred[i]) begin
        string error = grant_seen(deferred[i], deferred[i].observed);
        if (error != "") tb_error(error);
      end
      deferred.delete();
    end else begin
      hold_request = commit_log[first];
      saved = hold_request.saved;
      old_epoch_overlaps += hold_request.pending_old;
      restore(saved);
    end
    apply_commit(now);
    // Table writes of unknown order before the landing are settled by the
    // replay, because the commit-point table requests go first.
    floating.delete();
    replaying = 1;
    rederive(saved);
    for (int i = first; i < commit_log.size(); i++) begin
      kd_request r = commit_log[i];
      r.epoch = epoch;
      r.onu = onu_active[link_active[r.link].onu];
      if (r.kind == `KD_KIND_REPORT && !decide_again(r, i, now)) begin
        cycle_sum[r.cycle] -= r.grant;
        r.grant = 0;
        continue;
      end
      if (state[r.link] == `KD_ST_DRAINING && inflight[r.link] == r) begin
        // the held request is checked again and closes the token instead
        cycle_sum[r.cycle] -= r.grant;
        r.grant = 0;
        busy[r.link] = 0;
        inflight[r.link] = null;
        drain_check(r.link);
        continue;
      end
      cycle_sum[r.cycle] -= r.grant;
      allocate(r, run, r.new_cycle || i == first);
      run = ledger;
      cycle_sum[r.cycle] += r.grant;
      if (r.seen) begin
        string error = grant_seen(r, r.observed);
        if (error != "") tb_error(error);
      end
    end
    replaying = 0;
    deferred.delete();
    commit_log.delete();
    foreach (early_deregister[i]) deregister(early_deregister[i], now);
    early_deregister.delete();
    if (old_gp[`KD_GP_MODE] != gp_active[`KD_GP_MODE]) tb_info("commit changed the mode");
  endfunction

  // GATEs of requests before the last possible commit point are checked at
  // once, and a new possible commit point takes a copy of the level_table.
  function void commit_point(kd_request r);
    foreach (deferred[i]) begin
      string error = grant_seen(deferred[i], deferred[i].observed);
      if (error != "") tb_error(error);
    end
    deferred.delete();
    foreach (commit_log[i]) commit_log[i].before_point = 1;
    r.saved = snapshot();
    r.pending_old = 0;
    foreach (inflight[i]) if (inflight[i] != null) r.pending_old++;
  endfunction

  // CANCEL AND TIME LOAD
  // A cancelled GATE or one discarded by a time load never shows on m_gate.
  // The model learns of it when the link's next GATE carries a later serial,
  // or when the link drains, and then replays the re-poll.
  function kd_request vanish(int link, bit [31:0] now);
    kd_request r = inflight[link];
    kd_request next;
    if (r == null) return null;
    if (r.in_release) release_abandon("cancelled GATE");
    if (r.uncertain) begin
      r.uncertain = 0;
      uncertain_repolls--;
      repolls_kept++;
    end
    serial[link] = r.serial;
    busy[link] = 0;
    inflight[link] = null;
    if (r.after_load) begin
      if (!link_is_active(link)) return null;
      demand[link] = 0;
      bump(`KD_C_REPOLL);
      next = accept(link, `KD_KIND_START, r.now_low, 0);
      return next;
    end
    tb_info($sformatf("GATE of link %0d serial %0d was cancelled, seen at %0d", link, r.serial, now));
    stat.late_requests++;
    count_cancel(r);
    if (state[link] == `KD_ST_DRAINING) begin
      bump(`KD_C_REPOLL);
      drain_check(link);
      return null;
    end
    if (!link_is_active(link)) return null;
    bump(`KD_C_REPOLL);
    // The CANCEL is accepted at an intake slot the model does not see, so its
    // grant is only bounded and its carry becomes a range.
    next = accept(link, `KD_KIND_CANCEL, r.now_low, 0);
    next.loose = 1;
    return next;
  endfunction

  // A cancelled window is counted, never shows on m_gate, and gives its grant
  // back to the ledger of its own cycle.
  function void count_cancel(kd_request r);
    bump(`KD_C_GATE_CANCEL);
    unseen_windows++;
    spacing_loose = 8;
    if (r.cycle == cycle) begin
      ledger = (ledger > r.grant) ? ledger - r.grant : 0;
      cycle_sum[r.cycle] -= r.grant;
    end
  endfunction

  // Returns the request whose serial the GATE carries, replaying vanished ones.
  function kd_request match_gate(int link, int gate_serial, bit [31:0] now);
    kd_request r = inflight[link];
    repeat (4) begin
      if (r == null || r.serial == gate_serial) return r;
      r = vanish(link, now);
    end
    return r;
  endfunction

  // SEI keeps its distance ahead of now across the load. Windows placed and
  // discarded in the queue moved it further than the model sees, so one gap
  // before the first window after the load is allowed.
  function void time_load(bit [31:0] now, int presented_link, bit [31:0] old_now);
    release_abandon("time load");
    disc_open_s.delete();
    disc_open_e.delete();
    disc_open_leave.delete();
    sei = now + ((tdiff(sei, old_now) > 0) ? sei - old_now : 0);
    tail_valid = 0;
    spacing_reach_low.delete();
    spacing_reach_high.delete();
    spacing_loose = 0;
    unseen_windows = 1;
    disc_last_now = now;
    // spans before the load are on the old time base
    epochs_restart();
    land_low = now;
    land_seen = 0;
    load_serial++;
    // every load fails a ranging attempt that has started, also one that keeps now
    if (range_link >= 0 && (range_register_seen || range_window_valid))
      range_failed(now);
    // A load during a backoff ends it, and the retry is placed on the new time base.
    else if (range_link >= 0)
      range_low = now;
    stat.restart();
    bump(`KD_C_TIME_LOAD);
    foreach (state[i]) begin
      awaiting[i] = 0;
      if (cancel_pending[i] >= 0) cancel_closed[i] = 1;
      drain_check(i);
      if (inflight[i] != null) begin
        if (i == presented_link) begin
          // the presented window took its serial when it was placed
          stale[i] = inflight[i];
          serial[i] = inflight[i].serial;
          inflight[i] = null;
          busy[i] = 0;
        end else begin
          inflight[i].after_load = 1;
          inflight[i].now_low = now;
          continue;
        end
      end
      // pending re-polls wait while CTRL.ENABLE is 0, and the rise sets every START again
      if (enable && link_is_active(i)) begin
        demand[i] = 0;
        bump(`KD_C_REPOLL);
        void'(accept(i, `KD_KIND_START, now, 0));
      end
    end
  endfunction

  // INTAKE
  // Returns the counter index that the record moves, or -1 for a record
  // handed to ranging.
  function int report(bit [127:0] record, bit [31:0] now, longint unsigned clock,
                      output kd_request request);
    int kind = record[`KD_R_TYPE];
    int link = record[`KD_R_LINK];
    bit [31:0] stamp = record[`KD_R_TSTAMP];
    bit [31:0] receive = record[`KD_R_RXTIME];
    bit [31:0] measured = receive - stamp;
    int tolerance = gp(`KD_GP_RX_TOL);
    int unsigned rtt_before;
    int unsigned demand_before;
    longint unsigned quanta;

    request = null;
    if (kind == `KD_RT_REG_REQ) begin
      bump(`KD_C_REG_REQ);
      disc_expire(now);
      if ($signed(measured) < 0) bump(`KD_C_DROP_MALF);
      else if (gp(`KD_GP_DISC_PERIOD) != 0 && !disc_taken(receive)) bump(`KD_C_DROP_WINDOW);
      else if (track_regf) begin
        regf.push_back(record);
        if (regf.size() > regf_max) regf_max = regf.size();
        if (regf.size() >= `KD_REGF_DEPTH) tb_error("registration FIFO filled up, software reads too slowly");
      end
      return -1;
    end
    if (kind == `KD_RT_REG_ACK) begin
      range_answer(record, now, clock);
      return -1;
    end
    if (kind != `KD_RT_REPORT || link >= `KD_NLINK) begin
      bump(`KD_C_DROP_MALF);
      return `KD_C_DROP_MALF;
    end
    if (!enable) begin
      bump(`KD_C_DROP_DISABLE);
      return `KD_C_DROP_DISABLE;
    end
    if (!(link_is_active(link) || state[link] == `KD_ST_DRAINING)) begin
      bump(`KD_C_DROP_STATE);
      return `KD_C_DROP_STATE;
    end
    if (record[`KD_R_LLID] != link_active[link].llid) begin
      bump(`KD_C_DROP_LLID);
      return `KD_C_DROP_LLID;
    end
    if (!awaiting[link]) begin
      bump(`KD_C_DROP_TOKEN);
      return `KD_C_DROP_TOKEN;
    end
    if (tdiff(receive, window_s[link] - tolerance) < 0 || tdiff(receive, window_e[link] + tolerance) > 0) begin
      bump(`KD_C_DROP_WINDOW);
      return `KD_C_DROP_WINDOW;
    end
    if (state[link] == `KD_ST_DRAINING) begin
      awaiting[link] = 0;
      bump(`KD_C_RPT_ACCEPT);
      drain_check(link);
      return `KD_C_RPT_ACCEPT;
    end
    if (((measured > rtt[link]) ? measured - rtt[link] : rtt[link] - measured) > gp(`KD_GP_DRIFT_LIMIT)) begin
      state[link] = `KD_ST_QUARANTINED;
      awaiting[link] = 0;
      push_event(`KD_EVC_QUARANTINE, measured[15:0], link);
      bump(`KD_C_DROP_DRIFT);
      range_next(now);
      zero_entry(link);
      return `KD_C_DROP_DRIFT;
    end

    rtt_before = rtt[link];
    demand_before = demand[link];
    rtt[link] = (measured > 32'hffff) ? 32'hffff : measured;
    quanta = quanta_of(record[`KD_R_QBYTES], gp(`KD_GP_QSCALE));
    if (quanta > 24'hff_ffff) begin
      quanta = 24'hff_ffff;
      bump(`KD_C_QUEUE_SAT);
    end
    demand[link] = quanta;
    awaiting[link] = 0;
    bump(`KD_C_RPT_ACCEPT);
    request = accept(link, `KD_KIND_REPORT, now, clock);
    request.record = record;
    request.window_s = window_s[link];
    request.window_e = window_e[link];
    request.rtt_before = rtt_before;
    request.demand_before = demand_before;
    // the commit-point table requests see the demand from before this REPORT
    if (request.saved != null) request.saved.stored[link] = demand_before;
    return `KD_C_RPT_ACCEPT;
  endfunction

  function longint unsigned quanta_of(bit [31:0] bytes, bit [31:0] scale);
    return (longint'(bytes) * scale + 65535) >> 16;
  endfunction

  // RELEASE OF A HELD REPORT
  // A REPORT accepted at s_rpt under the old values is decided again with the
  // new ones: window, DRAINING, drift, then conversion. The LLID and token
  // need no second check, because a commit that rebinds a link that is not
  // FREE fails and a commit leaves the token alone. Returns 0 when the REPORT
  // is dropped and gives no grant.
  function bit decide_again(kd_request r, int index, bit [31:0] now);
    int link = r.link;
    bit [31:0] stamp = r.record[`KD_R_TSTAMP];
    bit [31:0] receive = r.record[`KD_R_RXTIME];
    bit [31:0] measured = receive - stamp;
    int tolerance = gp(`KD_GP_RX_TOL);
    bit owner = inflight[link] == r;
    bit last = 1;
    bit drifted;
    longint unsigned old_quanta;
    longint unsigned quanta;

    for (int i = index + 1; i < commit_log.size(); i++) if (commit_log[i].link == link) last = 0;

    if (tdiff(receive, r.window_s - tolerance) < 0 || tdiff(receive, r.window_e + tolerance) > 0) begin
      tb_info($sformatf("link %0d REPORT at %0d leaves [%0d, %0d] at RX_TOLERANCE %0d after the commit",
                        link, receive, r.window_s, r.window_e, tolerance));
      if (r.seen) tb_error($sformatf("link %0d GATE for a REPORT that the release drops as DROP_WINDOW", link));
      count[`KD_C_RPT_ACCEPT]--;
      bump(`KD_C_DROP_WINDOW);
      if (owner) begin
        rtt[link] = r.rtt_before;
        demand[link] = r.demand_before;
        awaiting[link] = 1;
        busy[link] = 0;
        inflight[link] = null;
      end
      return 0;
    end

    if (state[link] == `KD_ST_DRAINING) begin
      if (owner) begin
        rtt[link] = r.rtt_before;
        demand[link] = r.demand_before;
      end
      return 1;
    end

    drifted = ((measured > r.rtt_before) ? measured - r.rtt_before : r.rtt_before - measured) > gp(`KD_GP_DRIFT_LIMIT);
    if (drifted) begin
      tb_info($sformatf("link %0d REPORT measures %0d against RTT %0d, beyond DRIFT_LIMIT %0d after the commit",
                        link, measured, r.rtt_before, gp(`KD_GP_DRIFT_LIMIT)));
      if (r.seen) tb_error($sformatf("link %0d GATE for a REPORT that the release drops as DROP_DRIFT", link));
      count[`KD_C_RPT_ACCEPT]--;
      bump(`KD_C_DROP_DRIFT);
      if (owner) begin
        rtt[link] = r.rtt_before;
        demand[link] = r.demand_before;
        busy[link] = 0;
        inflight[link] = null;
        state[link] = `KD_ST_QUARANTINED;
        awaiting[link] = 0;
        push_event(`KD_EVC_QUARANTINE, measured[15:0], link);
        range_next(now);
        zero_entry(link);
      end
      return 0;
    end

    old_quanta = quanta_of(r.record[`KD_R_QBYTES], gp_before[`KD_GP_QSCALE]);
    quanta = quanta_of(r.record[`KD_R_QBYTES], gp(`KD_GP_QSCALE));
    if (old_quanta > 24'hff_ffff) count[`KD_C_QUEUE_SAT]--;
    if (quanta > 24'hff_ffff) begin
      quanta = 24'hff_ffff;
      bump(`KD_C_QUEUE_SAT);
    end
    r.demand = quanta;
    if (last) demand[link] = quanta;
    return 1;
  endfunction

  // Re-polls take effect at the clock the model learns of them. The intake
  // order against s_rpt is not visible, which only matters to the ledger and
  // cycle count, and both have slack in limited mode.
  function kd_request repoll(int link, int kind, bit [31:0] now);
    if (kind == `KD_KIND_START) begin
      if (!link_is_active(link) || busy[link] || awaiting[link]) return null;
      demand[link] = 0;
    end
    bump(`KD_C_REPOLL);
    return accept(link, kind, now, 0);
  endfunction

  function kd_request accept(int link, int kind, bit [31:0] now, longint unsigned clock);
    kd_request request = new();
    int unserved = 0;

    request.new_cycle = opens_cycle(link);
    request.cycle_prior = cycle;
    request.idle_prior = idle_landed;
    idle_landed = 0;
    if (request.new_cycle) begin
      request.served_prior = served;
      cycle++;
      foreach (served[i]) served[i] = 0;
      check_two_cycles();
    end
    served[link] = 1;
    foreach (served[i]) if (i != link && !served[i] && link_is_active(i)) unserved++;

    request.link = link;
    request.kind = kind;
    request.demand = demand[link];
    request.rtt = rtt[link];
    request.serial = (serial[link] + 1) % 256;
    request.cycle = cycle;
    request.epoch = epoch;
    request.now_low = now;
    request.intake_clock = clock;
    request.unserved = unserved;
    request.onu = onu_active[link_active[link].onu];
    if (clock == 0) request.issue_by = now + repoll_slack_tq + release_slack;
    last_accepted = request;
    if (release_open) begin
      request.in_release = 1;
      if (releasing) begin
        request.release_index = release_count++;
        release_unseen++;
      end
      release_log.push_back(request);
    end
    stat.request(now, clock != 0, request.new_cycle);
    if (commit_open && request.new_cycle) commit_point(request);
    allocate(request, ledger, request.new_cycle);
    if (commit_open) begin
      request.logged = 1;
      commit_log.push_back(request);
    end
    busy[link] = 1;
    inflight[link] = request;
    last_request_cycle[link] = cycle;
    cycle_sum[cycle] += request.grant;
    return request;
  endfunction

  // A granting request opens a cycle when its own link is served, and the
  // first one after a landing on an idle intake also when any other is.
  function bit opens_cycle(int link);
    if (served[link]) return 1;
    if (idle_landed) foreach (served[i]) if (served[i]) return 1;
    return 0;
  endfunction

  // A link whose REPORT the MAC holds back cannot be polled, so it is not
  // counted as skipped while the hold lasts.
  function void check_two_cycles();
    foreach (state[i])
      if (reports_held && awaiting[i]) last_request_cycle[i] = cycle;
      else if (retire_wait && awaiting[i] && tdiff(last_now, window_e[i] + gp(`KD_GP_MISS_TMO)) <= 0)
        last_request_cycle[i] = cycle;
      else if (link_is_active(i) && cycle - last_request_cycle[i] > 2) begin
        two_cycle_misses++;
        tb_error($sformatf("link %0d not granted since cycle %0d, now cycle %0d", i,
                           last_request_cycle[i], cycle));
      end
  endfunction

  // ALLOCATION
  function longint unsigned base_of(int link, longint unsigned r);
    longint unsigned fixed = 0;
    longint unsigned assured = 0;
    if (gp(`KD_GP_MODE) == `KD_MODE_TIERED) begin
      fixed = link_active[link].f;
      assured = umin((r > fixed) ? r - fixed : 0, link_active[link].a);
    end
    return umax(fixed + assured, gp(`KD_GP_MIN_GRANT));
  endfunction

  function longint unsigned excess_of(int link, longint unsigned r);
    longint unsigned capped = r;
    longint unsigned base = base_of(link, r);
    if (gp(`KD_GP_MODE) == `KD_MODE_TIERED && link_active[link].p != 0)
      capped = umin(r, link_active[link].p);
    return (capped > base) ? capped - base : 0;
  endfunction

  // Largest level with 16 fraction bits such that sum(min(D, w * L)) <= X over
  // the active links' last demands. Returns all ones when every excess demand
  // fits. The grant path uses the level table instead.
  function longint unsigned water_level(longint unsigned excess_budget);
    longint unsigned total = 0;
    longint unsigned low = 0;
    longint unsigned high = 64'd1 << 42;
    foreach (state[i]) if (link_is_active(i)) total += excess_of(i, demand[i]);
    if (total <= excess_budget) return 64'hffff_ffff_ffff_ffff;
    while (low < high) begin
      longint unsigned middle = (low + high + 1) >> 1;
      longint unsigned used = 0;
      foreach (state[i])
        if (link_is_active(i)) begin
          longint unsigned d = excess_of(i, demand[i]) << 16;
          used += umin(d, longint'(link_active[i].weight) * middle);
        end
      if (used <= (excess_budget << 16)) low = middle;
      else high = middle - 1;
    end
    return low;
  endfunction

  // LEVEL TABLE ENTRIES
  // An entry is derived with the values of the current epoch. A link that is
  // not active gets a zero entry and loses its live bit.
  function void write_entry(int link, longint unsigned r);
    if (!link_is_active(link)) begin
      level_table.write(link, 0, 0, 0);
      live[link] = 0;
      return;
    end
    level_table.write(link, excess_of(link, r), link_active[link].weight, base_of(link, r));
    live[link] = 1;
  endfunction

  function kd_table_write entry_change(int link);
    kd_table_write change = new();
    change.link = link;
    change.old_demand = level_table.demand[link];
    change.old_weight = level_table.weight[link];
    change.old_base = level_table.base[link];
    change.old_live = live[link];
    return change;
  endfunction

  function void entry_done(kd_table_write change);
    change.demand = level_table.demand[change.link];
    change.weight = level_table.weight[change.link];
    change.base = level_table.base[change.link];
    change.live = live[change.link];
    change.left = float_depth;
    if (!replaying) floating.push_back(change);
  endfunction

  // A live link that is no longer active and not busy gets a zero entry from
  // a table request of the intake.
  function void zero_entry(int link);
    kd_table_write change;
    if (!live[link] || link_is_active(link) || busy[link]) return;
    release_abandon("zeroing table request");
    change = entry_change(link);
    level_table.write(link, 0, 0, 0);
    live[link] = 0;
    entry_done(change);
  endfunction

  // Every live link is derived again from its stored demand at a commit point.
  // Rewriting an entry whose inputs did not change gives the same entry, so
  // the model does not need to know which entries the commit touched.
  function void rederive(kd_table_state from);
    foreach (live[i])
      if (from == null ? live[i] : from.live[i]) write_entry(i, (from == null) ? demand[i] : from.stored[i]);
  endfunction

  function kd_table_state snapshot();
    kd_table_state s = new();
    foreach (live[i]) begin
      s.demand[i] = level_table.demand[i];
      s.weight[i] = level_table.weight[i];
      s.base[i] = level_table.base[i];
      s.live[i] = live[i];
      s.carry_low[i] = carry[i];
      s.carry_high[i] = carry_high[i];
      s.stored[i] = demand[i];
    end
    return s;
  endfunction

  function void restore(kd_table_state s);
    foreach (live[i]) begin
      level_table.demand[i] = s.demand[i];
      level_table.weight[i] = s.weight[i];
      level_table.base[i] = s.base[i];
      live[i] = s.live[i];
      carry[i] = s.carry_low[i];
      carry_high[i] = s.carry_high[i];
    end
  endfunction

  // TABLE ORDERS
  // A START is known when its REGISTER_ACK passes s_rpt, and a zero entry when
  // the REPORT that quarantined the link does. The intake serves both a few
  // clocks later, round-robin with s_rpt, so up to float_depth later s_rpt
  // requests may see the table without them. The model writes them at once
  // and accepts, for each later request, the grant of either order. Every
  // other request is checked against one order only.
  function void revert_floating(int link);
    for (int i = floating.size() - 1; i >= 0; i--)
      if (floating[i].link != link) begin
        level_table.write(floating[i].link, floating[i].old_demand, floating[i].old_weight, floating[i].old_base);
        live[floating[i].link] = floating[i].old_live;
      end
  endfunction

  function void apply_floating(int link);
    foreach (floating[i])
      if (floating[i].link != link) begin
        level_table.write(floating[i].link, floating[i].demand, floating[i].weight, floating[i].base);
        live[floating[i].link] = floating[i].live;
      end
  endfunction

  function void age_floating();
    for (int i = floating.size() - 1; i >= 0; i--)
      if (--floating[i].left <= 0) floating.delete(i);
  endfunction

  // Level, exact real level and ledger cap for the table as it stands.
  function void add_view(kd_request r, int unsigned used, ref bit served_now[`KD_NLINK]);
    longint unsigned budget = gp(`KD_GP_BUDGET);
    longint unsigned reserve = 0;
    longint unsigned level = level_table.level(budget);
    bit assured = 0;
    r.levels.push_back(level);
    if (r.mode == `KD_MODE_TIERED) begin
      foreach (live[i])
        if (i != r.link && live[i] && !served_now[i]) begin
          reserve += level_table.base[i];
          if (level_table.base[i] > umax(link_active[i].f, gp(`KD_GP_MIN_GRANT))) assured = 1;
        end
    end else begin
      reserve = longint'(r.unserved) * gp(`KD_GP_MIN_GRANT);
    end
    r.caps.push_back((budget > used + reserve) ? budget - used - reserve : 0);
    if (r.caps.size() == 1) begin
      r.ideal = r.base + real_share(r, level, budget);
      r.reserve = reserve;
      r.reserve_assured = assured;
    end
  endfunction

  // Share at the exact level, which the level code rounds down to 2^-16.
  function real real_share(kd_request r, longint unsigned level, longint unsigned budget);
    real room = real'(level_table.excess(budget));
    real weights = 0;
    real exact;
    if (r.mode == `KD_MODE_LIMITED) return 0;
    if (level == 64'(`KD_LEVEL_INF)) return r.excess;
    foreach (live[i])
      if (level_table.weight[i] != 0) begin
        if ((level_table.demand[i] << 16) <= level_table.weight[i] * level) room -= level_table.demand[i];
        else weights += level_table.weight[i];
      end
    exact = (weights > 0) ? room / weights : 0;
    if (exact < level / 65536.0) exact = level / 65536.0;
    if (exact > (level + 1) / 65536.0) exact = (level + 1) / 65536.0;
    return (r.weight * exact < r.excess) ? r.weight * exact : r.excess;
  endfunction

  function longint unsigned share_of(longint unsigned level, longint unsigned weight, longint unsigned excess,
                                     longint unsigned carry_in);
    longint unsigned product;
    if (level == 64'(`KD_LEVEL_INF)) return excess;
    product = weight * level + carry_in;
    return umin(product >> 16, excess);
  endfunction

  // The carry keeps what the share left behind after the ledger, so a
  // quantum the ledger trims stays owed to the link.
  function longint unsigned carry_of(longint unsigned level, longint unsigned weight, longint unsigned excess,
                                     longint unsigned carry_in, longint unsigned base, longint unsigned grant);
    longint unsigned product;
    longint unsigned given = (grant > base) ? grant - base : 0;
    if (level == 64'(`KD_LEVEL_INF)) return 0;
    product = weight * level + carry_in;
    if ((product >> 16) >= excess) return 0;
    return umin(product - (given << 16), carry_max);
  endfunction

  // Writes the request's own entry, then finds its grant under every table
  // order that the intake may have used.
  function void allocate(kd_request r, int unsigned used, bit new_cycle);
    kd_table_write change;
    bit served_now[`KD_NLINK] = served;
    if (replaying) served_now = r.served_at;
    else r.served_at = served;
    if (new_cycle) used = 0;

    r.mode = gp(`KD_GP_MODE);
    cycle_budget[r.cycle] = gp(`KD_GP_BUDGET);
    r.base = base_of(r.link, r.demand);
    r.excess = excess_of(r.link, r.demand);
    r.weight = link_active[r.link].weight;
    r.carry_low = carry[r.link];
    r.carry_high = carry_high[r.link];
    r.levels.delete();
    r.caps.delete();
    change = entry_change(r.link);
    write_entry(r.link, r.demand);
    for (int i = floating.size() - 1; i >= 0; i--) if (floating[i].link == r.link) floating.delete(i);

    add_view(r, used, served_now);
    if (!replaying && floating.size() > 0) begin
      revert_floating(r.link);
      add_view(r, used, served_now);
      apply_floating(r.link);
      age_floating();
    end
    if (r.kind == `KD_KIND_START && !replaying) entry_done(change);

    if (r.mode == `KD_MODE_LIMITED) begin
      r.wanted = umax(umin(r.demand, gp(`KD_GP_GMAX)), gp(`KD_GP_MIN_GRANT));
      r.ideal = r.wanted;
      r.floor_grant = umin(r.wanted, r.caps[0]);
    end else begin
      r.floor_grant = umin(r.base + share_of(r.levels[0], r.weight, r.excess, 0), r.caps[0]);
      r.wanted = r.base + share_of(r.levels[0], r.weight, r.excess, r.carry_low);
    end
    r.grant = umin(r.wanted, r.caps[0]);
    if (r.mode != `KD_MODE_LIMITED) begin
      carry[r.link] = carry_of(r.levels[0], r.weight, r.excess, r.carry_low, r.base, r.grant);
      carry_high[r.link] = carry[r.link];
      if (r.carry_low != r.carry_high) begin
        carry[r.link] = 0;
        carry_high[r.link] = carry_max;
      end
    end
    r.ledger_bound = r.wanted > r.caps[0];
    if (r.ledger_bound) begin
      ledger_binds++;
      ledger_bind_cycle = r.cycle;
      if (r.reserve > 0) ledger_binds_reserve++;
      if (r.reserve_assured) ledger_binds_assured++;
      if (r.wanted - r.grant > ledger_cut_max) ledger_cut_max = r.wanted - r.grant;
      if (r.grant < r.base && r.mode != `KD_MODE_LIMITED) ledger_cut_base++;
    end
    ledger = used + r.grant;
  endfunction

  // GRANT CHECK
  // Called with the grant a GATE carries. The carry may be known only as a
  // range after a loose grant, so every carry in the range
  // and every table order is tried, and the range is narrowed to the carries
  // that give the observed grant.
  function string grant_seen(kd_request r, int unsigned g);
    longint unsigned low = 64'hffff_ffff;
    longint unsigned high = 0;
    bit match = 0;
    bit later_only = 1;
    string expected = "";

    grants_checked++;
    foreach (r.levels[k]) begin
      longint unsigned cap = r.caps[k];
      if (r.mode == `KD_MODE_LIMITED) begin
        if (umin(r.wanted, cap) == g) begin
          match = 1;
          if (k == 0) later_only = 0;
        end
        low = carry[r.link];
        high = carry_high[r.link];
      end else if (r.loose) begin
        if (g >= umin(r.base, cap) && g <= umin(r.base + r.excess, cap)) begin
          match = 1;
          if (k == 0) later_only = 0;
          low = 0;
          high = (g == r.base + r.excess) ? umax(high, 0) : carry_max;
        end
      end else if (r.levels[k] == 64'(`KD_LEVEL_INF)) begin
        if (umin(r.base + r.excess, cap) == g) begin
          match = 1;
          if (k == 0) later_only = 0;
          low = 0;
        end
      end else begin
        longint unsigned product_low = r.weight * r.levels[k] + r.carry_low;
        longint unsigned product_high = r.weight * r.levels[k] + r.carry_high;
        longint unsigned given = (g > r.base) ? g - r.base : 0;
        for (longint unsigned q = product_low >> 16; q <= product_high >> 16; q++) begin
          longint unsigned from = umax(product_low, q << 16);
          longint unsigned to = umin(product_high, (q << 16) + 16'hffff);
          longint unsigned share = umin(q, r.excess);
          if (umin(r.base + share, cap) != g) continue;
          match = 1;
          if (k == 0) later_only = 0;
          if (q < r.excess) begin
            low = umin(low, umin(from - (given << 16), carry_max));
            high = umax(high, umin(to - (given << 16), carry_max));
          end else begin
            low = 0;
          end
        end
      end
      expected = {expected, $sformatf(" %0d", umin(r.wanted, cap))};
    end
    if (!match)
      return $sformatf("link %0d %s request grants %0d, model expects%s (level %0d, base %0d, excess %0d, carry %0d to %0d)",
                       r.link, kind_name(r.kind), g, expected, r.levels[0], r.base, r.excess,
                       r.carry_low, r.carry_high);

    if (r.loose) grants_loose++;
    if (later_only) grants_ordered++;
    if (r.mode != `KD_MODE_LIMITED) begin
      carry[r.link] = (low > high) ? 0 : low;
      carry_high[r.link] = (low > high) ? 0 : high;
    end
    if (g != r.grant) begin
      if (r.cycle == cycle) ledger = ledger + g - r.grant;
      cycle_sum[r.cycle] = cycle_sum[r.cycle] + g - r.grant;
      r.grant = g;
    end
    if (r.cycle >= fair_from_cycle && r.cycle < fair_to_cycle) begin
      fair_granted[r.link] += g;
      fair_ideal[r.link] += r.ideal;
      fair_floor[r.link] += r.floor_grant;
      fair_requests++;
    end
    return "";
  endfunction

  function string kind_name(int kind);
    case (kind)
      `KD_KIND_REPORT: return "REPORT";
      `KD_KIND_RETIRE: return "RETIRE";
      `KD_KIND_CANCEL: return "CANCEL";
      default:         return "START";
    endcase
  endfunction

  // Checks the grant now, or after the commit in progress when the commit
  // may still move the request to the new epoch.
  function string gate_grant(kd_request r, int unsigned g, longint unsigned clock);
    r.seen = 1;
    r.observed = g;
    r.gate_clock = clock;
    if (r.in_release) return "";
    if (commit_open && r.logged && !r.before_point) begin
      deferred.push_back(r);
      return "";
    end
    return grant_seen(r, g);
  endfunction

  // PLACEMENT
  // Called when a GATE record leaves. Opens the token that the next REPORT closes.
  function void gate_sent(kd_window window);
    int link = window.link;
    if (inflight[link] != null && inflight[link].uncertain) begin
      inflight[link].uncertain = 0;
      uncertain_repolls--;
      repolls_kept++;
    end
    busy[link] = 0;
    awaiting[link] = 1;
    serial[link] = window.serial;
    window_s[link] = window.s;
    window_e[link] = window.e;
    inflight[link] = null;
    if (window.request != null && window.request.in_release) release_seen(window.request, window.s);
  endfunction

  // SPACING BOUND
  // RX_TOLERANCE of the placement clock, from the window's placement sets
  function void spacing_tolerance(kd_window w, output int unsigned low, output int unsigned high);
    low = placed_low(w, `KD_GP_RX_TOL);
    high = placed_high(w, `KD_GP_RX_TOL);
  endfunction

  // Returns whether the model holds a bound for window w, and its lowest and
  // highest value. The block's bound is exactly the model's when sure is set.
  // Without sure it is at least low whenever the model holds one, and may
  // exist when the model holds none.
  function bit spacing_bound(kd_window w, output bit [31:0] low, output bit [31:0] high, output bit sure);
    int unsigned tolerance_low;
    int unsigned tolerance_high;
    bit held = spacing_reach_low.size() >= 8 && tdiff(w.now_high, spacing_reach_low[0]) < (1 << 30);
    spacing_tolerance(w, tolerance_low, tolerance_high);
    low = spacing_reach_low.size() > 0 ? spacing_reach_low[0] + tolerance_low + 1 : 0;
    high = spacing_reach_high.size() > 0 ? spacing_reach_high[0] + tolerance_high + 1 : 0;
    sure = spacing_loose == 0 && (!held || low == high);
    return held;
  endfunction

  // Enters window w, or a part of it ending at e, with the reach E + T carried
  // forward from the window before when that one reaches further.
  function void spacing_enter(kd_window w, bit [31:0] e);
    int unsigned tolerance_low;
    int unsigned tolerance_high;
    bit [31:0] low;
    bit [31:0] high;
    spacing_tolerance(w, tolerance_low, tolerance_high);
    low = e + tolerance_low;
    high = e + tolerance_high;
    if (spacing_reach_low.size() > 0 && tdiff(spacing_reach_low[$], low) > 0) low = spacing_reach_low[$];
    if (spacing_reach_high.size() > 0 && tdiff(spacing_reach_high[$], high) > 0) high = spacing_reach_high[$];
    spacing_reach_low.push_back(low);
    spacing_reach_high.push_back(high);
    if (spacing_reach_low.size() > 8) void'(spacing_reach_low.pop_front());
    if (spacing_reach_high.size() > 8) void'(spacing_reach_high.pop_front());
    if (spacing_loose > 0) spacing_loose--;
  endfunction

  // Checks one window against the timeline rule, in placement order.
  // The placement clock t = now + GATE_LEAD is not visible. It lies between
  // the request's intake and the GATE's handshake, so a start that SEI, the
  // spacing bound or the bundle tail sets is predicted exactly, and a start
  // set by t + RTT is only checked to have S - RTT - GATE_LEAD inside that
  // interval. The model then continues from the observed S. Follower
  // decisions are judged the same way.
  function string place(kd_window w);
    kd_onu_entry_t o = (w.request != null) ? w.request.onu : w.own_onu ? w.onu_entry : onu_active[w.onu];
    int slack = place_slack;
    bit [31:0] lead = placed_low(w, `KD_GP_GATE_LEAD);
    bit [31:0] lead_high = placed_high(w, `KD_GP_GATE_LEAD);
    bit [31:0] earliest = w.now_low + lead + w.rtt;
    bit [31:0] latest = w.now_high + lead_high + w.rtt;
    bit [31:0] bound;
    bit [31:0] bound_high;
    bit bound_sure;
    bit bounded = spacing_bound(w, bound, bound_high, bound_sure);
    bit candidate = w.kind == `KD_GT_GATE && last_grant_valid && last_grant_onu == w.onu;
    bit tail_ok = tail_valid && tail_onu == w.onu;
    bit tail_spaced = !bounded || tdiff(tail_end, bound) >= 0;
    bit tail_spaced_all = bound_sure && (!bounded || tdiff(tail_end, bound_high) >= 0);
    bit leader_any = tdiff(w.now_high, leader_presented) >= 0 ||
                     tdiff(leader_deadline_high, w.now_low + `KD_TL_OUT_LAT_TQ) >= 0;
    bit leader_all = tdiff(w.now_low, leader_presented) >= 0 ||
                     tdiff(leader_deadline, w.now_high + `KD_TL_OUT_LAT_TQ) >= 0;
    bit reachable = candidate && tail_ok && tdiff(tail_end, earliest) >= 0 && leader_any;
    bit possible = reachable && tail_spaced;
    bit forced = candidate && tail_ok && tdiff(tail_end, latest) >= 0 && leader_all && tail_spaced_all;
    bit [31:0] floor = (bounded && tdiff(bound, sei) > 0) ? bound : sei;
    bit [31:0] expected_length;
    bit timeline_set;
    string error = "";

    if (w.request != null) w.grant = w.request.in_release ? w.request.observed : w.request.grant;
    // a discovery window pays no ONU overheads
    if (w.kind == `KD_GT_DISC) o = '{default: 0};
    if (w.bundle) begin
      if (reachable && !tail_spaced)
        error = $sformatf("follower on a tail that ends at %0d, before the spacing bound %0d", tail_end, bound);
      else if (!possible)
        error = "bundle follower flag where the follower conditions cannot hold";
      else if (w.s != tail_end)
        error = $sformatf("follower starts at %0d, tail ends at %0d", w.s, tail_end);
      expected_length = w.grant + o.report;
      timeline_set = 1;
    end else begin
      timeline_set = 0;
      if (forced)
        error = $sformatf("leader where a follower was due (tail end %0d)", tail_end);
      else if (tdiff(w.s, sei) < 0)
        error = $sformatf("start %0d before SEI %0d", w.s, sei);
      else if (bounded && tdiff(w.s, bound) < 0)
        error = $sformatf("start %0d before the spacing bound %0d (reach %0d)", w.s, bound, spacing_reach_low[0]);
      else if (unseen_windows > 0 && tdiff(w.s, floor) > 0 && tdiff(w.s - w.rtt - lead_high, w.now_high) > slack) begin
        // space left by a cancelled window that was not reclaimed
        unseen_windows--;
        sei = w.s;
        timeline_set = 1;
      end
      else if (w.s == floor && tdiff(floor, earliest) < 0)
        error = $sformatf("start %0d at %s, but now + GATE_LEAD + RTT was at least %0d", w.s,
                          w.s == sei ? "SEI" : "the spacing bound", earliest);
      else if (w.s == floor)
        timeline_set = 1;
      else begin
        bit [31:0] placed = w.s - w.rtt - lead;
        if (placed_by_lead(w, w.s, w.now_high, slack)) begin
          // set by t + RTT
        end else if (!bound_sure && tdiff(w.s, floor) > 0 &&
                     (spacing_loose > 0 || (bounded && tdiff(w.s, bound_high) <= 0))) begin
          // a bound the model cannot pin down
          spacing_unsure++;
          timeline_set = 1;
        end else begin
          error = $sformatf("start %0d needs placement at %0d, outside [%0d, %0d] (SEI %0d, spacing bound %0s)",
                            w.s, placed, w.now_low, w.now_high, sei, bounded ? $sformatf("%0d", bound) : "none");
        end
      end
      if (bounded && w.s == bound && tdiff(bound, sei) > 0) spacing_starts++;
      if (reachable && !tail_spaced) spacing_leaders++;
      expected_length = 32'(o.laser_on) + o.sync + w.grant + o.report;
    end
    w.start_by_sei = timeline_set;
    if (error == "" && w.length != expected_length)
      error = $sformatf("length %0d, expected %0d (grant %0d)", w.length, expected_length, w.grant);
    if (error == "" && timeline_set && tdiff(w.s - placed_high(w, `KD_GP_LOOKAHEAD), w.now_high) > slack)
      error = $sformatf("start %0d placed more than LOOKAHEAD ahead of %0d", w.s, w.now_high);

    sei = w.e + o.laser_off + o.guard;
    tail_valid = w.kind == `KD_GT_GATE;
    tail_onu = w.onu;
    tail_end = w.e;
    spacing_enter(w, w.e);
    // the deadline takes the MAC_MARGIN of the leader's own placement
    if (!w.bundle) begin
      leader_deadline = w.s - w.rtt - placed_high(w, `KD_GP_MAC_MARGIN);
      leader_deadline_high = w.s - w.rtt - placed_low(w, `KD_GP_MAC_MARGIN);
      leader_presented = w.presented;
    end
    if (w.kind == `KD_GT_GATE) begin
      last_grant_valid = 1;
      last_grant_onu = w.onu;
    end
    return error;
  endfunction

  // DISCOVERY WINDOW TABLE
  // An entry keeps E + RX_TOLERANCE and E + RX_TOLERANCE + RTT_MAX with the
  // values of its placement, and leaves once now passes the second.
  function void disc_expire(bit [31:0] now);
    while (disc_open_leave.size() > 0 && tdiff(now, disc_open_leave[0]) > 0) begin
      disc_gone_s.push_back(disc_open_s.pop_front());
      disc_gone_e.push_back(disc_open_e.pop_front());
      disc_gone_at.push_back(disc_open_leave.pop_front());
      if (disc_gone_s.size() > 16) begin
        void'(disc_gone_s.pop_front());
        void'(disc_gone_e.pop_front());
        void'(disc_gone_at.pop_front());
      end
    end
  endfunction

  function bit disc_taken(bit [31:0] receive);
    foreach (disc_open_s[i])
      if (tdiff(receive, disc_open_s[i]) >= 0 && tdiff(receive, disc_open_e[i]) <= 0) begin
        if (i != disc_open_s.size() - 1) disc_older++;
        return 1;
      end
    return 0;
  endfunction

  // A window seen on m_gate was placed no later than now, and every window
  // still in the table now was in it then, so the table must have had room.
  function void disc_place(bit [31:0] s, bit [31:0] e, bit [31:0] now, bit [31:0] tolerance, bit [31:0] rtt_max);
    disc_expire(now);
    if (disc_open_s.size() >= disc_open_depth)
      tb_error($sformatf("discovery window at %0d placed while %0d windows were open", s, disc_open_s.size()));
    disc_open_s.push_back(s);
    disc_open_e.push_back(e + tolerance);
    disc_open_leave.push_back(e + tolerance + rtt_max);
    if (disc_open_s.size() > disc_open_max) disc_open_max = disc_open_s.size();
  endfunction

  // RANGING VALUE SETS
  function kd_range_set range_set(bit [31:0] p[`KD_NGP], kd_onu_entry_t o);
    kd_range_set v = new();
    v.rtt_min = p[`KD_GP_RTT_MIN];
    v.rtt_max = p[`KD_GP_RTT_MAX];
    v.tolerance = p[`KD_GP_RX_TOL];
    v.timeout = p[`KD_GP_MISS_TMO];
    v.onu = o;
    return v;
  endfunction

  // Called when the attempt's REGISTER is presented.
  function void range_freeze(int link, bit [31:0] now);
    int o = link_active[link].onu;
    range_onu = link_active[link].onu;
    range_llid = link_active[link].llid;
    range_sets.delete();
    range_sets.push_back(range_set(gp_active, onu_active[o]));
    if (commit_open) range_sets.push_back(range_set(gp_shadow, onu_shadow[o]));
    else if (landed && tdiff(now, landed_now) <= int'(range_land_slack))
      range_sets.push_back(range_set(gp_before, onu_before[o]));
    if (range_sets.size() > 1 && range_sets[0].same(range_sets[1])) void'(range_sets.pop_back());
    if (range_sets.size() > 1) range_ambiguous++;
  endfunction

  // Keeps the sets that size the ranging window seen, and in the framed build
  // give the RTT its map entry carries, and returns the one used.
  function kd_range_set range_resolve(bit [31:0] length, int link, bit has_rtt = 0, bit [31:0] rtt = 0);
    kd_range_set kept[$];
    if (range_sets.size() == 0) range_sets.push_back(range_set(gp_active, onu_active[link_active[link].onu]));
    foreach (range_sets[i])
      if (range_sets[i].length() == length && (!has_rtt || range_sets[i].rtt_min == rtt)) kept.push_back(range_sets[i]);
    if (kept.size() == 0) begin
      tb_error($sformatf("ranging window of link %0d is %0d TQ%s, expected %0d TQ%s", link, length,
                         has_rtt ? $sformatf(" with RTT %0d", rtt) : "", range_sets[0].length(),
                         has_rtt ? $sformatf(" with the frozen RTT_MIN %0d", range_sets[0].rtt_min) : ""));
      kept.push_back(range_sets[0]);
    end
    if (kept.size() > 1 && !kept[0].same(kept[1]))
      tb_error($sformatf("ranging window of link %0d fits two value sets, the test cannot tell them apart", link));
    range_sets = '{kept[0]};
    return kept[0];
  endfunction

  function kd_range_set range_values();
    if (range_sets.size() == 0) range_sets.push_back(range_set(gp_active, onu_active[link_active[range_link].onu]));
    return range_sets[0];
  endfunction

  // RANGING
  // A QUARANTINED link is reranged once it holds no token and no request.
  function void range_next(bit [31:0] now);
    if (range_link >= 0) return;
    foreach (state[i])
      if (state[i] == `KD_ST_RANGING ||
          (state[i] == `KD_ST_QUARANTINED && !awaiting[i] && !busy[i])) begin
        state[i] = `KD_ST_RANGING;
        range_link = i;
        range_attempts = 0;
        range_register_seen = 0;
        range_window_valid = 0;
        range_low = now;
        range_sets.delete();
        return;
      end
  endfunction

  // A link removed during its attempt drains through the commit, so the
  // attempt ends without a retry, a DEREGISTER or an event.
  function void range_failed(bit [31:0] now);
    range_attempts++;
    range_register_seen = 0;
    range_window_valid = 0;
    range_low = now;
    range_sets.delete();
    if (state[range_link] != `KD_ST_RANGING) begin
      range_link = -1;
      range_next(now);
    end else if (range_attempts > gp(`KD_GP_RETRIES)) begin
      owe_deregister(range_link, range_onu, range_llid);
      range_quitting = 1;
      if (enable) range_give_up(now);
    end
  endfunction

  // The link stays RANGING until its DEREGISTER is taken.
  function void range_give_up(bit [31:0] now);
    range_quitting = 0;
    state[range_link] = `KD_ST_FREE;
    push_event(`KD_EVC_RANGE_FAIL, 0, range_link);
    bump(`KD_C_RANGE_FAIL);
    deregisters_due++;
    range_link = -1;
    range_next(now);
  endfunction

  // An answer for the link being ranged, once its window is placed, is judged
  // answer_meet + 1 clocks after its transfer with the now of the transfer.
  function void range_answer(bit [127:0] record, bit [31:0] now, longint unsigned clock);
    answer_clock = clock;
    answers_seen++;
    if (record[`KD_R_LINK] != range_link || !range_window_valid) return;
    answers.push_back(record);
    answers_now.push_back(now);
    answers_clock.push_back(clock);
  endfunction

  function void answers_due(longint unsigned clock);
    while (answers.size() > 0 && clock > answers_clock[0] + answer_meet) begin
      void'(answers_clock.pop_front());
      register_ack(answers.pop_front(), answers_now.pop_front());
    end
  endfunction

  // Called with the clock of a time load, before the load. An answer that
  // it meets is ignored, and the load fails the attempt.
  function void answers_at_load(longint unsigned clock);
    answers_due(clock);
    answers_met += answers.size();
    answers.delete();
    answers_now.delete();
    answers_clock.delete();
  endfunction

  function void register_ack(bit [127:0] record, bit [31:0] now);
    int link = record[`KD_R_LINK];
    bit [31:0] receive = record[`KD_R_RXTIME];
    bit [31:0] stamp = record[`KD_R_TSTAMP];
    bit [31:0] measured = receive - stamp;
    kd_range_set v;
    if (link != range_link || !range_window_valid) return;
    v = range_values();
    // an answer to an earlier window is ignored
    if (tdiff(stamp, range_s - v.rtt_min) < 0 || tdiff(stamp, range_e - v.rtt_min) > 0) return;
    if (state[link] != `KD_ST_RANGING) begin
      range_failed(now);
      return;
    end
    if (record[`KD_R_LLID] != link_active[link].llid || record[`KD_R_FLAG_NACK] ||
        tdiff(receive, range_s) < 0 || tdiff(receive, range_e + v.tolerance) > 0 ||
        measured < v.rtt_min || measured > v.rtt_max) begin
      range_acks_failed++;
      range_failed(now);
      return;
    end
    range_sets.delete();
    state[link] = `KD_ST_ACTIVE;
    miss[link] = 0;
    rtt[link] = measured;
    demand[link] = 0;
    last_request_cycle[link] = cycle;
    push_event(`KD_EVC_RANGED, measured, link);
    bump(`KD_C_RANGE_OK);
    range_link = -1;
    repoll_last = link;
    // after a fall the START waits for the rise, which sets every START again
    if (enable) void'(repoll(link, `KD_KIND_START, now));
    range_next(now);
  endfunction

  // Time-driven rules: ranging timeout.
  function void advance(bit [31:0] now);
    last_now = now;
    if (uncertain_repolls > 0 && tdiff(now, fall_now + settle_tq) > 0) settle_repolls(now, 0);
    // a held answer came before the time-out
    if (range_link >= 0 && range_window_valid && answers.size() == 0 &&
        tdiff(now, range_e + range_values().timeout) > 0) begin
      range_timeouts++;
      range_failed(now);
    end
  endfunction

  // BURST MONITOR: MISSES, RETIRE RE-POLLS, BLOCKS
  function void add_miss(int link, bit [31:0] now);
    if (miss[link] < 255) miss[link]++;
    if (miss[link] > gp(`KD_GP_MISS_LIMIT) && state[link] == `KD_ST_ACTIVE) begin
      state[link] = `KD_ST_QUARANTINED;
      bump(`KD_C_MISS_QUAR);
      push_event(`KD_EVC_MISS_QUAR, miss[link], link);
    end
  endfunction

  // Pending re-polls wait while CTRL.ENABLE is 0. A RETIRE is stored only while
  // its link awaits the window it names, so any other is neither served nor
  // counted.
  function void retire(int link, int window_serial, bit [31:0] now);
    if (!awaiting[link] || serial[link] != window_serial) return;
    if (!enable) retire_pending[link] = window_serial;
    else begin
      repoll_last = link;
      serve_retire(link, window_serial, now);
    end
  endfunction

  // ENABLE EDGES
  // The rise releases every pending window entry and sets every START. The
  // intake visits the links round-robin from the one after the last re-poll
  // it took, and takes a link's window entry ahead of its START, which the
  // link's new token then drops. The model takes them at once in that order,
  // and the k-th link's request may be issued up to k records later, each
  // taking 32 clocks at worst when REPORTs alternate with them. REPORTs are
  // taken between them, so the release is logged and replayed later in the
  // order the window starts show.
  function void release_repolls(bit [31:0] now);
    int first = repoll_last;
    bit quiet = !commit_open;
    // a grant still to show would settle the ledger and carries after the rise
    foreach (inflight[i]) if (inflight[i] != null) quiet = 0;
    if (quiet) begin
      release_log.delete();
      release_saved = snapshot();
      release_served = served;
      release_cycle = cycle;
      release_idle_landed = idle_landed;
      release_ledger = ledger;
      release_head = -1;
      release_unseen = 0;
      release_count = 0;
      release_open = 1;
      releasing = 1;
    end
    for (int k = 1; k <= `KD_NLINK; k++) begin
      int i = (first + k) % `KD_NLINK;
      bit entry = retire_pending[i] >= 0 || cancel_pending[i] >= 0;
      kd_request start;
      release_slack = release_step_tq * k;
      if (retire_pending[i] >= 0) begin
        serve_retire(i, retire_pending[i], now);
        retire_pending[i] = -1;
      end
      if (cancel_pending[i] >= 0) begin
        serve_cancel(i, cancel_closed[i], now);
        cancel_pending[i] = -1;
        cancel_closed[i] = 0;
      end
      start = repoll(i, `KD_KIND_START, now);
      if (start != null) start.release_late = entry;
    end
    repoll_last = first;
    release_slack = 0;
    releasing = 0;
    if (release_open && release_unseen == 0) release_abandon("");
  endfunction

  // RELEASE ORDER
  // Windows are placed in the order the intake takes their requests, and
  // every window starts at or after SEI, so the starts give that order. Once
  // each released re-poll has shown its GATE, every later s_rpt transfer
  // follows all of them, and the log closes when the requests taken up to
  // then have shown theirs. The model checks the order against the intake's
  // rules, takes the table, carries, served bits and ledger back to the rise
  // and allocates the logged requests again in that order.
  //
  // Where the round-robin resumes, and whether a START behind a dropped
  // window entry waits for the next visit of its link, is left open, so the
  // released re-polls need only follow link order from some link on, and
  // such a START may come anywhere.
  function void release_seen(kd_request r, bit [31:0] s);
    r.start = s;
    if (r.release_index >= 0 && release_unseen > 0 && --release_unseen == 0) release_head = release_log.size();
    if (release_head < 0) return;
    for (int i = 0; i < release_head; i++) if (!release_log[i].seen) return;
    release_replay();
  endfunction

  function void release_replay();
    kd_request order[$];
    int visits[$];
    int descents = 0;
    bit released = 0;
    longint unsigned last_clock = 0;
    int between = 0;

    for (int i = 0; i < release_head; i++) begin
      int k = order.size();
      while (k > 0 && tdiff(order[k-1].start, release_log[i].start) > 0) k--;
      order.insert(k, release_log[i]);
    end
    for (int i = release_head; i < release_log.size(); i++) order.push_back(release_log[i]);
    if (trace)
      foreach (order[i])
        tb_info($sformatf("release order %0d: %s of link %0d, round-robin place %0d, S %0d, s_rpt clock %0d", i,
                          kind_name(order[i].kind), order[i].link, order[i].release_index, order[i].start,
                          order[i].intake_clock));

    restore(release_saved);
    served = release_served;
    cycle = release_cycle;
    idle_landed = release_idle_landed;
    ledger = release_ledger;
    floating.delete();
    foreach (release_log[i]) cycle_sum[release_log[i].cycle] -= release_log[i].grant;

    replaying = 1;
    foreach (order[i]) begin
      kd_request r = order[i];
      int unserved = 0;
      int unsigned first_grant = r.grant;

      // intake rules
      if (r.release_index >= 0) begin
        if (!r.release_late) begin
          if (visits.size() > 0 && r.link < visits[$]) descents++;
          visits.push_back(r.link);
        end
        released = 1;
        release_reports += between;
        between = 0;
      end else if (r.intake_clock != 0) begin
        if (r.intake_clock < last_clock)
          tb_error($sformatf("REPORT of link %0d placed ahead of one transferred before it", r.link));
        last_clock = r.intake_clock;
        if (released) between++;
        if (served[r.link])
          for (int k = i + 1; k < order.size(); k++)
            if (order[k].release_index >= 0 && order[k].link != r.link && !served[order[k].link] &&
                link_is_active(order[k].link))
              tb_error($sformatf("REPORT of link %0d opened a cycle ahead of the released re-poll of unserved link %0d",
                                 r.link, order[k].link));
      end

      r.new_cycle = opens_cycle(r.link);
      idle_landed = 0;
      if (r.new_cycle) begin
        cycle++;
        foreach (served[k]) served[k] = 0;
      end
      served[r.link] = 1;
      foreach (served[k]) if (k != r.link && !served[k] && link_is_active(k)) unserved++;
      r.cycle = cycle;
      r.unserved = unserved;
      r.served_at = served;
      allocate(r, ledger, r.new_cycle);
      last_request_cycle[r.link] = cycle;
      cycle_sum[r.cycle] += r.grant;
      r.in_release = 0;
      if (r.seen) begin
        string error = grant_seen(r, r.observed);
        if (error != "") tb_error(error);
        else if (r.observed != first_grant) release_moved++;
      end
    end
    replaying = 0;
    if (descents > 1 || (descents == 1 && visits[$] >= visits[0])) begin
      string links = "";
      foreach (visits[k]) links = {links, $sformatf(" %0d", visits[k])};
      tb_error($sformatf("released re-polls taken out of round-robin order, links%s", links));
    end
    releases_replayed++;
    release_log.delete();
    release_open = 0;
  endfunction

  // Around a fall, a time load, a commit, a block, a zeroing table request or
  // a cancelled GATE the replay cannot start from the state of the rise, so
  // the logged requests are checked in the model's first order.
  function void release_abandon(string reason);
    if (!release_open) return;
    release_open = 0;
    if (reason != "") begin
      releases_abandoned++;
      tb_info($sformatf("re-poll release checked in the model's order after a %s", reason));
    end
    foreach (release_log[i]) begin
      kd_request r = release_log[i];
      r.in_release = 0;
      if (r.seen) begin
        string error = grant_seen(r, r.observed);
        if (error != "") tb_error(error);
      end
    end
    release_log.delete();
  endfunction

  // A RETIRE or START that the model took and that the intake may not have
  // issued by the fall is left open. Its GATE shows it was issued, and one
  // without a GATE by settle_tq after the fall, or by the next rise, was left
  // pending.
  function void fall(bit [31:0] now);
    release_abandon("fall of CTRL.ENABLE");
    fall_now = now;
    foreach (inflight[i]) begin
      kd_request r = inflight[i];
      if (r == null || r.uncertain || r.intake_clock != 0) continue;
      if (r.kind != `KD_KIND_RETIRE && r.kind != `KD_KIND_START) continue;
      if (tdiff(r.issue_by, now) < 0) continue;
      r.uncertain = 1;
      uncertain_repolls++;
    end
  endfunction

  function void settle_repolls(bit [31:0] now, bit all);
    if (uncertain_repolls == 0) return;
    if (!all && tdiff(now, fall_now + settle_tq) <= 0) return;
    foreach (inflight[i])
      if (inflight[i] != null && inflight[i].uncertain) repoll_left(inflight[i]);
    uncertain_repolls = 0;
  endfunction

  // Takes back a re-poll that the intake left pending. A RETIRE goes back to
  // its window entry, and a START needs nothing, because the next rise sets
  // every START again.
  function void repoll_left(kd_request r);
    int link = r.link;
    tb_info($sformatf("%s re-poll of link %0d left pending by the fall of CTRL.ENABLE", kind_name(r.kind), link));
    repolls_left++;
    r.uncertain = 0;
    inflight[link] = null;
    busy[link] = 0;
    if (count[`KD_C_REPOLL] > 0) count[`KD_C_REPOLL]--;
    cycle_sum[r.cycle] -= r.grant;
    if (r.cycle == cycle) ledger = (ledger > r.grant) ? ledger - r.grant : 0;
    if (r.cycle == cycle) begin
      if (r.new_cycle && last_accepted == r) begin
        cycle = r.cycle_prior;
        served = r.served_prior;
        if (stat.openings > 0) stat.openings--;
        if (stat.repoll_openings > 0) stat.repoll_openings--;
      end else if (!r.new_cycle) begin
        served[link] = 0;
      end
    end
    if (last_accepted == r) begin
      if (r.idle_prior) idle_landed = 1;
      last_accepted = null;
    end
    if (r.kind == `KD_KIND_RETIRE) begin
      awaiting[link] = 1;
      retire_pending[link] = serial[link];
    end
  endfunction

  function void serve_retire(int link, int window_serial, bit [31:0] now);
    if (state[link] != `KD_ST_ACTIVE && state[link] != `KD_ST_DRAINING && state[link] != `KD_ST_QUARANTINED) begin
      bump(`KD_C_DROP_STATE);
      return;
    end
    if (!awaiting[link] || serial[link] != window_serial) begin
      bump(`KD_C_DROP_STALE);
      return;
    end
    retires_served++;
    bump(`KD_C_REPOLL);
    awaiting[link] = 0;
    if (state[link] == `KD_ST_DRAINING) drain_check(link);
    else if (state[link] == `KD_ST_QUARANTINED) range_next(now);
    else if (link_is_active(link)) begin
      demand[link] = 0;
      void'(accept(link, `KD_KIND_RETIRE, now, 0));
    end
  endfunction

  // CANCEL RE-POLLS
  // A test that has seen GATE_CANCEL move for a GATE it held in the queue
  // names the link. The window was placed, so the link awaits it with the
  // request's serial until the CANCEL is served, and the CANCEL waits while
  // CTRL.ENABLE is 0.
  function void gate_cancelled(int link, bit [31:0] now);
    kd_request r = inflight[link];
    if (r == null) begin
      tb_error($sformatf("cancel of link %0d, which has no request in flight", link));
      return;
    end
    if (r.in_release) release_abandon("cancelled GATE");
    serial[link] = r.serial;
    busy[link] = 0;
    inflight[link] = null;
    count_cancel(r);
    if (!enable) begin
      cancel_pending[link] = r.serial;
      cancel_closed[link] = 0;
      return;
    end
    repoll_last = link;
    serve_cancel(link, 0, now);
  endfunction

  function void serve_cancel(int link, bit closed, bit [31:0] now);
    kd_request next;
    if (state[link] != `KD_ST_ACTIVE && state[link] != `KD_ST_DRAINING && state[link] != `KD_ST_QUARANTINED) begin
      bump(`KD_C_DROP_STATE);
      return;
    end
    if (closed) begin
      bump(`KD_C_DROP_STALE);
      return;
    end
    bump(`KD_C_REPOLL);
    if (state[link] == `KD_ST_DRAINING) drain_check(link);
    else if (state[link] == `KD_ST_QUARANTINED) range_next(now);
    else if (link_is_active(link)) begin
      next = accept(link, `KD_KIND_CANCEL, now, 0);
      next.loose = 1;
    end
  endfunction

  // Every GATE of a blocked ONU that is not yet presented is cancelled at the
  // output stage, and its CANCEL re-poll closes the token without a grant.
  function void block(int onu, bit [31:0] now);
    if (blocked[onu]) return;
    release_abandon("ONU block");
    blocked[onu] = 1;
    // the framed build still sends every window placed before the block
    if (framed_build) return;
    foreach (inflight[i])
      if (inflight[i] != null && link_active[i].onu == onu && i != presented_link && !inflight[i].after_load) begin
        kd_request r = inflight[i];
        serial[i] = r.serial;
        busy[i] = 0;
        inflight[i] = null;
        block_cancels++;
        count_cancel(r);
        bump(`KD_C_REPOLL);
      end
  endfunction

  function void unblock(int onu, bit [31:0] now);
    blocked[onu] = 0;
    if (!enable) return;
    foreach (state[i]) void'(repoll(i, `KD_KIND_START, now));
  endfunction
endclass
