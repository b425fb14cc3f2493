Kaltern-DBA verification
========================

We sign off the block with one class-based SystemVerilog testbench around both
tops, run in Verilator 5.052, unit benches for the hardest units, bound SVA
checkers in every unit, SymbiYosys proofs of kd_tl and kd_gq at 4 links, two
Murphi models of the protocols, and a table of RTL mutants. Expected values
come from a transaction-level reference model written from the interface
specification, never from the RTL. Where the model and the RTL disagree, the
specification decides which one is fixed.

Testbench
---------

The top module ``kd_tb`` drives a 333 MHz clock and raises ``mpcp_tick``
three times every 16 clocks, so one TQ lasts 16 ns as on the real port. A
test can raise it in every clock instead (``tick_every_clock``). The same
bench runs ``kd_top_frame`` when it is compiled with
``+define+KD_FRAMED``. Tests are selected with ``+TEST=<name>`` and seeded
with ``+SEED=<n>``. Every run starts from random initial state
(``--x-assign unique --x-initial unique`` and ``+verilator+rand+reset+2``)
with assertions on, and stops at its first error. A test prints exactly one
line, ``TEST PASSED <name>`` or ``TEST FAILED <name>: <reason>``, and exits
non-zero on failure.

.. list-table::
   :header-rows: 1
   :widths: 22 22 56

   * - class
     - file
     - job
   * - ``kd_env``
     - ``kd_env.svh``
     - builds and connects the components, owns the clock helpers
   * - ``kd_axil_sw``
     - ``kd_axil_sw.svh``
     - software model: programs the tables through the staging registers,
       polls ``BUSY``, commits, reads status and services interrupts
   * - ``kd_onu``, ``kd_source``
     - ``kd_onu.svh``
     - ONU models with bursty on-off sources, frames of 64 to 1518 bytes and
       RTTs up to 200 us with drift. An ONU obeys each GATE or map entry,
       fills the window with whole frames, ends it with a REPORT, and answers
       REGISTER with a REGISTER_ACK at the ranging window's transmit start
   * - ``kd_mac``
     - ``kd_mac.svh``
     - MAC and receiver: turns ONU traffic into ``s_rpt`` records and
       ``s_burst`` segments with the continuation flag, and drops REPORTs and
       injects misses, drift steps and rogue overlaps on request
   * - ``kd_gate_sink``, ``kd_map_sink``
     - ``kd_mac.svh``, ``kd_map_sink.svh``
     - random backpressure on ``m_gate`` or ``m_map`` up to
       ``KD_GATE_STALL_MAX`` (128) clocks, and a long stall on request
   * - ``kd_ref_model``
     - ``kd_ref_model.svh``
     - allocation, level table, ledger, carries and the grant timeline,
       bit-exact, with link states, tokens, re-polls and commits
   * - ``kd_level_model``
     - ``kd_level_model.svh``
     - the water level by binary search with exact 64-bit sums, shared with
       the kd_fair bench
   * - ``kd_bmon_model``
     - ``kd_bmon_model.svh``
     - expected-window list, segment judgement, retirement, misses,
       quarantine and rogue blocking
   * - ``kd_frame_model``
     - ``kd_frame_model.svh``
     - frame grid, split rule and map checks of the framed build
   * - ``kd_stat_model``
     - ``kd_stat_model.svh``
     - per-link granted, used and wasted quanta, cycle figures and
       utilization sums
   * - ``kd_scoreboard``
     - ``kd_scoreboard.svh``
     - compares every GATE record or map entry with the model and checks the
       four invariants
   * - ``kd_test_base``
     - ``kd_test_base.svh``
     - set-up helpers, a cycle watchdog that fails a test that stops making
       progress, and the end-of-test comparison of every counter and event

Reference model
~~~~~~~~~~~~~~~

The model keeps the level table, the carries and the stored demands as the
specification describes them. The scoreboard reads each grant back from the
GATE length as the GATE leaves, in every mode, and compares it with the model.
A commit is seen by software a few clocks after its commit point, so the model
keeps a copy of the table at every request that could be the commit point and,
once the commit has landed, re-derives the live entries with the new values and
replays the requests from that point. The commit point is taken as the last
request that opened a cycle before the first ``COMMIT_STATUS`` read that shows
the new epoch, because the held request is taken before the swap. When no
logged request opened a cycle, the commit landed on an idle intake, and the
requests logged before software saw the landing are taken as earlier than it.
A REPORT in the replay keeps its record, its window and the stored RTT and
demand from before it, so it is decided again with the new ``RX_TOLERANCE``,
``DRIFT_LIMIT`` and ``QUANTA_SCALE``. A REPORT that the model dropped at
``s_rpt`` between the commit point and the landing is not decided again.

A few internal orders are not visible at the ports, and the model then checks
within the outcomes that remain possible:

* A time load up to 3 clocks after a REGISTER_ACK's ``s_rpt`` transfer
  comes first. The model therefore holds an answer to the placed ranging
  window for those clocks and judges it in the fourth, with the ``now`` of
  its transfer. A load in those clocks drops it, and no time-out is taken
  while it is held.
* A START is known when the REGISTER_ACK is judged, and a zero entry for a
  quarantined link when its REPORT passes ``s_rpt``, but the intake serves
  both a little later. The model writes them at once and accepts, for the
  next two ``s_rpt`` requests, the grant computed with or without them. A
  link ranged while ``CTRL.ENABLE`` is 0 gets its START at the rise.
* The rise of ``CTRL.ENABLE`` releases the pending re-polls together, and
  the intake takes REPORTs between them at points the ports do not show. The
  model logs every request from the rise until each released re-poll, and
  every request taken before the last of them, has shown its GATE, and
  holds their grant checks until then. Windows are placed in intake order
  and start at or after SEI, so the window starts give the intake order. The
  model checks that order against the intake rules and then allocates the
  logged requests again, in that order, from the table, carries, served bits
  and ledger of the rise. The released re-polls must follow link order from
  some link on, because the specification leaves open where the round-robin
  resumes, and a START behind a dropped window entry may come anywhere.
  REPORTs must keep their ``s_rpt`` order, and no REPORT of a served link may
  precede the released re-poll of an active link that is not served. A rise
  with a request in flight, or a fall, time load, commit, block, zeroing
  table request or cancelled GATE before the log closes, leaves the logged
  requests checked in the model's own order (all re-polls first), which is
  exact only while the released re-polls carry no demand. The statistics
  model keeps the cycle openings of the model's own order.
* The discovery unit takes a drained link's DEREGISTER a few clocks after
  the drain finishes, or after the rise when ``CTRL.ENABLE`` was 0. The model
  frees the link, counts ``DRAIN_DONE`` and queues the event at the drain or
  at the rise, so a status read in those clocks is not judged. It keeps the
  ONU and LLID the link held when its drain finished, or those of the
  attempt's REGISTER when ranging gives up, and checks every DEREGISTER
  record against them.
* A CANCEL is learned only when the link's next GATE carries a later serial.
  Its grant is checked against ``[base, base + D]`` under the ledger cap, and
  the link's carry becomes a range that each observed grant narrows until it
  is exact again.
* Placement happens between the REPORT's ``s_rpt`` transfer and the GATE's
  ``m_gate`` transfer. When SEI or the bundle tail sets the start, the model
  predicts ``S`` exactly. When ``t + RTT`` sets it, the scoreboard checks
  that ``S - RTT - GATE_LEAD`` lies within the values ``now`` took in that
  interval, with the ``GATE_LEAD`` of a value set of the window (below), and
  the model continues from the observed ``S``.
* Every window is judged with the global values of its placement clock, not
  those active when it leaves or is checked. The model keeps the value sets
  of the last 64 epochs, each with its epoch number and the span of ``now``
  in which it can have been active. Software polls ``COMMIT_STATUS`` until
  the commit is done, and the swap clock lies between the last read that
  shows the old epoch and the first that shows the new one. The old set's
  span ends at the second of these reads and the new set's span starts at
  the first. A window's placement clock lies between its request's intake
  and its GATE (in the framed build, its map header), and no later than
  ``S - RTT - GATE_LEAD``. For a discovery window the interval opens at the
  previous discovery GATE, or in the framed build ``LOOKAHEAD + MAP_LEAD``
  before its start. The window is judged with the sets whose span meets that
  interval, each only with a placement clock inside its own span.
* A commit waits until no request of an older epoch than the current one
  remains before the timeline, so a GATE window is placed in its request's
  epoch or in the next one. Only those two sets are kept for it, however
  many commits land in its interval, and the set of the next epoch only when
  its span meets the interval. ``GATE_LEAD``, ``LOOKAHEAD``, ``MAC_MARGIN``
  and ``RX_TOLERANCE`` of the placement are taken from these sets for every
  window.
* No port shows the swap clock in these tests, because the interrupt
  service leaves ``COMMIT`` out of ``IRQ_ENABLE``, so a window whose interval
  meets both spans keeps both sets and passes with either. A discovery or
  ranging window has no request whose epoch the model knows, so it keeps
  every set whose span meets its interval.
* A discovery window keeps the sets whose ``DISC_PERIOD`` is not zero and
  whose ``RTT_MIN``, ``RTT_MAX``, ``DISC_OH`` and ``DISC_SPREAD`` give its
  length and, in the framed build, the RTT its entry carries. None left is
  an error. Its open-table entry takes ``RTT_MAX`` and ``RX_TOLERANCE`` from
  the first set kept.
* A leader's transmit deadline, which decides whether a follower may join
  it, uses the ``MAC_MARGIN`` of the leader's own placement sets.
* A cancelled window never reaches the model, so for the next eight
  placements its spacing bound is only a lower limit.
* For ranging, the model takes the values of an attempt when its REGISTER is
  presented. The clock in which the timeline takes the REGISTER is not
  visible, so while a commit is pending, or within 100 TQ after software has
  seen one land, both value sets are kept. The ranging window's length and,
  in the framed build, the RTT its map entry carries pick one, and that
  entry must carry the ``RTT_MIN`` of the set picked. A test whose commits
  leave two sets with one length and RTT fails as unable to tell.
* The model carries SEI through a time load at its distance ahead of ``now``,
  and accepts one gap before the first window after the load, within
  ``LOOKAHEAD``, for the windows the load discarded.

Every other grant is checked exactly.

The burst monitor model keeps its own expected-window list, filled from the
windows seen on ``m_gate`` in start order, and judges every ``s_burst``
segment at its transfer by the candidate rule of the specification. A link
that waits for the retirement of a window whose REPORT was lost is exempt
from the two-cycle invariant until ``E + MISS_TIMEOUT``. The model holds no
cancelled window, so its checks of the open discovery-window table (eight
entries) and of the expected-window list (512 entries) can only count fewer
windows than the block holds.

The statistics model takes granted quanta from each GATE presented and used
and wasted quanta from each window the burst monitor model finishes. A cycle
opening is known as a range of ``now``: ``[n, n + 3]`` TQ for a REPORT, and
2 TQ before to 8 TQ after its cause for a re-poll. ``CYCLE_COUNT`` is compared
exactly when no re-poll was accepted within 12 TQ of a REPORT.

In the framed build the model keeps the frame grid from the headers it has
checked. A header must carry the next number, start where the previous frame
ends, and have a ``FRAME_LEN`` that was active at some time from
``LOOKAHEAD`` before the frame to its header. A header is presented no
earlier than ``F_k - MAP_LEAD`` and, when the previous map left before that,
at most ``KD_MAP_CLOSE_LAT`` (16) clocks after it. The deadline
``F_k - RTT_MAX - MAC_MARGIN`` takes the value sets whose span meets the time
from ``F_k`` less the largest ``MAP_LEAD`` the frame can have had to its
header, because the close lies in it. A header presented exactly 1 TQ after
the deadline, or late under one of these sets and not under another, may
count ``MAP_LATE`` either way.
A window is checked once its last part has left: the parts' data must sum to
the model's grant, and the model rebuilds the parts from the first start with
the split rule. ``MAP_FULL`` must lie between the model's count and that
count plus the moves the model could not place in time.

Invariants
~~~~~~~~~~

The scoreboard fails a test on any of these, on ``m_gate`` records in the
polling build and on map entries in the framed build:

#. Burst windows at the OLT never overlap. A leader starts no earlier than
   the previous end plus that ONU's laser-off and guard, and a follower no
   earlier than the previous end.
#. The grants of one polling cycle never exceed ``CYCLE_BUDGET``, and each
   grant equals the model's.
#. Every active link is granted within two polling cycles. In the framed
   build this bounds the request, and the end-of-test check that every
   request has its window bounds the map.
#. No link outside the active state is ever granted.

The scoreboard also checks the spacing bound on every window and part in start
order (its ``S - T`` is later than the reach eight places before it, each ``T``
the ``RX_TOLERANCE`` of its placement, taken at the lowest value that can apply
around a commit), and that the windows on both sides of a time load keep their
order in physical time.

Checkers
~~~~~~~~

Every unit has a bound checker (``dv/checkers/kd_<unit>_chk.sv``) with the
local rules: stable payload while valid and not ready on every record bus,
``m_gate`` valid never falling without a transfer, deadline order out of
kd_gq, FIFO and queue counts in range, at most one of awaiting and busy per
link, no swap while an old-epoch request is in flight, and no two units
strobing one counter in a clock. The checkers also hold the cover points of
the test plan. They are bound in the top-level testbench and in the unit
benches.

``disable iff (!rst_n)`` stops a property only in reset, while ``$past`` and
the checkers' own registers of earlier clocks keep what they sampled there.
Every check that looks back therefore starts once its history lies after
reset, because a reset drops what was in flight.

Test plan
---------

Each line of ``dv/tests.list`` is one run, ``<test> <seed>`` on the polling
build, ``frame:<test> <seed>`` on the framed build or ``unit:<bench> <seed>``
for a unit bench at a seed beyond the first, optionally followed by
``xfail <reason>``. Every unit bench also runs once with seed 1. A line that
carries ``xfail`` is a known issue, and its failure is listed and not
counted. Every test with traffic runs the four invariants and ends with the
counter and event comparison.

Registers, bring-up and steady state
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - test
     - drives
     - checks
   * - ``model_check``
     - the reference model alone on hand-worked cases
     - validation causes, LOOKAHEAD bound to the TQ, limited grants
   * - ``regmap``
     - every register, table command and commit error cause
     - reset values, ``SLVERR`` on gaps, read-only and W1C bits, command
       read-back after writes to other registers, LIMITED_SUM and BASE_SUM at
       the edge, registration FIFO order and overflow
   * - ``link_add`` (seeds 1 and 7)
     - one link added by a commit
     - REGISTER, ranging GATE, REGISTER_ACK, ACTIVE, RANGED event, first GATE
   * - ``reset_traffic``
     - reset in mid-traffic with a GATE presented and stalled, then a reset
       of one or two clocks while a counter update enters a statistics bank
       and a ``STAT_CMD`` snapshot is in flight, each followed by an
       AXI4-Lite access and an ``s_rpt`` record in the first clock after it
     - after each reset, neither accepted before the second clock, every
       register, token and counter at reset value, traffic again
   * - ``steady_16``
     - 16 links, bursty traffic, limited mode, time scale 16
     - every GATE against the model, ledger never binds after the first
       cycle, at least 32 windows checked after the bring-up
   * - ``steady_256``
     - 256 links two an ONU, overheads of 1 and 2 TQ, ``GMAX`` and ``B``
       divided by 8 (about five cycles), ranged at ``GATE_LEAD`` 72 without
       drift and with every REPORT lost
     - bundles every cycle, shared guard, no miss or overlap, 1,000 windows
       and a follower or more checked after the bring-up
   * - ``bundle``
     - 8 links two per ONU, backlogged and on-off
     - at least 15 followers

Allocation
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - test
     - drives
     - checks
   * - ``alloc_model_check``
     - the model alone: levels over one and two entries, carries at weight 1
       of 3, START and CANCEL demands, tiered base, peak and reserve
     - hand-worked values (carry steps 33, 33, 33, 34)
   * - ``min_grant``
     - 56 backlogged and 200 idle links, ``MIN_GRANT`` 4, ``B`` 125000
     - the ledger does not bind after the first cycle
   * - ``limited_starve``
     - 16 backlogged links, ``GMAX`` and ``B`` divided by 8, a budget one TQ
       short of LIMITED_SUM, then at it
     - cause LIMITED_SUM, then no link starved and every full grant ``GMAX``
   * - ``ledger_binds``
     - 256 links, ``B`` 3906, 56 backlogged and 200 idle with ``MIN_GRANT``
       4, moved from limited to weighted mode by a commit once the demands
       are in the level table, then the idle ones bursty (run by
       ``ledger_binds_tiered`` only)
     - no grant cut below its base, the ledger binds at least three times
       with the unserved reserve in force
   * - ``ledger_binds_tiered``
     - ``ledger_binds`` with ``MIN_GRANT`` set by the commit into weighted
       mode, then tiered mode
       with F and A that grow the bases after the excess is taken
     - the checks of ``ledger_binds``, then at least three binds with an
       assured part in the reserve (``c_ledger_binds_tiered_assured``)
   * - ``fair_weighted``, ``fair_tiered``
     - 32 links with weights 1 to 64, on-off sources, time scale 128
     - each share over 64 cycles against the weighted max-min allocation,
       see Fairness
   * - ``fair_trim_equal``
     - three backlogged links of weight 7, ``B`` 100
     - each share over 64 cycles within 1% of 2133.3 TQ
   * - ``fair_trim_weighted``
     - 16 backlogged links of weights 40 to 255 on four ONUs, ``B`` 1200
     - each share over 64 cycles within 1% of the exact weighted max-min
       allocation, with no ledger cap in it
   * - ``fair_trim_tiered``
     - ``fair_trim_weighted`` in tiered mode with F 0 to 29, A 0 to 39, a
       peak on every third link and ``MIN_GRANT`` 5
     - the check of ``fair_trim_weighted``
   * - ``latency_modes_limited``, ``latency_modes_weighted``,
       ``latency_modes_tiered``
     - 256 active links in bundled pairs, one REPORT every 32 clocks, START
       re-polls of two re-added links
     - ``s_rpt`` to ``m_gate`` at most 96 clocks, the REPORT rate held
   * - ``reconfig_weighted``, ``reconfig_tiered``
     - ten random commits during traffic (weights, F, A, P, ``B``, ``MODE``,
       ``MIN_GRANT``, ``GMAX``, two links added or removed)
     - every commit within two polling cycles, every grant exact
   * - ``fair_rederive``
     - eight weight changes on 32 backlogged links, each committed during
       long ``m_gate`` stalls
     - grants of old-epoch requests match their own epoch, and at least one
       old-epoch request was in flight per commit
   * - ``commit_rederive``
     - 256 live links, commits of one weight, 16 weights, ``MIN_GRANT``,
       ``GMAX`` alone, 16 unchanged entries, F and A of four links in
       weighted, then tiered mode
     - one table request per changed key (1, 16, 256, 0, 0, 0 and 4) between
       swap and release, within the specified hold
   * - ``table_zero``
     - six links, a drift quarantine and a removal by commit
     - exactly one zeroing table request each, none for other links
   * - ``commit_hold``
     - 256 active links, commits changing 1, 16 and 256 links and ``MODE``
     - prints the latency of the held request, no bound
   * - ``commit_latency``
     - 256 active links at one REPORT every 32 clocks in each mode, commits
       of 1, 16 and 256 entries, one parameter, and the mode
     - latency around each commit at most 96 clocks into limited mode, and
       96 clocks plus the specified hold in weighted and tiered mode

Timeline and corner cases
~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - test
     - drives
     - checks
   * - ``sei_behind``
     - sparse REPORTs on an idle port, mixed with bursts
     - starts set by ``t + RTT`` and by SEI
   * - ``wrap_in_grant``
     - ``now`` loaded close to 2^32
     - windows, deadlines and REPORT window checks across the wrap
   * - ``all_zero``
     - every link reports zero
     - zero grants with a window of ``r``, cycle ``N(r + g)``, no link skipped
   * - ``drift_after_grant``
     - RTT steps below and past ``DRIFT_LIMIT`` after a grant
     - the outstanding window keeps its placement, the next uses the new RTT,
       the large step quarantines and reranges
   * - ``remove_in_gq``
     - a link disabled while its GATE waits behind a stall
     - the GATE is sent, the link drains to FREE with DRAIN_DONE and
       DEREGISTER, then is added again
   * - ``remove_pending``
     - a link disabled with a pending CANCEL, and with its REPORT held at the
       commit point
     - both drain to FREE
   * - ``bundle_cancel``
     - an ``m_gate`` stall that passes a bundle's deadline
     - leader and follower cancelled together, the tail follower reclaimed
   * - ``follower_deadline``
     - a presented leader stalled past the follower's deadline
     - the follower takes its own deadline and is not cancelled repeatedly
   * - ``gate_stall``
     - ``m_gate_tready`` low for ``KD_GATE_STALL_MAX`` clocks across the
       head's deadline
     - the presented record leaves, later ones are cancelled at their
       deadlines
   * - ``lookahead_min``
     - RTT 200 us and the smallest ``LOOKAHEAD`` the commit check takes
     - no grant held for good, two-cycle bound met
   * - ``lookahead_cycle``
     - ``LOOKAHEAD`` of one window, one TQ short of a cycle span, and at it
     - cause LOOKAHEAD twice, then accepted
   * - ``time_load``
     - time loads by a small step and by more than 2^31, with GATEs queued
       and tokens out
     - queued GATEs dropped, every link granted within two cycles,
       ``TIME_LOAD`` and its interrupt
   * - ``time_load_presented``, ``frame:time_load_presented``
     - eight backlogged links and discovery, loads back, forward and to the
       same value with every window type in flight (framed: ``FRAME_LEN``
       shortened before the second load)
     - no window after a load starts before the end of one sent before it,
       on the new time base (DR-21), the framed line xfail
   * - ``overlap_twice``
     - SEI forced back to ``now`` in two placements, 8 backlogged links
     - both windows moved behind their predecessors, ``OVERLAP`` 2, two
       OVERLAP events in order
   * - ``commit_traffic``
     - commits of ``GMAX`` and ONU overheads during traffic, one link removed
       and one added
     - every commit within two cycles, the removed link drains, the added
       one is granted
   * - ``commit_disabled``
     - a commit with ``CTRL.ENABLE`` at 0 and REPORTs held at the MAC
     - it lands without traffic, the register file is free after it, traffic
       resumes on the new value
   * - ``commit_disabled_cycle``
     - two backlogged links of weight 1, link 1's REPORT held while link 0
       opens a cycle, then ``B`` moved from 1000 to 2000, and later to 500,
       by a commit with ``CTRL.ENABLE`` at 0
     - link 1's REPORT opens a cycle (``CYCLE_COUNT``) and is granted half
       the new budget, 1000 and 250, with the cycle within its budget
   * - ``start_over_cancel``
     - a pending CANCEL when ``CTRL.ENABLE`` rises or ``ONU_UNBLOCK`` is
       written
     - the link is granted again exactly once

Intake
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - test
     - drives
     - checks
   * - ``drop_llid``
     - REPORTs in link 2's window with foreign, broadcast and bad LLIDs, and
       bad copies meeting link 3's RETIRE at the intake
     - each counts ``DROP_LLID`` and leaves the token, every RETIRE granted
   * - ``repoll_stale``
     - a CANCEL and a RETIRE waiting while disabled, a time load, then enable
     - nothing counted while disabled, both ``DROP_STALE`` after enable, the
       links restart with the next serials
   * - ``two_ends``
     - a held commit-point REPORT, six REPORTs behind it, four drifting
       REPORTs 28 to 38 clocks later
     - new-epoch grants, four links quarantined, zeroed and reranged, a grant
       and a table request of one epoch ending in one clock (``c_two_ends``)
   * - ``cycle_repoll``
     - one link with five lost REPORTs, so RETIREs open cycles
     - the four cycle figures within the model's range after 14 openings
   * - ``restart_repolls``
     - 256 weighted links, every window retired while disabled, then 256
       RETIREs released as traffic starts
     - every active link granted within two of the intake's own cycles
   * - ``restart_latency``
     - ``restart_repolls`` with silent links and ``MIN_GRANT`` 3 (12 TQ a
       pair of idle windows), REPORTs one every 32 clocks from the release
     - ``s_rpt`` to ``m_gate`` at most 96 clocks during and after the
       release, the REPORT rate held (xfail, see below)
   * - ``restart_order``
     - 24 weighted backlogged links, three rounds in which 16 lose a REPORT
       and hold a RETIRE at the enable while the others' REPORTs wait
     - every grant against the model's replay in window-start order, that
       order against the intake rules, at least one grant a run that the
       order changes
   * - ``enable_fall``
     - writes of ``CTRL.ENABLE = 0`` with response clock ``b`` from
       ``s - 3`` to ``s + 12`` of a RETIRE set in ``s``, then falls amid
       released re-polls
     - the RETIRE pending for ``b <= s + 2`` and granted for ``b >= s + 3``,
       REPORTs judged on the enable of their transfer
   * - ``drop_token_window``, ``frame:drop_token_window``
     - copies of a REPORT, one byte longer, 0 to 128 clocks after it
     - each counts once as ``DROP_TOKEN`` or ``DROP_WINDOW``, the outcome
       changes once over the sweep, none granted
   * - ``drop_report``
     - REPORTs lost by the MAC after on-time bursts, then a drift step past
       the window
     - granted again after ``E + MISS_TIMEOUT`` within one cycle, no miss,
       then ``DROP_WINDOW``, quarantine and reranging
   * - ``report_edges``
     - REPORT copies one TQ outside and exactly on both ends of the window
       at ``RX_TOLERANCE`` 13, then at 5 after a commit with the window out
     - ``DROP_WINDOW`` with the token kept outside, granted on the edge
   * - ``drift_edges``
     - REPORTs measuring exactly ``DRIFT_LIMIT`` (11) above and below the
       stored RTT, then 12 below and above
     - accepted with the new RTT in ``LINK_STATUS``, then ``DROP_DRIFT``,
       the QUARANTINE event and interrupt, and reranging
   * - ``queue_convert``
     - queue lengths across a rounding step and saturation at
       ``QUANTA_SCALE`` 3277, 65536 and 131071, each new scale committed on
       a held commit-point REPORT, then commits lowering ``RX_TOLERANCE`` to
       5 and ``DRIFT_LIMIT`` to 11 on held REPORTs that pass only the old
       values, then a lost REPORT
     - each demand in ``LINK_DYN`` against the test's own conversion with
       the new scale for the held REPORT, ``QUEUE_SAT``, ``DROP_WINDOW``
       with the token kept and ``DROP_DRIFT`` with quarantine at the
       release, and a zero demand after the RETIRE
   * - ``start_rtt_race``
     - eight links added one at a time beside a busy link, each REGISTER_ACK
       passed after a write of ``CTRL.ENABLE = 0`` and the rise made 5,000
       clocks later, with discovery windows every 800 TQ
     - each link ACTIVE with its measured RTT in ``LINK_STATUS`` and its
       windows placed with it (DR-52)
   * - ``idle_commit_cycle``
     - two backlogged weighted links, one REPORT held after the other link
       opened a cycle, then commits raising B from 1000 to 2000 and cutting
       it to 500 that land with ``CTRL.ENABLE`` at 0
     - the held REPORT opens a new cycle and is granted half of the new B
       (DR-55)

``restart_latency`` prints the maximum and mean latency of the REPORTs taken
during the release, of those up to the last one above 96 clocks, and of the
rest. Its figures are in the README under Measured results.

In ``restart_order`` the other links' REPORTs wait at the MAC from the clock
after a cycle opens, and the 16 RETIREs zero their links' table entries. The
test also checks the REPORTs taken between the RETIREs.

``enable_fall`` holds no REPORT at the MAC around the disabling writes, and
link 0 is polled by its retirements for the sweep of ``b``. Then 64 weighted
links get one released RETIRE each, and the enable falls after 1, 5 or 9
REPORTs with at least 16 re-polls still pending. REPORTs transferred before
the response clock must be granted and later ones count ``DROP_DISABLE``.
``RPT_ACCEPT``, ``DROP_DISABLE`` and ``REPOLL`` are compared with the model.

Burst monitoring and recovery
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - test
     - drives
     - checks
   * - ``miss_quarantine``
     - ``MISS_LIMIT + 1`` unanswered windows, and an ONU that ignores its
       ranging GATEs with ``RANGE_RETRIES`` 1
     - quarantine, reranging and polling again, then RANGE_FAIL, DEREGISTER
       and FREE for the silent ONU
   * - ``early_late``
     - bursts early and late by more than ``RX_TOLERANCE``, each round ended
       on time
     - counts match, no quarantine, exactly ``RX_TOLERANCE`` off is on time
   * - ``rogue_block``
     - a segment of a disabled link of ONU 4 in link 1's window, then an
       undecoded segment
     - ROGUE event, ONU 4 blocked and not granted, ``ONU_UNBLOCK`` restores
       it, 0xFF for the undecoded one
   * - ``block_new_link``
     - a link entry written and committed while its ONU is blocked
     - ``LINK_STATUS`` shows the block, ``DROP_STATE``, no GATE until
       unblocked
   * - ``bmon_reclaim``
     - three long stalls that cancel GATEs, windows 2 TQ long with a 1 TQ
       guard
     - no ROGUE, miss, early or late count, every link ACTIVE
   * - ``bmon_close_windows``
     - six links with windows 0 to 2 TQ apart, one missed window a round
     - one miss a round, counters as modelled, a window past the first two
       judged
   * - ``bmon_list_full``
     - 32 zero-grant links with ``MISS_TIMEOUT`` 10,000 TQ
     - list full with a window waiting, none lost or sent twice,
       ``IRQ_STATUS.DEADLINE`` allowed
   * - ``miss_saturation``
     - ``MISS_LIMIT`` 255, ``MISS_TIMEOUT`` 8 TQ and 300 misses in a row,
       then the limit at 254
     - ACTIVE at a saturated count, then quarantine with count 255
   * - ``burst_drop``
     - records of types 0, 2 and 15 in a muted window of link 1, then
       segments past every window with ``CTRL.ENABLE`` at 0
     - ``BURST_DROP`` 3 and the window a miss, then ``BURST_DROP`` for every
       record while disabled and no rogue alarm
   * - ``bmon_second_segment``
     - a copy of an on-time segment of link 2 just after the original, then
       a segment of link 2 inside a window of another ONU
     - the copy ignored with no rogue alarm, block or count (DR-49), then a
       rogue alarm that blocks ONU 2, link 2's amounts counted once
   * - ``event_overflow``
     - RANGED, quarantine, rogue and drain events raised close together past
       the 32-entry FIFO, none read
     - events read are ones raised, the rest ``EVT_OVF``,
       ``IRQ_STATUS.OVERFLOW``

Discovery and ranging
~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - test
     - drives
     - checks
   * - ``disc_window``
     - discovery turned on by a commit under traffic, REGISTER_REQs at the
       window edges, then ``DISC_PERIOD`` back at zero
     - window period within 64 TQ, edges taken or dropped as specified
   * - ``discovery``
     - five unregistered ONUs with a ``DISC_SPREAD`` of 40 TQ, collisions
     - every ONU registered and ranged, ``DISC_OPEN`` and ``DISC_COLL`` as
       modelled, ``DROP_WINDOW`` and ``DROP_MALF`` cases
   * - ``commit_in_disc``
     - six commits as a discovery GATE leaves, one changing ``DISC_PERIOD``
     - each lands within two cycles, no window moved or dropped
   * - ``commit_behind_disc``, ``frame:commit_behind_disc``
     - with no link, a commit just after a discovery window is placed sets
       ``DISC_PERIOD`` to 0 and raises ``RTT_MAX`` and ``GATE_LEAD``
     - the window leaves after the commit is seen, is judged with the values
       of its placement, and no window follows it
   * - ``disc_overlap_windows``, ``disc_overlap_windows_256``
     - ``DISC_PERIOD`` below the polling cycle, eight discovering ONUs,
       REGISTER_REQs at every window edge, 14 pairs with a REPORT outside
     - every edge as specified, a request taken by an older window, gaps of
       at most five periods and 500 TQ, two ``DROP_WINDOW`` per pair
   * - ``commit_at_register``
     - one ranged link whose ONU ignores its ranging GATEs, and commits
       landing clock by clock across the start of its next attempt
     - every ranging window against the values of its REGISTER, the link
       ranged at the end (``c_commit_before_range``, ``c_onu_read_again``)
   * - ``disc_drop_sweep``
     - a REGISTER_REQ outside every discovery window and a train of six
       REPORTs outside theirs, 0 to 6 clocks apart, both orders, 12 silent
       links
     - seven ``DROP_WINDOW`` per train and ``REG_REQ`` against the model
   * - ``commit_in_ranging``
     - commits stepping ``RTT_MAX``, ``RX_TOLERANCE``, ``MISS_TIMEOUT`` and
       ONU overheads during attempts with NACKs, time-outs, early-stamped and
       late ACKs, and drift
     - every attempt judged on the values of its REGISTER, an early ACK
       while disabled ignored
   * - ``range_ack_edges``
     - REGISTER_ACKs 1 TQ outside each bound of the check (LLID,
       ``[S, E + RX_TOLERANCE]``, ``[RTT_MIN, RTT_MAX]``), an ACK of a link
       waiting its turn, ACKs stamped 1 TQ outside
       ``[S - RTT_MIN, E - RTT_MIN]``, then ACKs at ``E + RX_TOLERANCE`` with
       ``RTT_MAX`` and at ``S`` with ``RTT_MIN``
     - each refused ACK ends its attempt before the time-out, the waiting
       link's ACK and the ones stamped outside ignored, both links ACTIVE with
       exactly those RTTs and on time
   * - ``disable_in_ranging``
     - REBIND commits, a RANGING and a QUARANTINED link disabled while
       another is ranged
     - cause REBIND twice, both drain to FREE without REGISTER, the ranged
       link becomes ACTIVE
   * - ``disc_place_at_load``
     - 24 time loads one clock apart across a discovery window falling due
     - REGISTER_REQs judged against windows sent after the load only
   * - ``range_rtt_race``, ``frame:range_rtt_race``
     - ``CTRL.ENABLE`` low in the clock after link 1's valid REGISTER_ACK
       and high 5,000 clocks later with a discovery window due
     - ``LINK_STATUS`` RTT and the RANGED event equal to the ONU's round
       trip of 154 TQ, every later window placed with it
   * - ``range_ctx_congest``
     - ``mpcp_tick`` in every clock, eight links ranged one after another
       while the intake serves the START re-polls of every link
     - each REGISTER record and ranging GATE with its own link's LLID and
       ONU, one ranging window of 46 TQ per link
   * - ``range_stale_ack``
     - a time load 100 TQ forward during link 2's first attempt, the ONU's
       answer to that window arriving after the retry's window is placed
     - the stale answer ignored, link 2 ACTIVE with its RTT of 300 TQ after
       two ranging GATEs
   * - ``range_load_disabled``, ``frame:range_load_disabled``
     - a NACK that fails a new link's first attempt, then a time load during
       the backoff, 5,000 to 60,000 TQ back and then more than 2^31 TQ
       forward with ``CTRL.ENABLE`` 0 from just before the load until 20 to
       400 clocks after it, and once with ``CTRL.ENABLE`` 1
     - the retry's REGISTER within 192 clocks of the rise or the load (one
       frame later in the framed build), the link ACTIVE with its RTT of
       300 TQ after two ranging GATEs, within the time the timeline rule
       gives a fresh attempt
   * - ``range_load_meets_ack``, ``frame:range_load_meets_ack``
     - a new link's first ranging window answered by the test and a time
       load 2,000 to 5,000 TQ back 0 to 6 clocks after the answer's
       ``s_rpt`` transfer: a valid answer at every offset with ``BACKOFF``
       4, a NACK at 4 to 6 clocks with ``BACKOFF`` 16, once with
       ``CTRL.ENABLE`` 0 at the load, and no answer with the load in the
       first clock in which ``now`` has passed ``E + MISS_TIMEOUT``
     - at 0 to 3 clocks the answer ignored and the link ranged by the retry,
       whose REGISTER follows the load within 15 TQ and 192 clocks, after two
       ranging GATEs, at 4 to 6 clocks the link ranged by the answer after
       one, and after a NACK or the time-out the retry's REGISTER within
       192 clocks of the load or the rise, every link ACTIVE with its RTT of
       300 TQ (REGISTERs one frame later in the framed build)
   * - ``drain_disabled``, ``frame:drain_disabled``
     - a new link on a silent ONU, ``CTRL.ENABLE`` 0 up to 3,000 clocks after
       its ranging GATE, a commit that disables it 300 clocks later (0 to 40
       and 1,000 to 3,000 clocks in two more rounds), then a commit that
       gives it ONU 1 and another LLID, and a rise 200 clocks later, and
       once with ``CTRL.ENABLE`` 1 throughout
     - the link DRAINING with ``DRAIN_DONE`` unchanged until the rise, the
       rebinding commit failing with REBIND, the DEREGISTER after the rise
       carrying the link's own ONU and LLID, then FREE with its count and
       DRAIN_DONE event, and with ``CTRL.ENABLE`` 1 the link FREE at once
       and the rebinding commit landing
   * - ``drain_reenable``, ``frame:drain_reenable``
     - link 2 removed during its ranging attempt with ``CTRL.ENABLE`` 0
       (falling 0 to 3,000 clocks after its ranging GATE), then removed
       again with ``CTRL.ENABLE`` 1 after 2,000 to 6,000 clocks of traffic
       while it awaits a window its ONU leaves unused, each time followed
       by a commit that enables it with its own ONU and LLID
     - both commits failing with DRAINING, epoch unchanged and the link
       still DRAINING, the DEREGISTER with its own ONU and LLID after the
       rise or after the window retires, then FREE with its count and
       event, and the same shadow entry landing after that, with one new
       ranging GATE after the DEREGISTER, the link ACTIVE, granted and
       RANGED with its round trip
   * - ``leave_disabled``, ``frame:leave_disabled``
     - with ``CTRL.ENABLE`` 0, a ranging attempt on a silent ONU that gives
       up, an ACTIVE link removed while it holds a token, another whose token
       a time load took, a RANGING link removed between attempts and a
       QUARANTINED link removed after a drift step, one round each
     - each link kept in its state with no count, event or DEREGISTER until
       the rise, a commit that rebinds it failing with REBIND, then one
       DEREGISTER with its own ONU and LLID, FREE, and the count and event of
       its path, and no REGISTER after a removal
   * - ``range_ack_disabled``, ``frame:range_ack_disabled`` (xfail)
     - a new link's ONU answers its ranging window validly while
       ``CTRL.ENABLE`` is 0, then the link is removed
     - the link ACTIVE with its RTT of 300 TQ before the rise, then drained
       at the rise as in ``leave_disabled``

``commit_behind_disc`` raises ``RTT_MAX`` by 200 TQ and ``GATE_LEAD`` by
500 TQ, and a commit lands once validated because no link is active. The
polling build holds the window's GATE for ``KD_GATE_STALL_MAX`` clocks,
which is shorter than a validation, so the commit is written before the
placement and aimed into the stall (a missed round moves it by 4 TQ). The
framed build sends the window's map about ``MAP_LEAD`` (1,000 TQ) later. The
placement check covers the length, the RTT and ``S - RTT_MIN - GATE_LEAD``
within the placement interval.

``disc_overlap_windows_256`` uses a period of 3,500 TQ, below the shortest
polling cycle its links can have (3,674 TQ with every link bundled, 4,864 TQ
with none). Its bring-up leaves windows in ranging order, so seed 302 bundles
74 links and gives 4,346 TQ, as the model's cycle openings do.

``commit_at_register`` runs 40 silent links beside the ranged one. Its
commits change the ranged ONU's overheads, ``RX_TOLERANCE``, ``RTT_MIN`` and
``RTT_MAX`` and land across the attempt's ONU word read, REGISTER record and
ranging request, in two trials while the GATE queue is held full so that
the REGISTER record waits for the timeline. The four invariants are checked
throughout.

Spacing bound
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - test
     - drives
     - checks
   * - ``bmon_spacing``, ``frame:bmon_spacing``
     - ten and sixteen idle links on one ONU beside two on another, bursts 6
       to 8 TQ early or late, a lost follower every other round
     - ``BURST_OK`` equal to bursts sent, ``BURST_MISS`` to those lost, no
       rogue alarm, the bound ends a bundle in each run
   * - ``bmon_spacing_raise``
     - ``bmon_spacing`` with ``RX_TOLERANCE`` raised from 8 to 12 under
       traffic and lowered back, segments moved up to their own window's ``T``
     - ``BURST_OK`` and ``BURST_MISS`` as sent and lost, no rogue alarm or
       block, the other burst counters against the model

``bmon_spacing`` also runs with all 254 free links on ONU 0 when
``+SPACING_LINKS=254`` is given. In ``bmon_spacing_raise`` windows of both
tolerances are listed together. Right after the raise one old window is lost
and the old window eight places later is sent exactly 8 TQ early, so the test
fails on a burst monitor that judges with the active value.

Statistics
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - test
     - drives
     - checks
   * - ``stat_counters``
     - 24 links with bundles, brought up with every REPORT lost, on-off
       traffic and one fault every 3,000 clocks (muted window, lost REPORT,
       over-reported segment, early or late burst)
     - every link's counters equal to the model, granted equal to used plus
       wasted, cycle figures in range
   * - ``stat_read_clear``
     - snapshots with clear under traffic, 16 pairs of ``STAT_CMD`` writes
       one clock apart, ``CNT_CLEAR``
     - ``SLVERR`` while ``BUSY`` leaves the first snapshot, sums exact,
       cleared figures

Performance
~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - test
     - drives
     - checks
   * - ``latency``
     - 256 active links in limited mode, one REPORT every 32 clocks
     - ``s_rpt`` to ``m_gate`` at most 96 clocks
   * - ``util_limited``
     - N = 16, one backlogged link, limited mode, time scale 8
     - granted utilization against ``Gmax / (Gmax + N(r + g))``, and the
       block's ``UTIL_GRANTED`` against the scoreboard
   * - ``util_p2``
     - as ``util_limited`` in weighted mode with ``B = N x Gmax``, scale 16
     - against ``B / (B + N(r + g))``, and ``UTIL_GRANTED``
   * - ``knee_limited``
     - limited mode, RTT 100 us, g 1 us, a load sweep on links 1 to 15,
       two cycles a point
     - knee against equation (18) within 0.02, both branch slopes
   * - ``knee_p2``
     - the same sweep in weighted mode, scale 32
     - the curve above the knee against equation (23) within 0.5 points

Framed build
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - test
     - drives
     - checks
   * - ``frame:steady_16``
     - 16 links, limited mode, time scale 2, frames of 1024 TQ
     - splits, no late map, prints the REPORT-to-map latency
   * - ``frame:steady_256``
     - 256 links two an ONU, ``GMAX`` 15 TQ, ``MAP_LEAD`` 240 TQ
     - followers, at least 1000 windows after bring-up, no late map
   * - ``frame:steady_weighted``
     - as ``frame:steady_16`` in weighted mode, weights 1 to 8
     - weighted grants in maps
   * - ``frame:commit_traffic``
     - commits of ``GMAX``, overheads, ``FRAME_LEN`` 2048 and ``MAP_LEAD``,
       link removed and added, two failing commits
     - the new length in a later frame, causes 11 and 12 with nothing changed
   * - ``frame:reset_traffic``
     - reset while a map is presented and stalled
     - ``m_map_tvalid`` low in reset, maps restart at frame 0
   * - ``frame:wrap_in_frame``
     - a wrap of local time 100 TQ before a frame end, grants of 1200 TQ
     - a frame holds the wrap and a split window spans it
   * - ``frame:map_late``
     - a header held for about 1.3 frames
     - ``MAP_LATE``, ``IRQ_STATUS.DEADLINE``, traffic resumes
   * - ``frame:frame_time_load``
     - a map held for 2.3 frames, a time load while later maps wait, a
       removed link with its window open
     - the held map leaves whole, the waiting ones are dropped, DEREGISTER
       after the load, no retirement at the load
   * - ``frame:split_report``
     - report time 400 TQ, ``GMAX`` 600 TQ, frames of 2048 TQ
     - a part that ends where its data ends, exact grants
   * - ``frame:long_window``
     - 256 links ranged in frames of ``KD_FRAME_LEN_MIN``, 1 TQ discovery
       windows, then traffic and a discovery window over 128 frames
     - a full map, ``MAP_FULL`` within the model's bounds, the ``s_rpt``
       waits around the long window, no drop, no late map

Ranging serves one link at a time and its REGISTER record waits for the next
map, so a framed bring-up ranges at most one link a frame. The 256-link runs
use frames of ``KD_FRAME_LEN_MIN`` with ``MAP_LEAD`` at its minimum, and their
bring-up still takes about 1.4 million clocks. The full-map checks therefore
run in ``frame:long_window`` on its own bring-up, before its traffic starts.
During that bring-up the idle links get 1 TQ discovery windows every 100 TQ,
and the test checks a map of 256 windows and a window moved past a full map.
Its traffic is one REPORT every 32 clocks. No ``s_rpt`` wait may exceed 16
clocks before and after the long window, or ``KD_TL_SEARCH_MAX + 16`` once it
is placed.

Unit benches
~~~~~~~~~~~~

Each unit bench (``dv/unit/<bench>``) compares its unit with a model written
in the bench, or with ``kd_level_model`` for kd_fair, and fails when a phase
it needs was not reached. The kd_tl, kd_gq, kd_fair and kd_map benches also
reset the unit in mid-traffic. Every bench includes
``dv/unit/kd_unit_util.svh``, which counts its errors and prints exactly one
result line, ``TEST PASSED kd_<bench>_unit`` or ``TEST FAILED`` with the first
error and the count, and a failed bench exits with an error status.

.. list-table::
   :header-rows: 1
   :widths: 12 44 44

   * - bench
     - drives
     - checks
   * - ``tl``
     - grants, followers, cancels, presentations and time loads, with SEI
       forced back in two placements in a row
     - every window against a scalar model, SEI carried through each load
       (DR-21), reclaims, lookahead hold, wrap, the overlap guard twice
   * - ``gq``
     - records with random deadlines, stalls across the head's deadline,
       flushes
     - order, cancellation at the deadline, the presented record held (DR-5)
   * - ``fair``
     - level operations in tables of 1 to 256 links, ties, extreme widths,
       zeroing, back-to-back operations and held results
     - every level and reserve against ``kd_level_model``, latency at most
       40 clocks, next operation within 24 clocks of a search and 8 of
       another
   * - ``bmon``
     - close windows, crowds of three to eight short windows, 300 misses,
       a full list of 2,000 windows, time loads, quarantine, tolerance
       changes, 300 segments with status collision or errored in their own
       windows, segments of ONU 0 in and just before discovery windows
     - every outcome and cache slot, counters, RETIREs by serial, used and
       wasted quanta, miss counts (DR-33 to DR-35), per-window tolerance,
       damaged segments judged by time (DR-50), rogue alarms, events and
       blocks for segments over discovery windows (DR-51)
   * - ``disc_win``
     - discovery requests against periods, collisions, commits and time
       loads, windows placed up to 1,500 clocks late
     - no early request, the collision factor, a full table holds requests,
       open-window bounds from the placement clock (DR-44, DR-45)
   * - ``disc_range``
     - one link ranged over and over with random commits and long grant
       stalls, then 49 directed cases after resets: ACKs at the window, RTT
       and timestamp edges (also across the wrap), invalid, foreign and stale
       ACKs, time-outs, time loads, 16 attempts, ``CTRL.ENABLE`` at 0,
       retries held by ``CTRL.ENABLE`` or a busy port after a load in the
       backoff or for more than 2^31 TQ after its end, a time load in each
       clock from 2 before to 6 after a NACK or a held valid ACK and from 1
       before to 2 after a time-out, a link leaving RANGING at seven steps,
       reranging, an RTT write answered late
     - ranging requests on the values of their REGISTER take, at most one
       commit during a wait, ``swap_defer`` as specified, each outcome's
       dynamic word, state writes, re-poll, event, counters and DEREGISTER,
       a retry that starts as soon as it is free to, and a load that ends
       the backoff only when it comes after the failure
   * - ``frame``
     - the frame timer and kd_tl's framed placement with grid changes,
       discovery windows over 210 frames, time loads and commits
     - parts against the placement rules, spacing bound, search within
       ``KD_TL_SEARCH_MAX``, order across loads, ``MAP_FULL`` moves
   * - ``map``
     - parts up to 150 frames ahead, full store, close and message queues,
       stalls, time loads, wraps
     - every ``m_map`` record, ``pr``, ``MAP_LATE``, ``close_ready``, totals
   * - ``stat``
     - updates at one per clock from both streams with snapshots, saturation,
       cycle openings, utilization intervals of 50 TQ
     - counters, cycle figures and utilization sums against the bench model

The kd_tl bench also checks a reclaim of a saved SEI behind ``now`` (DR-47),
the tolerance each window carries and the bound after a raise, a lower and a
lower to 0 and back (``spacing_tolerance_change``), and that the ``RTT_MAX``
beside each record comes from the same clock as its tolerance, under banks
with different values.

The kd_bmon bench judges every window with its own tolerance across a raise,
a lower and a lower to 0 and back (``tolerance_*`` phases, cover
``c_judged_mixed_tolerance``).

The kd_disc_win bench takes the placed-window records one to three clocks
after the placement, with commits changing ``RX_TOLERANCE`` or ``RTT_MAX``
between placement and take. Every REGISTER_REQ must hit exactly inside
``[S, E + RX_TOLERANCE]`` with the tolerance of the placement clock (DR-44),
and every entry must leave with the ``RTT_MAX`` of the placement clock,
probed halfway between the expiries of the two values (DR-45).

The kd_disc_range bench commits other RTT bounds and ONU words, and picks the
bank one to four clocks after a read's grant. Its context port has one slot
like kd_ctx and answers every request, writes included. Every ranging request must
carry the RTT bounds and ONU word of the epoch of its REGISTER take, and
``swap_defer`` must be high exactly from the clock after a commit during the
wait to the return of the read after the take. The bench fails unless every
case was seen.

The kd_frame bench commits through the shadow and swap clock, starts the
timer and makes two time loads in the first clock of an epoch, and commits
raising and lowering ``MAP_LEAD`` so that frame C is due in the first clock
of the new epoch under one value only. Directed windows reach with every
seed a part ending before its frame end, a follower with no room that moves
on, a later part moved to the spacing bound and a frame filled with
``KD_MAP_DEPTH`` parts. The spacing bound is checked from the reach
``E + T`` eight parts back. Frame C of the timer starts must begin at the new
``MAP_LEAD + FRAME_LEN`` (DR-43), and every close must use the values active
in its clock (DR-46).

Performance tests
-----------------

The performance tests scale time parameters by a common factor ``s``, never
the tick rate. Times are rounded to whole TQ (half up) and every target is
recomputed from the rounded values. The pipeline delay, ``GATE_LEAD`` and
``MAC_MARGIN`` do not shrink with ``s``, so each test either shows that they
cannot reach its figure or picks ``s`` so that they move the figure by less
than a fifth of its tolerance. Utilization is granted data time, read from
the windows the block sent, over elapsed time on the receive timeline, over
whole polling cycles after a warm-up. The used-data figure is printed beside
it and not checked, because packing whole frames leaves part of every large
grant unused. The reference paper is "Dynamic Bandwidth Allocation Schemes
to Improve Utilization under Non-Uniform Traffic in Ethernet Passive Optical
Networks" (sections III and IV.C).

=============  ==  ====  =  ==  ==========  =====  ===============================
test           s   Gmax  r  g   RTT         ``B``  target
=============  ==  ====  =  ==  ==========  =====  ===============================
util_limited   8   977   4  39  62 to 250   15632  58.68% within 0.5 points
util_p2        16  488   2  20  50 to 200   7808   95.69% within 0.5 points
knee_limited   8   977   4  8   781         15632  knee 0.3365 within 0.02
knee_p2        32  244   1  2   195         3904   98.79% above the knee within 0.5
=============  ==  ====  =  ==  ==========  =====  ===============================

All values are in TQ. Laser on, laser off and sync are 0 because the paper's
guard includes them. In both utilization tests the 15 idle windows and one
guard between ``now`` and SEI exceed RTT plus ``GATE_LEAD`` plus the
pipeline delay, so SEI sets every start, and the test fails if a start of the
backlogged link is set by ``t + RTT``. Both also check the block's own
``UTIL_GRANTED`` over an interval of three cycles, written half a cycle after
a window of the backlogged link, against the scoreboard. The tolerance is the
quanta of updates within the band of either end (the write time plus 3 TQ)
plus 0.01 points.

``knee_limited`` plays the paper's ONU1 with backlogged link 0 and offers a
total load rho on links 1 to 15 at a constant byte rate. Equation (18) gives
the threshold

   rho_th = (RTT - (N - 1) r - N g) / (Gmax + r + RTT)

and the sweep runs rho = 0.60, 0.51, 0.42, 0.30, 0.22, 0.14 and 0.06, highest
first, with two cycles of warm-up (five for the first point) and two
measured cycles a point. A point is placed at its carried load, which is
read over the same cycles as its utilization, so the frame sizes move a
point along the curve and not off it. The knee is where the two
least-squares lines cross, for the split with at least three points a side
and the smallest residual. The slope below must be within 0.15 of 1 and
above within 0.1 of ``N(r + g) / (Gmax + N(r + g))`` = 0.164. The extra
delay ``e`` (pipeline delay plus ``GATE_LEAD`` less ``r``) moves the knee by
``rho_th(RTT + e) - rho_th(RTT)``, which must stay below 0.004. At s = 8 the
a-priori bound on ``e`` does not pass (s = 4 is the largest that does), so the
test measures ``e`` from the cycles below the knee and fails on its shift.
``MAC_MARGIN`` is 2 TQ and ``GATE_LEAD`` 10 TQ, the smallest that passes the
MARGIN check.

``knee_p2`` runs rho = 0.48, 0.24, 0.12, 0.06, 0.03, 0.015 and 0 and
measures two cycles a point, because above the knee the budget fixes the
cycle. It fails if a point more than 0.02 above rho_th of equation (22)
(0.037) lies more than 0.5 points from equation (23). Its knee is printed
and not checked, because the weighted-mode pipeline lengthens the cycle
below it.

``latency`` sets ``GMAX`` 3 TQ, ``r`` 2, ``g`` 1 and no laser or sync time,
so each backlogged link takes 6 TQ of timeline, one REPORT every 32 clocks.
Link l sits on ONU l mod 128, so no window is bundled. Its links are brought
up with every REPORT lost, and RTTs of 40 to 100 TQ with ``GATE_LEAD`` 100
keep SEI in front. While the links are ranged, ``GATE_LEAD`` is 40 and
``MAC_MARGIN`` 32, which takes most of the lead off each attempt, and the
commit that restarts polling sets the test's own values. ``commit_rederive``,
``latency_modes_<mode>``, ``commit_hold``, ``commit_latency`` and the ledger
tests bring their links up the same way. ``latency_modes_<mode>`` pairs two
links an ONU with ``QUANTA_SCALE`` 40, so demands follow the sources, and
fails unless the REPORTs came one every 30 to 40 clocks and never three
within 3 TQ.

Fairness
~~~~~~~~

``fair_weighted`` and ``fair_tiered`` scale time by 128 (``B`` 977 TQ,
``GMAX`` 30 TQ, RTTs up to 98 TQ). The overheads, the pipeline delay,
``GATE_LEAD`` and ``MAC_MARGIN`` do not enter the shares, because each share
is computed from the table a request sees. Link 0 has weight 1 and links 1 to
7 (1 to 4 in the weighted run) weight 64, all backlogged, which puts the
level near 2 TQ as in DR-9. The weights are half those of a run at scale 64,
because halving ``B`` alone would halve the level and the weight-1 link
would get too little for its carry to show. The other links have random
weights (1 to 16 weighted, 1 to 64 tiered) and on-off sources with the frame
gaps of the scale-64 run and half its on and off times. In tiered mode links
1 to 31 get random F (0 to 7), A (0 to 15) and P, and ``MIN_GRANT`` is 2,
because the weight-1 link's base is most of its allocation there.

The sources start in limited mode, and a commit two cycles later moves the
links to the test's mode. The level table then holds every demand before the
first share, so no ledger cut at start-up leaves owed quanta to be paid back
inside the measured cycles. A link's share is the sum of its grants over the
64 polling cycles after three of warm-up. Its allocation is the sum over the
same requests of ``base + min(D, w * L)`` with ``L`` the exact real level of
the table the request saw. The ledger cap does not enter it, because a
quantum the ledger trims stays owed to the link. The test fails a link whose
share differs from its allocation by more than 1% or by more than 1 TQ where
1% is smaller, because grants are whole quanta. The weighted run also fails
if the weight-1 link's allocation is under 100 TQ, or if rounding each of its
shares down without the carry would still pass, so a missing carry cannot go
unseen.

Coverage
--------

The regression is the coverage run. ``make test`` builds both top-level
benches and the unit benches once with ``--coverage-line --coverage-user``
and runs every line of ``dv/tests.list`` and every unit bench, each writing
its own data file. The file of a run that does not pass, xfail included, is
removed. ``make coverage`` runs ``make test`` and then the report, and
``make coverage COV_REUSE=1`` reports on the last regression.
``scripts/coverage_report`` prints the figures of every unit and file and
lists what fails.

Only the RTL is instrumented for lines and branches. A Verilator
configuration with ``coverage_off -file "dv/*"`` keeps line and branch points
out of the testbench and the checkers, while the cover properties stay.

* A line is covered when a Verilator line point on it (statement block, case
  item, ``else if`` arm) counted at least once.
* Branches are every arm of an ``if`` (an ``if`` without ``else`` has an
  empty ``else`` arm), every arm of a ``?:`` and every case item.

Points of every instance, of both builds and of the unit benches add up to one
count. The target fails when the lines or the branches of all RTL files
together are below 90%, a cover property is neither hit nor waived, a run other
than an xfail run fails, a passing run left no data, or a waiver no longer
matches its line or waives a point that was hit. A unit below 90% is marked but
does not fail the target on its own.

The last ``bash .ci/run`` (commit a2f56de, see Continuous integration) gave
these figures per unit (``make coverage COV_REUSE=1``):

==========  ================  ================  ======
unit        lines             branches          waived
==========  ================  ================  ======
kd_alloc    85/85 100.0%      104/106 98.1%     0
kd_bmon     87/87 100.0%      106/107 99.1%     0
kd_cfg      124/124 100.0%    128/129 99.2%     0
kd_core     0/0 100.0%        10/10 100.0%      0
kd_ctx      94/94 100.0%      75/75 100.0%      0
kd_disc     157/159 98.7%     210/210 100.0%    1
kd_fair     436/436 100.0%    390/392 99.5%     18
kd_fifo     4/4 100.0%        14/14 100.0%      0
kd_frame    11/11 100.0%      20/20 100.0%      0
kd_gq       33/33 100.0%      30/30 100.0%      0
kd_map      83/83 100.0%      64/64 100.0%      0
kd_ram      3/3 100.0%        12/12 100.0%      0
kd_reg      180/180 100.0%    168/168 100.0%    0
kd_rpt      161/161 100.0%    155/155 100.0%    0
kd_rr       5/5 100.0%        4/4 100.0%        0
kd_stat     31/31 100.0%      62/62 100.0%      0
kd_tl       262/262 100.0%    303/305 99.3%     0
all         1756/1758 99.9%   1855/1863 99.6%   19
==========  ================  ================  ======

The branch of kd_cfg not reached is a DRAIN_DONE event that waits for the
event arbiter, which needs another unit's event in its first clock.

Exclusions
~~~~~~~~~~

``dv/coverage_waivers.txt`` names each waived point by file and line, kind or
cover label, the source text of that line and the reason. The report checks
that the text is still on that line, so a waiver never slides onto other
code. The waivers are:

* the 17 ``default`` arms of ``kd_fair_recip.v``, because every value of the
  4-bit case selector is listed,
* the ``default`` of the divider state in ``kd_fair_div.v`` and of
  ``drg_state_reg`` in ``kd_disc.v``, because no other code can be held,
* ``c_place_at_load`` of kd_disc_win, which the ports cannot reach, because
  kd_tl offers no placed window in a load clock and the load reaches
  kd_disc_win one clock late (``disc_place_at_load`` sweeps for it),
* ``c_window_deferred`` of kd_disc_rec, a REGISTER_REQ's ``DROP_WINDOW``
  owed in a clock in which the intake strobes the counter too. A
  REGISTER_REQ's drop comes two clocks sooner after its transfer than a
  REPORT's strobe, and ``s_rpt`` records are taken at least two clocks apart,
  so no plain strobe lands in the one clock in which the drop is owed. Only a
  REPORT decided four clocks late after a window re-read could, and no test
  drives one, so this waiver is a known issue.

Cover points
~~~~~~~~~~~~

The report reads the list of cover points from the labels in front of each
``cover property`` in ``dv/checkers``, so a new point joins without a script
change and an unlabelled one fails. The test plan asks for these:

.. list-table::
   :header-rows: 1

   * - test plan
     - cover property
   * - start set by SEI, by ``t + RTT`` and by the bundle tail
     - kd_tl_chk ``c_start_sei``, ``c_start_reach``, ``c_start_tail``
   * - a follower placed, and refused for another ONU's tail, an unreachable
       tail or a late leader
     - kd_tl_chk ``c_follower_placed``, ``c_refused_other_onu``,
       ``c_refused_unreachable``, ``c_refused_leader_late``
   * - a follower taking the leader's deadline and its own
     - kd_tl_chk ``c_follower_lead_deadline``, ``c_follower_own_deadline``
   * - the lookahead hold, and a window across the wrap of ``now``
     - kd_tl_chk ``c_lookahead_hold``, ``c_window_wraps``
   * - cancellation at the deadline, and a stall of ``KD_GATE_STALL_MAX``
     - kd_gq_chk ``c_cancel_at_deadline``, ``c_gate_stall_max``
   * - reclaim of the last window, and a cancel of an earlier one
     - kd_tl_chk ``c_reclaim``, ``c_cancel_not_last``
   * - each drop counter
     - kd_reg_chk ``c_drop_malf``, ``c_drop_disable``, ``c_drop_state``,
       ``c_drop_token``, ``c_drop_window``, ``c_drop_llid``,
       ``c_drop_stale``, ``c_drop_drift``, ``c_burst_drop``
   * - each re-poll reason granted, and dropped as stale
     - kd_rpt_chk ``c_retire_granted``, ``c_retire_stale``,
       ``c_cancel_granted``, ``c_cancel_stale``, ``c_start_granted``,
       ``c_start_dropped``
   * - a REPORT and a re-poll of one link meeting at the intake
     - kd_rpt_chk ``c_report_meets_repoll``
   * - a window read again before the decision, and the REPORT then dropped
       as ``DROP_WINDOW``
     - kd_rpt_chk ``c_window_reread``, ``c_reread_window_drop``
   * - every link state transition
     - kd_ctx_chk ``c_free_to_ranging``, ``c_ranging_to_draining``,
       ``c_active_to_draining``, ``c_quarantined_to_draining``,
       ``c_ranging_to_active``, ``c_ranging_to_free``,
       ``c_active_to_quarantined``, ``c_quarantined_to_ranging``,
       ``c_draining_to_free``
   * - commits with 0, 1, 16 and 256 changed entries, and a mode change
     - kd_reg_chk ``c_commit_none``, ``c_commit_one``,
       ``c_commit_sixteen``, ``c_commit_all``, ``c_mode_change``
   * - every commit error cause of the polling build (1 to 10 and 13)
     - kd_cfg_chk ``c_fail_base_sum``, ``c_fail_fa_peak``, ``c_fail_gmax``,
       ``c_fail_weight``, ``c_fail_margin``, ``c_fail_lookahead``,
       ``c_fail_limited_sum``, ``c_fail_rebind``, ``c_fail_rtt_range``,
       ``c_fail_mode``, ``c_fail_draining``
   * - the ledger binding, also in tiered mode with an assured part in the
       reserve
     - kd_alloc_chk ``c_ledger_binds``, ``c_ledger_binds_tiered_assured``
   * - a credit from a cancelled GATE, and a cycle opened by a re-poll
     - kd_alloc_chk ``c_gate_credit``, ``c_repoll_opens_cycle``
   * - the event and registration FIFOs full
     - kd_reg_chk ``c_event_fifo_full``, ``c_regf_full``
   * - a burst judged past the first two windows, and a later own window on
       time chosen
     - kd_bmon_chk ``c_judged_beyond_two``, ``c_picked_second_on_time``
   * - the window list full with a window waiting, and a miss at count 255
     - kd_bmon_chk ``c_full_waiting``, ``c_miss_at_255``

Causes 11 and 12 belong to the framed build and have their points in its
checkers.

Formal proofs
-------------

SymbiYosys proves the properties that simulation misses most easily on the
two units that order and own windows: kd_tl with 4 links on 2 ONUs, and kd_gq
with ``DEPTH = 4`` and 4 links on 2 ONUs. ``make formal`` runs every
``formal/*.sby`` and fails when a task fails, ends undecided, times out
(600 s per task, 900 s for kd_tl) or cannot run. SymbiYosys runs the tasks of one file side by side. Yosys reads
the RTL with ``read_slang``. Each harness (``formal/kd_tl_fv.sv``,
``formal/kd_gq_fv.sv``) states its properties as immediate assertions, which
the Yosys flow takes, and the same properties are kept as concurrent SVA in
``kd_tl_chk`` and ``kd_gq_chk``, which run in the unit benches and at the top
level, except where the table below says otherwise.

GATE queue
~~~~~~~~~~

The harness drives records on links 0 to 3 and ONUs 0 and 1, with starts
and deadlines that range and any GATE free to be a bundle follower. It
watches four records, which the source marks with serials while every other
record carries serial 0: A (1) and then B (2), W (3), a GATE leader taken
before A, and X (4), a window taken after W. The source may pick any record
as A and any later one as B, so a property shown for the pair holds for
every pair. A follower A belongs to W's bundle. It is on W's ONU, starts
after W, carries W's deadline or, once W has been presented, a deadline of
its own, and its ``QG_SHOWN`` bit is set exactly from the clock after W's
presentation pulse, as kd_tl sets it. W's bundle stays open through its
followers and through REGISTER and DEREGISTER records. Any other window or a
flush ends it, except X, which holds it until X is cancelled, as a reclaim
does on the timeline. A is judged by its own deadline with W's margin once
W has been presented and by its queue deadline otherwise, so the properties
cover the follower rule across other leaders of both ONUs, a blocked ONU and
a reclaimed window in between.

The proof is by k-induction at depth 6 with Yices, so it is unbounded. To
make induction close, the harness also asserts queue invariants: packed
valid bits matching the count, entries sorted by deadline within 2^29 TQ,
each tie bit matching the deadlines, no stale message, the watched entries
matching A, B, W and X, A's ``QG_SHOWN`` bit equal to W's presentation, W
ahead of its waiting follower, every other live leader with W's deadline
ahead of W, and the margin and newest-leader registers of kd_gq matching W
and X.

The assumptions leave out:

* LLID, CYCLE, GRANT, LENGTH and the leader link and serial of a record,
  held at zero because kd_gq only copies the first four out and never reads
  the last two,
* a deadline more than 2^28 TQ from ``now`` when its record arrives, and a
  record that waits longer than 2^29 TQ, which the ``m_gate`` stall limit
  and the lookahead range exclude,
* a follower A starting 2^20 TQ or more after W,
* ticks of ``now`` closer than every other clock.

Timeline
~~~~~~~~

The harness keeps the last two announced windows, rolls the last one back
when a cancel names it while the timeline is idle, and forgets both at a time
load or once the later one ends 2^30 TQ behind ``now``. The proof is by
k-induction at depth 1 with Bitwuzla, so it is unbounded. The induction step
needs Bitwuzla, because Yices (stopped after 5 minutes at depth 1 and 12 at
depth 4), ``abc pdr`` and Boolector did not finish it.

Times are compared as signed distances, which hold only while every time the
timeline and the harness keep lies within 2^31 TQ of ``now``. The harness
therefore also asserts invariants that keep them there and tie the
timeline's state to the windows behind it:

* SEI, the saved SEI, the tail and saved windows and the two windows of the
  harness lie at most 2^9 TQ ahead of ``now`` and a bounded time behind it,
  set by the time the request was taken, and while a request is held none
  of them lies before that time,
* each register of the placement pipeline matches the request in its state,
  a leader starts no earlier than SEI and its reach, a follower starts at
  the tail end, and a committed window ends less than 2^8 TQ ahead,
* a placed window is the new tail, with SEI at its end plus laser-off and
  guard, and the saved window and SEI are the ones before it,
* every live entry of the spacing ring lies less than 2^8 TQ ahead and at
  most 2^30 TQ behind, plus one TQ for each clock since the sweep read it,
  and the spacing bound within the same range,
* the harness windows match the tail, the saved window and the name of the
  last window, and the load order bound lies behind SEI.

The cover task runs 22 steps, which hold three placements, and reaches a
third window checked against the window that a reclaim of the second
restored at step 21.

The assumptions leave out:

* ``GATE_LEAD`` of 32 or more and ``LOOKAHEAD`` of 64 or more,
* links other than 0 to 3 (link i on ONU i/2), grants and round trips of 16
  or more, and ONU overheads of 4 or more,
* a change of an ONU's laser-off or guard between two windows of a bundle,
  because overheads are held for the run,
* ticks of ``now`` closer than every other clock (a time load may come in
  any clock with any time),
* a request held for 2^27 TQ or more.

A reclaim restores SEI and the tail aged in its own clock (Kaltern-DBA
architecture, Timeline), so a request taken in that clock holds no time
earlier than ``now`` at its take, as any other request does. The proof needs
no assumption on reclaims.

Properties
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 34 30 36

   * - property
     - harness assertion
     - checker SVA
   * - kd_tl: no overlap, a leader after the previous end plus laser-off and
       guard, a follower after the previous end
     - ``pw_fire && prev_valid``
     - ``a_no_overlap``
   * - kd_tl: the overlap guard never acts
     - ``irq_overlap``
     - none, the kd_tl bench fails a guard that fires on a timeline it has
       not forced back
   * - kd_tl: SEI never moves back except by a reclaim or a time load
     - ``sei_step`` (every clock), ``sei_place_step`` (placement)
     - ``a_sei_place_forward`` (placement only), ``a_sei_forward`` (framed
       build)
   * - kd_tl: the first window after a load starts after the clear time of
       the last one before, on the new time base
     - ``pw_fire && order_valid``
     - ``a_load_order_announced``, ``a_load_order_handed``
   * - kd_tl: SEI carried through a load
     - simulation only
     - ``a_sei_carried``
   * - kd_tl: frame search within ``KD_TL_SEARCH_MAX``
     - simulation only
     - ``a_search_bounded``
   * - kd_tl: a reclaim notice exactly when the last window is cancelled
       while idle
     - ``rc_valid == rollback_past``
     - ``a_reclaim_exact``
   * - kd_tl: a reclaim restores SEI no earlier than ``now``
     - SEI not before ``taken_time`` while busy (invariant)
     - ``a_reclaim_aged``
   * - kd_tl: one request at a time, and one window per window request,
       announced before its GATE record
     - ``busy``, ``pw_valid``, ``gq_fire``
     - ``a_one_request``, ``a_message_no_window``, ``a_one_window``,
       ``a_gq_after_pw``
   * - kd_tl: the GATE record carries the length of its window
     - ``gq_fire && window``
     - none, the kd_tl bench compares every record with its model
   * - kd_gq: a record leaves once, by cancel or presentation, after it was
       taken
     - ``a_leaves``, ``a_fire``
     - ``a_leaves_once``, ``a_presented_once``
   * - kd_gq: nothing lost until its cancel or presentation
     - ``a_count``
     - ``a_nothing_lost``
   * - kd_gq: a presented record held on ``m_gate`` until taken
     - ``past_stall``
     - ``a_gate_hold``
   * - kd_gq: presentation reported for GATE records only, and a deadline
       interrupt only with its cancel
     - ``pr_valid``, ``irq_deadline``
     - ``a_presented_is_gate``, ``a_gate_reported``,
       ``a_deadline_irq_cancels``
   * - kd_gq: the earlier deadline leaves first, ties in arrival order
     - ``b_less_a``, queue sorted
     - ``a_leave_earliest``, ``a_leave_order``, ``a_sorted``
   * - kd_gq: no overlap on ``m_gate``, one record in the output register,
       never both cancelled and presented
     - ``cx_valid && shown``, ``past_stall``
     - ``a_one_outcome``, ``a_presented_once``, ``a_gate_hold``
   * - kd_gq: a record is cancelled exactly when it is late by the deadline
       rule or a GATE of a blocked ONU, raises the deadline interrupt exactly
       when late, and is presented otherwise, a follower being late against
       its own deadline once its own leader has been presented
     - ``a_cx``, ``a_shown`` with ``a_late_past``
     - ``a_cancel_by_rule``, ``a_deadline_irq_by_rule``,
       ``a_present_by_rule``

The checkers apply each property to every record and window of a simulation
rather than a watched pair, and ``kd_gq_chk`` knows each follower's leader
from the leader link and serial its record carries. The timeline harness,
like its checker, drops the load order bound once ``now`` has passed it, and it forgets a window 2^30 TQ
after its end, which no simulation reaches. The timeline checker states SEI
order on the placement update only, because the kd_tl bench forces SEI back
to provoke the overlap guard, and it lets a follower set SEI earlier, never
before the tail end, when the ONU's laser-off or guard shrank since its tail
was placed.

======================  ========================  =====  ================
task (``make formal``)  engine                    depth  result
======================  ========================  =====  ================
``kd_gq prove``         smtbmc yices, induction   6      proved
``kd_gq cover``         smtbmc yices              14     8 of 8 reached
``kd_tl prove``         smtbmc bitwuzla,          1      proved
                        induction
``kd_tl cover``         smtbmc yices              22     8 of 8 reached
======================  ========================  =====  ================

On the shared machine, loaded by layout runs, ``make formal`` took 208 CPU s
and 178 s wall. The kd_gq prove task took 64 CPU s of it and the kd_tl
induction step most of the rest. Without the reclaim assumption (DR-47) it took 160 CPU s, against 180 CPU s for the harness and
RTL before, run side by side under the same load.

``make formal`` fails on these faulty copies of the units:

* kd_gq inserting a new record ahead of equal deadlines fails the prove task
  at step 5,
* kd_gq forming a follower's own deadline as its start plus, not less, its
  leader's margin fails the prove task at step 4 on the invariant that A's
  stored own deadline is its start less W's margin, and without that
  invariant at step 7 on the deadline rule, with A presented after its own
  deadline,
* kd_tl starting a leader at ``t + RTT_i`` without looking at SEI fails the
  induction step,
* kd_tl restoring SEI at a reclaim to the end of the restored tail without
  its laser-off and guard fails the induction step,
* kd_tl restoring the saved SEI at a reclaim without ageing it (DR-47) fails
  the induction step within 5 CPU s at the invariant that SEI is not before
  the time its request was taken, and fails ``a_reclaim_aged`` in the kd_tl
  bench.

Protocol models
---------------

Two Murphi models run under ``make model`` (rumur, C compiled with
``-O2 -mcx16``), outside CI. Each must finish within five minutes, and the
sizes are the smallest at which requests collide.

* ``model/kd_reg_handshake.m`` covers registration and deregistration for
  one link and two ONUs, with discovery collisions, message loss, random
  backoff, retries, software add and remove, and a NACK from the ONU. A
  message that a state does not expect is an error. It checks that no LLID is
  held by two ONUs, that an ACTIVE link's ONU is registered with its LLID once
  messages settle, and that there is no deadlock.
* ``model/kd_token.m`` follows the grant token through the intake, clock by
  clock, for two links: the checks, busy and awaiting, serials, pending
  entries replaced by newer ones, the same-link stall, the commit hold and
  epoch, DRAINING close and time load. It checks that a link never holds more
  than one outstanding grant, that an active link is always granted again,
  that DRAINING reaches FREE, and that there is no deadlock.

==========================  =========  ========  ==========================
model (``make model``)      states     run time  result
==========================  =========  ========  ==========================
``kd_reg_handshake.m``      47,944     2 s       no error, 3 invariants,
                                                 3 liveness properties
``kd_token.m``              1,655,262  138 s     no error, 4 invariants,
                                                 1 liveness property
==========================  =========  ========  ==========================

What the models leave out:

* The handshake model has one link, two ONUs, one retry, three downstream and
  two upstream messages in flight. Time is replaced by guards: an attempt
  times out only after its GATE has left and its ACK has arrived or been
  lost, and a commit drops the attempt at once. Quarantine, reranging, an ONU
  leaving while ACTIVE, FIFO overflow and the ONU's MPCP timeout are not in
  it.
* The token model keeps serials modulo 3, lets one outside event happen per
  clock, folds allocation and the timeline into one stage, and holds two
  records in the GATE queue and one sent window per link. Quarantine, drift,
  blocking, disabled periods, the ledger and cycle numbers beyond the served
  bits are not in it. That a drain ends and that a token is never lost are
  checked as safety invariants, because their liveness proofs take about
  three minutes more.

Each finding below is now a rule of the specification, and each comes back
as a counterexample when one named constant at the top of its model is
flipped:

* Ranging that gave up after its REGISTER_ACKs were lost left the ONU holding
  the LLID, so a re-add to another ONU gave one LLID to two ONUs. Ranging
  sends a DEREGISTER before the link becomes FREE (checker
  ``a_deregister_before_free``).
* A waiting DEREGISTER is served before a new ranging attempt, so it leaves
  before the link's next REGISTER.
* A lost DEREGISTER leaves the ONU holding the LLID until its MPCP timeout,
  so software must not reuse the LLID for another ONU within that time.
* Without the same-link stall, a REPORT and a RETIRE of one window pass the
  intake in one clock and both are granted.
* A START set for every link replaced a pending CANCEL and was then dropped
  because the link was awaiting. START has its own pending bit
  (``start_over_cancel``).
* A stale RETIRE of an older window replaced a pending CANCEL of the newer
  one. A RETIRE or CANCEL is stored only while the link awaits the window it
  names (checkers ``a_stale_cancel_ignored``, ``a_cancel_over_retire``,
  ``a_window_cleared_by_take``).

Mutants
-------

``dv/mutants.tsv`` holds 38 one-line faults planted on purpose in copies of
the RTL. Each row gives the id, unit, file, line, operator, old text, new
text, the test that must catch it (``unit:<bench>``, ``<test>:<seed>`` or
``frame:<test>:<seed>``) and its status. ``scripts/mutant_draw`` drew the
lines once with ``shuf`` from a fixed random source across the units, half
in control logic, and picked each fault from a fixed list of operators. The
table was committed before any run. A row leaves only if it does not build or
its line is gone, and later draws only add rows. A survivor gets a new test
or is shown equivalent with eqy or mcy, and at most two rows may be waived,
each with a reason. A second draw added two rows each for kd_rpt, kd_bmon,
kd_tl and kd_disc (m034 to m041).

``make mutants`` applies each row of the units in ``MUTANT_UNITS`` to a copy
of ``rtl/`` and runs its test on a build without coverage
(``scripts/mutant_run``). The test must have passed without the mutant, and
that verdict is read from the last ``make test``. A row whose test has no
result there, or one older than its bench or sources, is not judged and
fails the target. A failing test kills the mutant, including a failure of the
cycle watchdog, while a build error or a wall-clock time-out is never a kill.

A mutant costs far more to build than to run, so the builds are kept small:

* A row whose unit has a unit bench runs there when that bench kills it.
* The C++ is compiled at ``-Og``. A cold ``make`` of the kd_tb bench takes
  130 CPU s instead of 174 at ``-O1``, and ``link_add`` 1 runs 13.4 s instead
  of 10.8 s.
* No unmutated bench is built. The first row of each bench compiles it in
  full, and the bench's other rows start after it and take the unchanged
  objects from ccache. Every root file keeps its own object, and
  ``scripts/tidy_verilated`` sorts the symbol table's include list, which
  Verilator 5.052 does not always write in the same order.

A one-line mutant of kd_tb changes 7 to 19 of its 42 compile units. When it
also changes the root class header (a signal removed by constant propagation,
or a numbered temporary that moves), every unit is compiled again, because
that header reaches every file through the precompiled header. m010, m011,
m028 and m035 are such rows. Mutants built with the flags of the coverage
benches would reuse the objects of ``make test``, but the instrumented C++
cost 313 CPU s instead of 177 for m028, which outweighs the saved builds.

The table below is from ``make mutants`` with ``NPROC=2``, run after the
named tests and unit benches had passed on the coverage benches and with a
compiler cache that held only their objects, as in CI.

======================  ========  ======  ======  =====  =====================
target                  killed    waived  CPU s   wall   note
======================  ========  ======  ======  =====  =====================
``make mutants``        37        1       1,596   1,327  m029 waived as
                                                         equivalent (both
                                                         branches load one
                                                         value into
                                                         ``s3_tier_reg`` when
                                                         the sums match)
======================  ========  ======  ======  =====  =====================

The former script built every bench unmutated first and compiled at
``-O1``. On the same machine, which other jobs kept loaded during both runs,
it took 1,686 CPU s for the rows with the unmutated benches already built,
and 436 CPU s more to build those benches from a cold cache. Most of what is
left is the verilation of kd_tb for each of its 17 rows (19 CPU s each) and
the four full builds above.

m007 changes the event code of kd_disc_range and runs on the kd_disc_range
bench, which kills it in its first checks. m038 breaks the move-on decision
of kd_tl_part, which only the framed timeline uses, so it runs on the
kd_frame bench (where the checker ``a_hold_bounded`` fails) and not on the
kd_tl bench, which builds kd_tl with ``FRAMED=0``.

We also ran a one-line fault that was not drawn from the table. It negates
the condition that loads ``LINK_CMD`` bits 9:0 in kd_reg (``if
(link_start)`` to ``if (!(link_start))``), so the register takes the low bits
of every later write instead of the command. It was reported to pass every
test of CI, and it passed ``regmap`` 1 here, because the command registers
were read only for BUSY and at reset. ``regmap`` now reads both command
registers back after writes to other registers. On copies of the RTL it
fails with ``LINK_CMD reads 0x000001c6 after a LINK_DATA2 write``, and with
the same fault on the ``ONU_CMD`` line it fails with ``ONU_CMD reads
0x00000146``. The table only takes drawn lines, so neither fault is a row,
and ``make mutants`` does not run them.

Gate-level check
----------------

``make gls`` (outside CI) synthesizes the polling build at 32 links, 16 ONUs
and an 8-entry GATE queue with every unit kept as a module, because the
full-size netlist is too large to compile and simulate. ``KD_RAM_FLOP_BITS``
is set to 512, an eighth like the link and ONU counts, so every array that is
a macro at full size stays a macro. ``dv/gls/kd_gls_assign`` then rewrites
every combinational cell as a continuous assignment composed from the
primitives of its ASAP7 model and every flop as an always block, because
Verilator's build of the cell instances needs more than 3.2 GB. The macros keep
their behavioural models (``dv/gls/kd_gls_macros.v``).

* In Icarus (``dv/gls/kd_gls_reset_tb.v``) every flop and RAM starts
  unknown. ``rst_n`` is held for 8 clocks with the inputs idle, and from the
  first clock after reset for 200 clocks every valid, ready and interrupt
  output must be known, and none may be high in that first clock.
* In Verilator the class-based testbench runs ``link_add`` with seed 1 on the
  netlist, compiled alone as a library (``--lib-create kd_top_poll``), with
  every flop and RAM word random at the start. ``KD_GLS`` leaves out the
  bound checkers and the commit probe, which need the RTL hierarchy.

================================  ============================================
step (``make gls``)               result
================================  ============================================
synthesis                         378,792 cells (39,007 flops), 32 macros
reset from X in Icarus            passed
``link_add`` 1 in Verilator       passed
================================  ============================================

Continuous integration
----------------------

CI runs ``bash .ci/run`` on a clean clone with an empty HOME. The script
installs the apt packages it uses, checks the tools of the build image
(Verilator with ``verilator_coverage``, Yosys, slang, SymbiYosys, yosys-abc,
yosys-smtbmc, Yices and Bitwuzla) and runs ``make ci`` with ``NPROC`` set to
the number of cores. ``make ci`` runs:

#. ``make test``, with ``make lint``, ``make elab`` and ``make formal``
   started beside it as single processes,
#. ``make coverage COV_REUSE=1`` on the data of that regression,
#. ``make mutants``, which takes each unmutated verdict from that regression,
#. a table of the wall and CPU seconds of every target. A missing figure
   fails the run.

``scripts/run_tests`` runs ``NPROC`` tests at a time, long tests first (they
head ``dv/tests.list``), prints the results in list order, and fails a run
that lasts longer than ``TEST_TIMEOUT`` (900 s). A bench that did not build
fails all its tests, xfail or not. Build options stay at
``OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1``, because ``-O2`` cost several
times the build for a few percent of run time.

The last ``bash .ci/run`` ran on a clean clone of commit a2f56de (the
present RTL and tests) with an empty HOME on all eight cores of an otherwise
idle machine.

=========================================  =====================================
target                                     result
=========================================  =====================================
``make test``                              128 passed, 0 failed, 4 xfail
                                           (``range_ack_disabled`` in both
                                           builds, ``frame:time_load_presented``,
                                           ``restart_latency``)
``make coverage``                          passed: lines 99.9%, branches
                                           99.6%, 106 of 108 cover points
                                           hit, 2 waived
``make lint``, ``make elab``               passed
``make formal``                            kd_gq and kd_tl proved by
                                           k-induction, both covers reached
``make mutants``                           39 rows: 38 killed, m029 waived
=========================================  =====================================

The same script then ran on a second clean clone of a2f56de pinned with
``taskset`` to two cores, with the other six idle. Every target passed with
the same results. Seconds per target (lint, elab and formal ran beside test
and coverage; CPU is user plus system time):

==========  ==========  =========  ==========  =========
target      eight       CPU        two cores   CPU
            cores
==========  ==========  =========  ==========  =========
test        1,077       8,350      4,393       8,736
coverage    3           3          3           3
lint        40          30         91          29
elab        55          44         94          39
formal      207         208        256         191
mutants     489         2,087      1,451       2,038
ci          1,569       10,722     5,848       11,036
==========  ==========  =========  ==========  =========

The eight-core run meets its aim of half an hour. The two-core run is
7.5 minutes beyond the 90-minute limit, though inside the 120-minute stop.
The margin depends on the machine more than on the tests. Two days earlier
5ca1119, before the DRAINING check and without ``drain_reenable``, took
5,182 s on two cores (9,808 CPU s), and before that the merge f472e23 took 8,264 s.
