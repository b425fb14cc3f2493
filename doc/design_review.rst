Kaltern-DBA design review
=========================

The plan, and every later change to the architecture, was reviewed before
its RTL by reviewers who had only the requirements and the plan. They worked
concrete cases through it and reported only faults they could show with a
failing case. They also recomputed the target figures from the plan's
formulas and found them consistent (limited 58.6%, P2 95.8%, limited-mode
rho_th 0.338). Later rows come from code review of the integrated design,
the kd_tl proof and the unit benches. Every fix is part of the architecture
and the interface specification.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR-1
     - A REPORT is lost, or lands past its window after a drift step. Nothing
       retires the window, so the link is never granted again.
     - high
     - Every window retires at ``E + MISS_TIMEOUT`` with a RETIRE re-poll,
       dropped if the REPORT was accepted.
     - ``drop_report``, kd_bmon bench
   * - DR-2
     - A link is disabled while its GATE waits in kd_gq, or with a re-poll
       pending. It stays DRAINING for good.
     - high
     - A DRAINING link's REPORT or re-poll closes the token without a grant,
       and the link is FREE once nothing is outstanding.
     - ``remove_in_gq``, ``remove_pending``
   * - DR-3
     - Bundled links share a guard. The overlap guard, the burst monitor, a
       stall and reclaim all mishandled the zero gap.
     - high
     - A bundle flag travels with the window, segments carry a continuation
       flag, the follower shares the leader's deadline, reclaim restores the
       saved SEI and tail.
     - ``steady_256``, ``bundle``, ``bundle_cancel``, kd_tl bench
   * - DR-4
     - ``LOOKAHEAD`` below one RTT holds a grant for good, and an idle port
       for 2^31 TQ makes a stale SEI look ahead.
     - high
     - The hold applies only when the timeline sets the start, the commit
       check bounds ``LOOKAHEAD``, SEI follows ``now``, a time load resets
       the timeline.
     - ``lookahead_min``, ``time_load``
   * - DR-5
     - A presented GATE passes its deadline under backpressure and is sent
       anyway, so the link gets two grants.
     - medium
     - Cancellation is decided only on entry to the output register, and
       ``MAC_MARGIN`` covers ``KD_GATE_STALL_MAX``.
     - ``gate_stall``, kd_gq bench, kd_gq checker
   * - DR-6
     - With 56 backlogged and 200 idle links the ledger cut the same link
       every cycle, and a large F passed the check but was capped.
     - high
     - Every link has a base ``max(F + a, MIN_GRANT)``, the ledger reserves
       unserved bases, BASE_SUM checks ``max(F + A, MIN_GRANT)``.
     - ``min_grant``, ``regmap``, ``ledger_binds_tiered`` (which runs the
       checks of ``ledger_binds``)
   * - DR-7
     - A serial binary search in kd_fair took about 50 clocks, took an
       operation every 33, and read a changing table.
     - high
     - One operation at a time with a multiway search, at most 40 clocks,
       one every 24, the divider overlapping the next update.
     - kd_fair bench, ``latency``, ``latency_modes_limited``,
       ``latency_modes_weighted``, ``latency_modes_tiered``
   * - DR-8
     - Draining the pipeline at a commit held a REPORT about 46 clocks, and
       kd_fair mixed old and new weights.
     - high
     - No drain. Requests carry their epoch and read its bank, and kd_fair
       re-derives changed entries before the held request goes on.
     - ``commit_traffic``, ``commit_disabled``, ``commit_hold``,
       ``fair_rederive``, ``reconfig_weighted``, ``reconfig_tiered``
   * - DR-9
     - Rounding shares down left a weight-1 link among weight-255 links about
       48% short.
     - medium
     - kd_alloc carries each link's remainder into its next grant.
     - ``fair_weighted``, ``fair_tiered``
   * - DR-10
     - Fixed delays do not shrink with time scaling, and at scale 32 moved
       the knee by 0.035.
     - medium
     - Each test picks a scale whose fixed delay moves its figure by less
       than a fifth of the tolerance, and counts granted data time.
     - ``util_limited``, ``util_p2``, ``knee_limited``, ``knee_p2``
   * - DR-11
     - A leader presented and stalled past its follower's deadline makes the
       follower cancel and re-bundle again and again.
     - high
     - A follower takes the leader's deadline only until the leader is
       presented.
     - ``follower_deadline``, kd_tl bench
   * - DR-12
     - A ``LOOKAHEAD`` shorter than a polling cycle holds grants in normal
       traffic, and re-polls overtake waiting REPORTs.
     - medium
     - The LOOKAHEAD check adds a whole cycle span.
     - ``lookahead_cycle``, ``lookahead_min``
   * - DR-13
     - In limited mode the sum of ``GMAX`` exceeds ``B``, and the links
       served last starve.
     - high
     - The LIMITED_SUM check rejects such a set.
     - ``regmap``, ``limited_starve``
   * - DR-14
     - A reclaimed window stays in the burst monitor's list, and an innocent
       ONU is blocked as rogue.
     - high
     - Reclaim removes the list's tail entry, named on its own pulse.
     - ``bmon_reclaim``, kd_bmon bench
   * - DR-15
     - The re-derivation starts while old-epoch requests wait for their
       search, which then reads new values.
     - medium
     - Re-derivations enter behind every old-epoch request, and kd_fair
       takes operations in order.
     - ``fair_rederive``
   * - DR-16
     - A time load leaves old windows and tokens, so every link stops.
     - high
     - A time load resets the timeline, drops unpresented GATEs, clears
       awaiting tokens and re-polls every link.
     - ``time_load``
   * - DR-17
     - Windows only in the next two frames make grants wait a whole cycle, so
       REPORTs back up and are dropped.
     - high
     - Windows are placed up to ``LOOKAHEAD`` ahead into one store of 512
       parts.
     - kd_map and kd_frame benches, ``frame:steady_16``,
       ``frame:steady_256``
   * - DR-18
     - A start set by ``now + GATE_LEAD + RTT`` never falls in the next two
       frames, so the timeline waits for ever.
     - high
     - Windows are placed up to ``LOOKAHEAD`` ahead (DR-17), and such a
       start never takes the lookahead hold.
     - kd_frame bench
   * - DR-19
     - A stalling MAC makes a map outlast a frame, and three closes fall due
       at once.
     - high
     - Closed maps wait in a queue of four, and a close waits while it is
       full.
     - kd_map bench, ``frame:map_late``
   * - DR-20
     - 64 drains fill an eight-entry message queue, and the timeline stops
       placing grants.
     - high
     - The queue holds 32, and a message is taken only while there is room.
     - kd_frame and kd_map benches
   * - DR-21
     - After a time load the first new frame can overlap a ranging window of
       a map sent before it.
     - high
     - SEI keeps its distance ahead of ``now`` through a load and moves with
       each part handed over, and the frame search is bounded by
       ``KD_TL_SEARCH_MAX``.
     - kd_tl and kd_frame benches, ``time_load``, ``time_load_presented``,
       ``frame:time_load_presented`` (xfail, shortened frame not reached)
   * - DR-22
     - After a time load old bursts match no window, so every ONU is blocked
       as rogue.
     - high
     - A segment that matches nothing and starts before the first window
       placed after the load is ignored.
     - kd_bmon bench, ``time_load``
   * - DR-23
     - ``MAP_LEAD = RTT_MAX + MAC_MARGIN`` passes, but a close can be 16
       clocks late, and the reset values failed the check.
     - medium
     - The check adds 16 TQ, and ``MAP_LEAD`` resets to 12,800.
     - ``regmap``, ``frame:commit_traffic``
   * - DR-24
     - A map entry does not say which RTT the MAC should use.
     - high
     - Every entry carries the RTT its window was placed with.
     - every framed test
   * - DR-25
     - One granted update per clock outruns a one-port read-modify-write, so
       updates are lost or snapshots wait.
     - medium
     - kd_stat takes one update per clock per stream, and ``BUSY`` is
       bounded at 16 clocks.
     - kd_stat bench, ``stat_read_clear``
   * - DR-26
     - A zero-grant window gets a first part with no data and no report,
       which retires as a miss.
     - medium
     - Such a leader starts at the frame end instead.
     - kd_frame bench
   * - DR-27
     - Counting granted quanta at map presentation makes utilization jump by
       a frame.
     - medium
     - The sums count windows as the burst monitor finishes them.
     - ``util_limited``, ``util_p2``
   * - DR-28
     - The cycle opening was timed at allocation, which a dropped request
       never reaches and backpressure delays.
     - medium
     - The opening is timed at the intake decision.
     - kd_stat bench, ``stat_counters``
   * - DR-29
     - A ``FRAME_LEN`` or ``UTIL_INTERVAL`` above 2^31 breaks the wrap-safe
       compare.
     - medium
     - ``FRAME_LEN`` is 24 bits and ``UTIL_INTERVAL`` 31 bits.
     - ``regmap``
   * - DR-30
     - Outcomes left open: ``CNT_CLEAR`` against a snapshot, the frame number
       after a load, a close in a commit clock.
     - low
     - Each is stated in the specification.
     - ``stat_read_clear``, ``frame:commit_traffic``,
       ``frame:frame_time_load``
   * - DR-31
     - A short ``DISC_PERIOD`` places a new discovery window before the
       REGISTER_REQs of the last one arrive, and they are dropped.
     - high
     - kd_disc_win keeps eight open windows, matches every request against
       all, and holds a request while the table is full.
     - kd_disc_win bench, ``disc_overlap_windows``,
       ``disc_overlap_windows_256``
   * - DR-32
     - A commit during a ranging attempt sized and judged it with new values
       after its REGISTER went out under the old ones.
     - medium
     - Each attempt copies its values when its REGISTER record is taken and
       re-reads the ONU word if a commit landed since.
     - ``commit_in_ranging``
   * - DR-33
     - Three or more windows lie within ``RX_TOLERANCE`` of a burst, and its
       own window is not among the two judged, so it raises ROGUE.
     - high
     - A burst is judged against the cursor window, the next, and every
       window of the eight whose span holds its start.
     - kd_bmon bench (``crowd``, ``crowd_links``)
   * - DR-34
     - As DR-33, with the burst overlapping its ONU's other link, so it is
       ignored and its window misses.
     - medium
     - As DR-33.
     - kd_bmon bench (``crowd``)
   * - DR-35
     - One link has two judged windows and the first is missing, so the
       burst counts late and both windows miss.
     - medium
     - A burst matches its first own window on time, else its first own
       window.
     - kd_bmon bench (``crowd_links``)
   * - DR-36
     - A REPORT read before a placement and decided after it counted
       ``DROP_TOKEN`` by pipeline timing.
     - low
     - The head re-reads its window when the serial moved, and is decided on
       the state of the decision clock.
     - kd_rpt checker, ``drop_token_window``
   * - DR-37
     - A ``MODE`` change with no key change re-derived every link and held a
       REPORT 925 clocks.
     - medium
     - Only live links whose key changes are re-derived.
     - ``commit_rederive``, ``commit_hold``, ``commit_latency``
   * - DR-38
     - The kd_alloc checker expected a table request's end only after its
       operation left for kd_fair, and stopped correct runs.
     - low
     - The checker expects every end in request order from acceptance.
     - ``ledger_binds_tiered``
   * - DR-39
     - A commit raises ``RX_TOLERANCE``. Windows placed before it were spaced
       with the old value but judged with the new one, so an on-time burst
       fell outside the eight windows judged and counted as a miss, or next
       to another ONU's window raised ROGUE and blocked a working ONU.
     - high
     - Every list entry carries its placement tolerance ``T`` and is judged
       with it. The spacing ring holds the running reach
       ``max(E + T)`` and ``B`` is the oldest reach plus ``RX_TOLERANCE``
       plus one, for raised and lowered values alike.
     - kd_tl bench (``spacing_tolerance_change``), kd_bmon bench
       (``tolerance_*``), ``bmon_spacing_raise``
   * - DR-40
     - A second commit lands between a ranging attempt's REGISTER record and
       the second read of its ONU word, so the ranging window takes newer
       overheads than its record. Only the length of a validation pass stood
       in the way.
     - low
     - The ONU word is marked stale by any commit from its read on and read
       again. A commit during the record's wait raises ``swap_defer``, and
       kd_cfg lands no further commit until the word read after the take has
       returned.
     - kd_disc_range bench, ``commit_in_ranging``
   * - DR-41
     - ``CTRL.ENABLE`` falls while a REPORT waits in the intake for the
       re-polls of unserved links. The block dropped it as disabled while it
       had been transferred while enabled, and a RETIRE next to the write
       left ``REPOLL`` undefined.
     - medium
     - The enable is judged at the ``s_rpt`` transfer against the write's
       response clock, and a re-poll set within two clocks of that clock is
       left pending and served after the next rise.
     - ``enable_fall``
   * - DR-42
     - A commit in limited mode held every REPORT while the level table
       re-derived the changed keys, 919 clocks for 256 links, though no
       limited-mode grant reads a level.
     - medium
     - In limited mode the held request is released in the clock after the
       swap and the table requests take turns with REPORTs, in issue order
       per link.
     - ``commit_latency``, ``commit_hold``
   * - DR-43
     - A commit changes ``MAP_LEAD`` or ``FRAME_LEN``, and the timer starts
       or a time load restarts it in the first clock of the new epoch. Frame
       C began at ``now`` plus the old registered sum, with the new length.
     - medium
     - kd_frame takes ``MAP_LEAD + FRAME_LEN`` from the shadow registers in
       the swap clock, so the registered sum belongs to the new epoch from
       its first clock.
     - kd_frame bench (a timer start and two time loads in the first clock
       of an epoch)
   * - DR-44
     - A commit changes ``RX_TOLERANCE`` between a discovery window's
       placement and the take of its placed-window record, some clocks
       later. The open-window table added the new value, so a REGISTER_REQ
       near ``E + RX_TOLERANCE`` was taken or dropped against a tolerance
       the window was not placed with.
     - low
     - kd_disc_win adds the record's ``KD_PW_TOL``, the tolerance of the
       placement clock, and no longer reads ``RX_TOLERANCE``.
     - kd_disc_win bench (commits between placement and take)
   * - DR-45
     - A commit changes ``RTT_MAX`` between a discovery window's placement
       and the take of its placed-window record. The open-window table added
       the new value, so the entry left at an expiry the window was not
       placed with, and a REGISTER_REQ between the two expiries was taken or
       dropped wrongly.
     - low
     - kd_tl latches ``RTT_MAX`` with ``RX_TOLERANCE`` in the placement
       clock and drives it beside the record on ``pw_rtt_max``, which
       kd_disc_win adds in place of the parameter.
     - kd_disc_win bench (phase ``RTT_MAX commit before the take``)
   * - DR-46
     - A commit changes ``MAP_LEAD`` and frame C is due in the first clock of
       the new epoch under one value only. kd_frame compared ``now`` with a
       close time registered from the old value, so a raise closed the frame
       a clock late and a lower closed it early. The specification did not
       say whether a commit lands in the swap clock or in the next one.
     - low
     - The specification names the swap clock, with the new values from the
       next clock, as kd_tl, kd_rpt, kd_disc and kd_map already read them.
       kd_frame forms the close time from the shadow ``MAP_LEAD`` in the
       swap clock.
     - kd_frame bench (commits raising and lowering ``MAP_LEAD`` at a close)
   * - DR-47
     - Each request of a run is taken in the clock that reclaims the window
       before it. The reclaim restored the saved SEI without ageing it, and
       nothing ages while the timeline is busy, so SEI fell behind ``now``
       by the time each request was held, and its signed compares would
       wrap after 2^31 TQ of such requests.
     - low
     - The reclaim restores SEI no earlier than ``now`` and drops a restored
       tail that ends before ``now + GATE_LEAD``, as an idle clock does. No
       placement changes, because every start is at least ``t + RTT_i``.
     - kd_tl proof (no assumption on reclaims), kd_tl bench (phase
       ``reclaim_behind``), ``a_reclaim_aged``
   * - DR-48
     - A follower's tail ends at ``0x279d23`` while ``FRAME_LEN`` commits of
       59, 19 and 50 TQ land from frame ``0x105e`` on. Under the 19 TQ grid
       the tail ends on the start of frame ``0x1067``, so the search starts
       again as a leader and ``wr_frame`` falls back to W (``0x105d``). The
       50 TQ commit then takes the frames the test had read, and the window
       is placed as a leader at ``0x279d72`` with its own RTT, though under
       the final grid the tail ends inside frame ``0x1061`` and the window
       belongs at ``[0x279d23, 0x279d40)`` with ``RTT_lead``.
     - medium
     - kd_tl_part keeps ``wr_frame`` at the frame of a decision that starts
       the search again (or at C once that frame has closed) until the part
       is handed over.
     - kd_frame bench at seed 17 (``unit:frame 17``, phase ``tiny_frames``)
   * - DR-49
     - A copy of an on-time segment of link 2 arrives after the original has
       matched the window. The specification said a later segment is judged
       as if the window were not there, which the testbench model read as
       leaving the window out of the overlap rule too. The copy then overlapped
       no window, and the model raised a rogue alarm and blocked ONU 2, while
       kd_bmon ignored the copy.
     - low
     - The specification keeps kd_bmon's rule. A matched window is no own
       window of a later segment but still counts for the overlap rule, so a
       segment inside time granted to its own ONU harms no other ONU and is
       ignored, and one over other ONUs' windows alone is a rogue. The model
       follows the text.
     - ``bmon_second_segment``
   * - DR-50
     - A segment with status collision or errored arrives in its own GATE
       window. The outcome table judged it on time, early or late, while the
       sentence after the table said such a segment outside a discovery
       window is ignored. kd_bmon and the testbench model both judge it.
     - low
     - The specification states that the status counts only in a discovery
       window and for the rogue row, so a damaged segment is judged by time
       against its own window, as it still shows that the ONU answered its
       GATE. No RTL change.
     - kd_bmon bench (phase ``damaged``)
   * - DR-51
     - A good segment of link 0 starts just before a discovery window and
       runs into it, and no other window of ONU 0 is judged. The discovery
       window carries ONU 0 in its record, and kd_bmon took it as a window
       of the segment's own ONU, so the segment was ignored instead of
       raising a rogue alarm and blocking ONU 0.
     - medium
     - A discovery window names no ONU, so kd_bmon registers its same-ONU
       term as false for a discovery window, as the testbench model already
       had it. The term gains one gate and no pipeline stage.
     - kd_bmon bench (phase ``discovery``)
   * - DR-52
     - Link 1's REGISTER_ACK (m = 154) passes ``s_rpt`` just before a write
       of ``CTRL.ENABLE = 0``, so ranging keeps the RTT until the rise. The
       rise sets a START on every link while a discovery request holds the
       ranging unit's port. The intake reads link 1's dynamic word for the
       START, the ranging write follows a clock later, and the START is
       granted and writes the old word back. LINK_STATUS then reads RTT 4714,
       and the START window is placed with it.
     - high
     - kd_ctx tells kd_rpt when an auxiliary write of the dynamic word waits
       and when it lands. kd_rpt issues and decides nothing while it waits,
       the write lands only while every request past its read of the word
       waits in the decision queue, and those entries take the written word
       and recompute their RTT change.
     - ``start_rtt_race``, ``range_rtt_race``, ``a_repoll_keeps_rtt``,
       ``a_dyn_lands_outside_stages``
   * - DR-53
     - Links are ranged one after another while START re-polls keep the
       dynamic RAM busy. kd_ctx answers the RTT write of one link late, after
       the ranging unit has asked for the next link's entry, and the unit
       takes the write's answer as that entry. The next REGISTER record and
       ranging GATE carry a wrong LLID, ONU and length.
     - high
     - kd_disc_range keeps the ``dsc_aux`` port after its RTT write until the
       write's answer has come, and moves the link to ACTIVE only then, so no
       later read of ranging or of a drain can take it. kd_cfg makes only
       reads, and kd_reg_tbl counts the answers of its writes. The kd_disc
       checker counts a write as an open request.
     - ``range_ctx_congest``, kd_disc_range bench (case
       ``late_write_answer``)
   * - DR-54
     - A time load fails a ranging attempt after its GATE has left. The
       ONU's answer to that window arrives after the retry's window has been
       placed, because the backoff and lead are shorter than the round trip,
       and its receive time lies before the new window's start. It fails the
       retry, and so on for every retry, so a healthy ONU fails ranging.
     - high
     - A REGISTER_ACK answers the current window only when its timestamp
       lies in ``[S - RTT_MIN, E - RTT_MIN]``, and any other is ignored. The
       specification's rule changed with the RTL. kd_disc_rec passes the
       timestamp, and kd_disc_range compares it in its first check stage,
       with one more 32-bit register and no added stage.
     - ``range_stale_ack``, ``range_ack_edges``, kd_disc_range bench (cases
       ``stale_ack`` and ``ack_stamp_edges``)
   * - DR-55
     - Weighted mode, two backlogged links of weight 1, B = 1000. Link 0
       opens a cycle and is granted 500 while link 1's REPORT is held. A
       commit raising B to 2000 lands with ``CTRL.ENABLE`` at 0, and after
       the rise link 1's REPORT joins the old cycle and gets the 500 left in
       the ledger. With B lowered to 500 the cycle's grants sum to 750 and
       ``a_cycle_budget`` fires.
     - medium
     - After a commit lands on the idle intake, the next request that is
       accepted and goes to allocation opens a new cycle if any served bit
       is set, so the ledger starts from the new B. The specification's
       Polling cycle states the rule.
     - ``idle_commit_cycle``, ``commit_disabled_cycle``,
       ``a_idle_landing_opens_cycle``
   * - DR-56
     - Three backlogged links of weight 7 and ``B`` 100. The carries lift a
       cycle's shares above ``X``, the ledger trims the last grants, and a
       cut request kept the carry computed before the cut. The trimmed
       quanta were lost and fell on the link served last, which got 2111 TQ
       over 64 cycles against 2133.3 (1.05% short).
     - medium
     - The carry gains 8 integer bits and keeps the quanta of the share that
       the ledger took, so the link is paid them in its next shares.
       kd_alloc writes the carry in the clock after the ledger.
     - ``fair_trim_equal``, ``fair_trim_weighted``, ``fair_trim_tiered``
   * - DR-57
     - A reset of one or two clocks comes while a per-link counter update
       enters a statistics bank and a ``STAT_CMD`` snapshot is in flight.
       The bank rightly drops both, but ``$past`` in its checker had sampled
       the update in a reset clock, so ``a_write_latency`` failed after the
       reset and stopped the run, and ``a_busy_falls`` of the statistics
       registers failed on the BUSY bit sampled before a one-clock reset.
       ``disable iff`` does not cover such history, and ``a_done_latency``,
       the snapshot and cycle checks of kd_stat and the one-clock look-backs
       of kd_bmon, kd_cfg, kd_disc and kd_disc_win had the same form.
     - low
     - Every bound assertion that looks back with ``$past`` or a register of
       an earlier clock starts only once that history lies after reset,
       counted in its checker by the clocks since reset or the previous
       ``rst_n``. Outside that window each checks what it did before. The
       state-transition cover points of kd_ctx no longer count the move into
       the reset state. No RTL change.
     - ``reset_traffic``
   * - DR-58
     - Two leaders of ONU 0 with deadline 0 are queued, the first is
       presented and the second is cancelled late, and the second one's
       follower arrives with that deadline. kd_gq took the last leader
       presented with the follower's ONU and deadline for the follower's own
       leader, so it judged the follower by its own deadline and sent a
       follower GATE without its leader. In the mirror case a leader of
       another ONU presented between a leader and its follower hid the
       leader, and the follower was cancelled alone after its leader was
       sent.
     - high
     - kd_tl marks a follower whose leader it has seen presented, and kd_gq
       marks a queued follower when a leader leaves the head with the
       follower in the run of equal deadlines behind it and no live leader
       between. The own deadline takes the margin of the newest leader, which
       goes back to the one before when the newest is cancelled.
     - kd_gq bench (``follower_cancelled_alone``, ``follower_without_leader``),
       kd_gq proof, ``kd_gq_chk``
   * - DR-59
     - Link 2's first ranging attempt fails on a NACK answer, software
       writes ``CTRL`` = 0, a time load moves ``now`` 45,298 TQ back, and
       ``CTRL`` = 1 follows 20 to 400 clocks later. kd_disc_range left the
       backoff on the load only in a clock with ``CTRL.ENABLE`` 1 and its
       context port free, so the load was lost and the retry waited until
       the new ``now`` reached the old backoff end, up to 2^31 TQ for other
       loads. A load in the two clocks between the failure and the backoff
       state was lost as well, and the end compare turned false again
       2^31 TQ after the end while the retry waited.
     - high
     - The backoff's end is a flag that a load after the failure or the end
       compare sets and the next ranging request clears, so the retry starts
       as soon as ``CTRL.ENABLE`` and the port allow. Registration and
       ranging states that the backoff starts at the failure.
     - ``range_load_disabled``, ``range_load_meets_ack`` and their framed
       lines, kd_disc_range bench (cases ``load_in_disabled_backoff``,
       ``load_in_busy_backoff``, ``long_disabled_backoff``,
       ``load_at_nack``, ``load_at_timeout``), ``kd_disc_range_chk``
   * - DR-60
     - Link 2 is ranging on a silent ONU when software writes ``CTRL`` = 0,
       disables the link by a commit 300 clocks later and then commits it
       on ONU 1 with LLID 0x7F2. kd_cfg freed the drained link at once,
       counted ``DRAIN_DONE`` and queued its event, so the rebinding commit
       passed, and the DEREGISTER sent after the rise read the link's new
       ONU and LLID from the table. ONU 2 was never told to release LLID
       0x7A2.
     - high
     - kd_cfg offers a finished drain to kd_disc while the link is still
       DRAINING and frees it, counts and queues the event in the clock of
       the take, which waits while ``CTRL.ENABLE`` is 0 or the port is busy.
       kd_disc holds commits from the clock after the take until it has read
       the link's ONU and LLID. Configuration and commit and the link state
       table say when the link becomes FREE.
     - ``drain_disabled`` and its framed line, ``kd_cfg_chk``
       (``a_drain_free_enabled``), ``kd_disc_chk`` (``a_defer_for_drain``)
   * - DR-61
     - Link 2 is ranging on a silent ONU when software writes ``CTRL`` = 0,
       disables the link by a commit 300 clocks later and then enables it
       again with its own ONU and LLID. The second commit passed every check
       and landed, but a commit moves only a FREE link to RANGING, so the
       link stayed DRAINING and became FREE with its entry enabled after the
       rise. No REGISTER followed. With ``CTRL.ENABLE`` 1 the same happened
       to a link enabled again before its missed window retired.
     - high
     - A commit fails with the new cause DRAINING (13) when a link enabled
       in shadow is DRAINING as validation starts. Software adds a removed
       link again after its DRAIN_DONE. A drain that ended in RANGING
       instead would have let a landed commit take effect only after the
       drain, which can outlast two polling cycles.
     - ``drain_reenable`` and its framed line, ``kd_cfg_check_chk``
       (``a_draining_fails``, ``a_draining_cause``)
