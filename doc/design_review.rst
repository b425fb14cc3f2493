Kaltern-DBA design review
=========================

The plan was reviewed before any design work by reviewers who had only the
requirements and the plan. They worked concrete cases through it and reported
only faults they could show with a failing case. The plan was fixed for every
finding below, and the fix is part of the architecture and the interface
specification. They also recomputed the target figures from the plan's
formulas and found them consistent (limited 58.6 %, P2 95.8 %, limited-mode
rho_th 0.338).

A second review of the fixed plan and the specification found the cases
DR-11 to DR-16. Tests marked pass passed in the last full run, and the test
plan gives their status.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 32 20

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR-1
     - A link's burst arrives on time but its REPORT is dropped by the MAC, or
       lands past ``E + RX_TOLERANCE`` after a drift step. Nothing retires
       the window, so the link stays awaiting and is never granted again.
     - high
     - Every window retires at ``E + MISS_TIMEOUT`` whatever its outcome and
       sets a RETIRE re-poll with its serial, which the intake drops if the
       REPORT was accepted.
     - ``drop_report``, kd_bmon bench (pass)
   * - DR-2
     - A link is disabled while its GATE waits in kd_gq. Its REPORT comes back
       on time, but only ACTIVE links could close a token, so the link stays
       DRAINING for good. A pending re-poll at the commit does the same.
     - high
     - A DRAINING link's in-window REPORT or re-poll closes the token without
       a grant. The link becomes FREE once it has no token, no request and no
       pending re-poll.
     - ``remove_in_gq``, ``remove_pending`` (pass)
   * - DR-3
     - Two bundled links of one ONU share a guard. The overlap guard took the
       zero gap for a fault, the burst monitor saw one burst and missed the
       second window, a stall could cancel the leader and send the follower
       without laser-on time, and reclaim lost the laser-off and guard.
     - high
     - A bundle flag travels with the window. The overlap guard allows a zero
       gap after the same ONU, ``s_burst`` reports link segments with a
       continuation flag, the follower shares the leader's deadline, and
       reclaim restores the saved SEI and tail.
     - ``steady_256``, ``bundle``, ``bundle_cancel``, kd_tl bench (pass)
   * - DR-4
     - With ``LOOKAHEAD`` below one ONU's RTT the start never comes within
       the limit, so kd_tl holds the grant and the pipeline stops for good. An
       idle port for over 2^31 TQ makes a stale SEI look like the future.
     - high
     - The hold applies only when the timeline sets the start, the commit
       check bounds ``LOOKAHEAD`` from below, SEI follows ``now``, the tail is
       forgotten once unreachable, and a time load resets the timeline.
     - ``lookahead_min``, ``time_load`` (pass)
   * - DR-5
     - A GATE already presented on ``m_gate`` passes its deadline under
       backpressure. Cancelling it could not stop it leaving, so the link got
       two grants and the next window overlapped.
     - medium
     - Cancellation is decided only when a record would enter the output
       register. A presented record always leaves, and ``MAC_MARGIN`` covers
       the longest stall the MAC may impose (``KD_GATE_STALL_MAX``).
     - ``gate_stall``, kd_gq bench, kd_gq checker (pass)
   * - DR-6
     - The minimum grant was not reserved in the level, so with 56 backlogged
       and 200 idle links the ledger cut the same link every cycle. A link
       with a large fixed bandwidth passed the commit check but was capped
       below it.
     - high
     - Every link has a base ``max(F + a, MIN_GRANT)``. The level splits
       ``B`` less every base, the ledger reserves the bases of unserved links,
       and BASE_SUM checks the sum of ``max(F + A, MIN_GRANT)``.
     - ``min_grant``, ``regmap``, ``ledger_binds``, ``ledger_binds_tiered`` (pass)
   * - DR-7
     - A serial binary search in kd_fair took about 50 clocks and accepted an
       operation only every 33 clocks, and overlapping operations read a
       table that was still changing.
     - high
     - kd_fair runs one operation at a time with a multiway search. It has a
       latency of at most 40 clocks and accepts an operation at least every
       24 clocks, and its divider overlaps the next update.
     - kd_fair bench, ``latency``, ``latency_modes_limited``, ``latency_modes_weighted``, ``latency_modes_tiered`` (pass)
   * - DR-8
     - Draining the pipeline at a commit held the next REPORT for about 46
       clocks, past the 96-clock bound. kd_fair kept entries derived from the
       old weights, so the first new level mixed old and new values.
     - high
     - No drain. Requests carry their epoch, old-epoch requests read the old
       bank, and kd_fair re-derives the changed entries before the held
       request goes on.
     - ``commit_traffic``, ``commit_disabled`` (pass), ``commit_hold``, ``fair_rederive``, ``reconfig_weighted``, ``reconfig_tiered`` (pass)
   * - DR-9
     - Rounding each share down left a weight-1 link among 255 links of
       weight 255 about 48 % short of its share.
     - medium
     - kd_alloc carries each link's fractional remainder into its next grant.
     - ``fair_weighted``, ``fair_tiered`` (pass)
   * - DR-10
     - Pipeline delay, ``GATE_LEAD`` and ``MAC_MARGIN`` do not shrink with
       time scaling. At a scale of 32 they moved the knee by 0.035, past its
       tolerance, and frame packing cost used-data utilization.
     - medium
     - Each performance test chooses its scale so that the fixed delay moves
       its figure by less than a fifth of the tolerance and shows the
       computation. Utilization counts granted data time.
     - ``util_limited``, ``util_p2``, ``knee_limited``, ``knee_p2`` (pass)

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 32 20

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR-11
     - A bundle's leader is presented and then stalled past the follower's
       deadline. The follower, which inherited that deadline, is cancelled,
       re-polled, bundled behind the same leader and cancelled again.
     - high
     - A follower takes the leader's deadline only while the leader has not
       been presented, and its own deadline after that.
     - ``follower_deadline``, kd_tl bench (pass)
   * - DR-12
     - A ``LOOKAHEAD`` that passes a check of ``GATE_LEAD + RTT_MAX`` plus one
       window but is shorter than a polling cycle holds grants in normal
       traffic. REPORTs back up at ``s_rpt`` while re-polls keep entering,
       so re-polled links overtake waiting REPORTs.
     - medium
     - The LOOKAHEAD check adds a whole cycle span: ``B``, every enabled
       link's overheads and the discovery window.
     - ``lookahead_cycle``, ``lookahead_min`` (pass)
   * - DR-13
     - In limited mode the sum of ``GMAX`` over the links may exceed ``B``.
       The ledger then binds every cycle and always starves the links
       served last.
     - high
     - The LIMITED_SUM check rejects a limited-mode set whose sum of
       ``max(GMAX, MIN_GRANT)`` exceeds ``B``.
     - ``regmap``, ``limited_starve`` (pass)
   * - DR-14
     - A cancelled and reclaimed window stays in the burst monitor's list.
       The next ONU's burst lands inside it and an innocent ONU is blocked as
       rogue.
     - high
     - Reclaim removes the window's entry from the tail of the list before
       any later window is added. kd_tl names the reclaimed window on its own
       pulse, so kd_bmon never guesses it from a cancellation.
     - ``bmon_reclaim``, kd_bmon bench (pass)
   * - DR-15
     - The kd_fair re-derivation at a commit starts while old-epoch requests
       are stalled before their level search, so they search a table that
       already holds new values.
     - medium
     - The re-derivation requests enter the pipeline behind every old-epoch
       request, so kd_fair, which takes one operation at a time in order,
       finishes those searches first, and the held request waits for them.
     - ``fair_rederive`` (pass)
   * - DR-16
     - A time load moves ``now`` but leaves the old windows and tokens in
       place. REPORTs no longer match their windows and every link stops.
     - high
     - A time load resets SEI and the tail, discards GATEs not yet
       presented, clears every awaiting token and gives every link a START
       re-poll.
     - ``time_load`` (pass)

Review of the statistics unit and the framed build
--------------------------------------------------

The statistics unit and the framed build changed the architecture, so their
plan went through the same review before their RTL was written. The cases
DR-17 to DR-30 were found, and the plan was fixed for each.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 32 20

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR-17
     - Windows could only be placed in the next two frames. With 256 links in
       limited mode SEI runs a whole cycle (about 143,000 TQ) ahead, so grants
       wait in the timeline, REPORTs back up behind them and are dropped when
       their windows retire first.
     - high
     - Windows are placed up to ``LOOKAHEAD`` ahead, as in the polling build,
       into one store of 512 parts in start order, each tagged with its frame.
     - kd_map bench (about 150 frames open), kd_frame bench, ``frame:steady_16``, ``frame:steady_256`` (pass)
   * - DR-18
     - A start set by ``now + GATE_LEAD + RTT`` is computed anew at every
       retry, and with a 1,024 TQ frame it never fell inside the next two
       frames, so the timeline waited for ever.
     - high
     - The two-frame limit is gone (DR-17), and the only wait is the
       lookahead limit, which a start set by ``now + GATE_LEAD + RTT`` never
       takes.
     - kd_frame bench (pass)
   * - DR-19
     - A MAC that stalls 128 clocks per record makes a map take longer than a
       frame, and raising ``MAP_LEAD`` makes three closes due at once, so
       three maps needed two buffers.
     - high
     - Closed maps wait in a queue of four and are sent in frame order, and a
       close waits while that queue is full.
     - kd_map bench (full close queue, stalls past ``KD_GATE_STALL_MAX``), ``frame:map_late`` (pass)
   * - DR-20
     - 64 links drain at once and their DEREGISTER records fill an eight-entry
       message queue, so the timeline held one for eight frames and placed no
       grant.
     - high
     - The queue holds 32 records, and the timeline takes a REGISTER or
       DEREGISTER only while the queue has room, serving grants meanwhile.
     - kd_frame bench (messages with no room), kd_map bench (full message queue) (pass)
   * - DR-21
     - After a time load the first new frame can overlap a ranging window of
       a map presented before the load.
     - high
     - SEI keeps its distance ahead of ``now`` through a time load
       (``mpcp_load_time + max(0, SEI - now)``) in both builds, and in the
       framed build SEI moves up as each part of a split window is handed
       over. Every window placed after a load thus starts after every window
       placed before it, whatever its type and whether or not it was
       presented. In the framed build the frame of a start is found by
       power-of-two steps in at most ``KD_TL_SEARCH_MAX`` (100) clocks, so a
       SEI carried far ahead costs no long search.
     - kd_tl bench, kd_frame bench (also after frames shortened by the
       load), ``time_load``, ``time_load_presented`` (pass).
       ``frame:time_load_presented`` finds no window too early at its loads,
       but has not yet made the load after a shortened ``FRAME_LEN`` (xfail)
   * - DR-22
     - After a time load the bursts of maps (or GATEs) sent before it match
       no window, so every sending ONU is blocked as rogue.
     - high
     - In both builds the burst monitor ignores a segment that matches no
       window and begins before the first window placed after the load.
     - kd_bmon bench (time-load phase), ``time_load`` (pass)
   * - DR-23
     - ``MAP_LEAD = RTT_MAX + MAC_MARGIN`` passed the commit check, but a close
       can come 16 clocks late, so maps were late in normal operation, and
       the reset values failed the check.
     - medium
     - The check adds 16 TQ, and ``MAP_LEAD`` resets to 12,800.
     - ``regmap`` checks the reset value, and ``frame:commit_traffic``
       commits a ``MAP_LEAD`` 1 TQ short of the check, which fails with
       cause 11 and changes nothing active (pass)
   * - DR-24
     - A map entry did not say which RTT the MAC should use, and a follower's
       own RTT can differ from its leader's.
     - high
     - Every entry carries the RTT its window was placed with.
     - every framed test checks the RTT of each entry, ``frame:steady_16`` (pass)
   * - DR-25
     - A 256-entry map gives one granted update per clock, which a one-port
       read-modify-write cannot keep up with, so updates were lost or the
       snapshot waited hundreds of clocks.
     - medium
     - The statistics unit takes one update per clock from each stream, and
       ``BUSY`` is bounded at 16 clocks.
     - kd_stat bench (one update per clock from both streams with snapshots), ``stat_read_clear`` (pass)
   * - DR-26
     - A zero-grant window could get a first part with no data and no report,
       which then retires as a miss.
     - medium
     - A leader whose first part would carry no data quantum starts at the
       frame end instead.
     - kd_frame bench (pass)
   * - DR-27
     - Counting granted quanta at map presentation makes the utilization
       figure jump by a whole frame from one interval to the next.
     - medium
     - The utilization sums count windows as the burst monitor finishes them,
       on the receive timeline.
     - ``util_limited``, ``util_p2`` (pass)
   * - DR-28
     - The cycle opening was timed when the request passed to allocation,
       which a request dropped at a commit point never does, and which
       allocation backpressure delays.
     - medium
     - The opening is timed when the intake decides the request.
     - kd_stat bench, ``stat_counters`` (pass)
   * - DR-29
     - A 32-bit ``FRAME_LEN`` or ``UTIL_INTERVAL`` above 2^31 breaks the
       wrap-safe time compare.
     - medium
     - ``FRAME_LEN`` is 24 bits and ``UTIL_INTERVAL`` 31 bits.
     - ``regmap`` (pass)
   * - DR-30
     - Outcomes left open: ``CNT_CLEAR`` against a snapshot, what it clears,
       the frame number after a time load, a close in a commit clock.
     - low
     - Each is stated in the specification.
     - ``stat_read_clear``, ``frame:commit_traffic`` (pass); the frame number after a load in ``frame:frame_time_load`` (pass)

Review of discovery and ranging
-------------------------------

Two faults of the ranging unit were fixed after the integrated design ran.
The tests named below are the ones written for each case.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 32 20

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR-31
     - A short ``DISC_PERIOD`` under long polling cycles places the next
       discovery window before the REGISTER_REQs of the previous one have
       arrived. Only the last window placed was kept, so those valid
       requests were dropped as ``DROP_WINDOW`` and their ONUs had to wait
       for a later window.
     - high
     - kd_disc_win keeps every open discovery window in a table of
       ``KD_DISC_OPEN`` (8) entries until ``now`` passes
       ``E + RX_TOLERANCE + RTT_MAX``, checks a REGISTER_REQ against all of
       them in parallel, and holds a discovery request while the table has
       no free entry.
     - kd_disc_win bench, ``disc_overlap_windows``,
       ``disc_overlap_windows_256`` (pass)
   * - DR-32
     - A commit lands while kd_tl holds a ranging request (for example in a
       lookahead wait) or while the ONU answers. The ranging window was
       sized from the new RTT bounds and ONU overheads, and the ACK was
       judged and timed out with the new ``RTT_MIN``, ``RTT_MAX``,
       ``RX_TOLERANCE`` and ``MISS_TIMEOUT``, while the REGISTER had gone out
       under the old ones.
     - medium
     - Every attempt copies these values when kd_tl takes its REGISTER
       record, reads the ONU word again when a commit landed since it was
       read, and carries the copies in the ranging request.
     - ``commit_in_ranging`` (pass)

Close windows in the burst monitor
----------------------------------

The bench cases of close windows were run against the burst monitor as it
stood, with its cursor pair, before the matching was changed. Pairs of
windows 0 to ``RX_TOLERANCE`` apart with one burst missing passed. Groups of
three to eight short windows within one tolerance span showed the three
faults below, in 248 of 448 present bursts of one seed.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 32 20

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR-33
     - Three or more windows lie within ``RX_TOLERANCE`` of a burst start,
       and the windows ahead of the burst's own window are missing,
       cancelled or not yet ended. The own window is not among the two
       judged, so an on-time burst raises ROGUE and blocks its ONU, and its
       window later retires with ``BURST_MISS``.
     - high
     - A burst is judged against the cursor window, the one after it and
       every later window of the eight from the cursor whose span
       ``[S - RX_TOLERANCE, E + RX_TOLERANCE]`` holds its start.
     - kd_bmon bench, phases ``crowd`` and ``crowd_links`` (pass)
   * - DR-34
     - As DR-33, but the burst also overlaps a judged window of its own ONU's
       other link. The burst is ignored instead of matched, and its window
       retires with ``BURST_MISS``.
     - medium
     - As DR-33.
     - kd_bmon bench, phase ``crowd`` (pass)
   * - DR-35
     - One link has two windows among those judged and the first is missing.
       The burst is judged against the first, counts ``BURST_LATE`` and a
       miss, and the window it answers retires with a second miss. Its used
       quanta are charged against the wrong grant.
     - medium
     - The burst is judged against its first own window on time, and only
       when it is on time for none against its first own window.
     - kd_bmon bench, phase ``crowd_links`` (pass)

Intake and commit hold
----------------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 32 20

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR-36
     - A REPORT whose table read came before a placement and whose decision
       came after it was dropped as ``DROP_TOKEN``, although the link was
       awaiting in the decision clock. The counter depended on pipeline
       timing, and a REPORT inside the new window was not judged against it.
     - low
     - The head of the decision queue reads its window again when the link's
       serial has moved on since its table read, and is decided against the
       awaiting bit and window of the decision clock.
     - kd_rpt_chk ``a_drop_token_follows_state``,
       ``a_drop_window_follows_state``, ``a_window_current_at_decision``;
       ``drop_token_window``
   * - DR-37
     - A commit re-derived every live link whose entry was written and every
       live link when ``MODE`` or ``MIN_GRANT`` changed, whether or not an
       entry changed. A ``MODE`` change from weighted to tiered with ``F``,
       ``A`` and ``P`` zero held the REPORT at the commit point for 925
       clocks.
     - medium
     - Validation compares each link's active and shadow key and the commit
       re-derives only the live links whose key changes.
     - ``commit_rederive``, ``commit_hold``, ``commit_latency``
   * - DR-38
     - The kd_alloc checker expected a table request's end only after its
       operation had been sent to kd_fair. kd_alloc ends a table request when
       the operation enters its queue towards kd_fair, so a commit that
       re-derived many entries behind level searches stopped the run on a
       correct end.
     - low
     - The checker expects the end of every table request in request order
       from the clock the request is accepted.
     - ``ledger_binds_tiered`` (its ``MIN_GRANT`` commit during weighted
       traffic, pass)
