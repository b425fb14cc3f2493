Kaltern-DBA verification
========================

We sign off the block with one class-based SystemVerilog testbench around
``kd_top_poll``, run in Verilator 5.052, unit benches for the hardest
units (kd_tl, kd_gq, kd_fair, kd_bmon and the discovery schedule kd_disc_win),
bound SVA checkers in every unit, SymbiYosys proofs
of kd_tl and kd_gq at 4 links, two Murphi models of the protocols, and a set
of RTL mutants. Expected values come from a transaction-level reference model
written from the interface specification, never from the RTL. Where the model
and the RTL disagree, the specification decides which one is fixed.

Testbench
---------

The top module ``kd_tb`` drives a 333 MHz clock and raises ``mpcp_tick``
three times every 16 clocks, so one TQ lasts 16 ns as on the real port. Tests
are selected with ``+TEST=<name>`` and seeded with ``+SEED=<n>``. Every run
starts from random initial state (``--x-assign unique --x-initial unique``
and ``+verilator+rand+reset+2``) with assertions on.

The environment contains:

* an AXI4-Lite software model that programs the tables through the staging
  registers, polls ``BUSY``, commits, reads status and services interrupts,
* ONU models with bursty on-off sources, frames of 64 to 1518 bytes and RTTs
  up to 200 us with drift. An ONU obeys each GATE, fills the window with whole
  frames, ends it with a REPORT, and answers REGISTER with a REGISTER_ACK at
  the ranging window's transmit start,
* a MAC and receiver model that turns ONU traffic into ``s_rpt`` records and
  ``s_burst`` segments (with the continuation flag), and can drop REPORTs and
  inject misses, drift steps and rogue overlaps,
* a GATE sink with random backpressure and long stalls up to
  ``KD_GATE_STALL_MAX`` clocks,
* the reference model of allocation and the timeline, bit-exact, with limited
  mode now and weighted and tiered modes when kd_fair lands,
* a scoreboard that compares every GATE record with the model and checks the
  four invariants below,
* a cycle watchdog that fails any test that stops making progress.

Each test ends with exactly one line, ``TEST PASSED <name>`` or
``TEST FAILED <name>: <reason>``, and exits non-zero on failure.
``dv/tests.list`` holds one test per line with its seed, and a test that
fails and is kept as a known issue carries ``xfail`` and a reason.

The model keeps the level table as the specification describes it: a live
entry per link, written by every granting request in intake order and by
the table requests of the intake, with the carry and the stored demand of
each link. The scoreboard reads each grant back from the GATE length as the
GATE leaves, in every mode, and compares it with the model. A commit is seen
by software a few clocks after its commit point, so the model keeps a copy
of the table at every request that could be the commit point and, once the
commit has landed, re-derives the live entries with the new values and
replays the requests from that point.

Two internal events have a place in the intake order that the ports do not
show. A START is known when the REGISTER_ACK passes ``s_rpt``, and a zero
entry for a quarantined link when its REPORT does, but the intake serves
both a little later, round-robin with ``s_rpt``. The model writes them at
once and accepts, for the next two ``s_rpt`` requests, the grant computed
with or without them. A CANCEL is learned only when the link's next GATE
carries a later serial, so its grant is checked against ``[base, base + D]``
under the ledger cap and its link's carry becomes a range. The model keeps
every carry as a range, narrows it with each observed grant, and is exact
again once the range closes. Every other grant is checked exactly.

Placement happens at an internal clock between the REPORT's ``s_rpt``
transfer and the GATE's ``m_gate`` transfer. The model therefore predicts
``S`` exactly when SEI or the bundle tail sets the start. When ``t + RTT``
sets it, the scoreboard checks that ``S - RTT - GATE_LEAD`` lies within the
values ``now`` took in that interval, and the model continues from the
observed ``S``.

Invariants
~~~~~~~~~~

The scoreboard fails a test on any of these:

#. Burst windows at the OLT never overlap. A leader starts no earlier than
   the previous end plus that ONU's laser-off and guard, and a follower no
   earlier than the previous end.
#. The grants of one polling cycle never exceed ``CYCLE_BUDGET``, and each
   grant equals the model's.
#. Every active link is granted within two polling cycles.
#. No link outside the active state is ever granted.

The bound checkers (``dv/checkers/kd_<unit>_chk.sv``) add the local rules:
stable payload while valid and not ready on every record bus, ``m_gate``
valid never falling without a transfer, deadline order out of kd_gq, FIFO
and queue counts in range, at most one of awaiting and busy per link, and no
swap while an old-epoch request is in flight.

Tests
-----

Bring-up and steady state
~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 16 54 18 12

   * - test
     - what it checks
     - covers
     - status
   * - ``link_add``
     - A link added by a commit goes through REGISTER, the ranging GATE and a
       REGISTER_ACK to ACTIVE, with a RANGED event and its first GATE.
     - ranging
     - built
   * - ``steady_16``
     - 16 links with bursty traffic in limited mode. Every GATE is compared
       with the model and the ledger never binds after the first cycle.
     - grant timeline, limited mode, DR-13
     - built
   * - ``steady_256``
     - 256 links on 128 ONUs with two adjacent links per ONU, so bundles form
       every cycle. No miss or overlap may appear.
     - shared guard, DR-3
     - built
   * - ``regmap``
     - Reset values, ``SLVERR`` on unlisted addresses, read-only and W1C
       behaviour, counter clear, table commands in both banks, and every
       commit error cause in its order. ``VERSION`` reads 0x00020000,
       ``BUILD`` bit 0 is clear, counters 0 to 35 read 0 and the word past
       counter 35 and the gaps around the statistics block return
       ``SLVERR``. The statistics registers hold their reset values
       (``CYCLE_MIN`` 0xFFFFFFFF, every other one 0, ``FRAME_NUMBER`` and
       ``FRAME_START`` included), writes to the read-only ones are ignored
       with ``OKAY``, a ``STAT_CMD`` write with bit 31 set starts an
       ordinary snapshot and ``UTIL_INTERVAL`` honours byte strobes. LIMITED_SUM is checked with 16 links,
       ``GMAX`` 7812 and ``B`` 31248. BASE_SUM is checked with a tiered set
       one TQ over ``B`` (rejected) and one exactly at ``B`` (accepted).
       The registration FIFO keeps its order and its oldest entries on
       overflow, and a REGISTER_REQ with a negative round-trip time counts
       ``DROP_MALF`` and is not pushed.
     - registers, DR-6, DR-12, DR-13
     - built
   * - ``reset_traffic``
     - Reset in mid-traffic. An AXI4-Lite access and an ``s_rpt`` record are
       presented in the first clock after reset and must not be accepted until
       the second. Every register, token and counter is back at its reset
       value.
     - reset rule
     - built
   * - ``commit_rederive``
     - 256 live links in limited mode. Commits change the weight of one link,
       the weight of 16 links, ``MIN_GRANT``, and then only ``GMAX``. Each
       must send one table request per changed live link between the swap
       and the release (1, 16, 256 and none) within the hold given under
       Latency and throughput in the interface specification.
     - level table, commit point
     - built
   * - ``table_zero``
     - Six links in limited mode. A drift quarantine must send exactly one
       zeroing table request for its link and raise
       ``IRQ_STATUS.QUARANTINE``, a removal by commit exactly one table
       request at the commit point, and no other link may get any.
     - level table, quarantine
     - built

Weighted and tiered allocation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests need kd_fair and the level table in kd_alloc and kd_rpt. Without
them they fail at the first weighted or tiered grant, which the block then
gives as its base alone.

.. list-table::
   :header-rows: 1
   :widths: 16 54 18 12

   * - test
     - what it checks
     - covers
     - status
   * - ``alloc_model_check``
     - The model alone on hand-worked cases: the level over one and two live
       entries, four carry steps at weight 1 of 3 (33, 33, 33, 34), the
       demand written by START and CANCEL, a quarantined link leaving the
       table, tiered base, peak and MIN_GRANT, and the tiered reserve.
     - reference model
     - built
   * - ``latency_modes_limited``, ``latency_modes_weighted``, ``latency_modes_tiered``
     - 256 active links in two-link bundles, REPORTs one every 32 clocks on
       average and never three within 16 clocks, START re-polls of two
       re-added links mixed in, ``m_gate_tready`` high. Fails above 96
       clocks from ``s_rpt`` to ``m_gate``, and also when the stimulus
       misses its rate.
     - latency in every mode, DR-7
     - built
   * - ``fair_weighted``, ``fair_tiered``
     - 32 links with weights 1 to 255, bursty on-off sources and RTTs up to
       390 TQ at a time scale of 32. Each link's share over 64 cycles is
       compared with its weighted max-min allocation, see Fairness.
     - weighted max-min, carry, DR-9
     - built
   * - ``reconfig_weighted``, ``reconfig_tiered``
     - Ten random commits during traffic changing weights, F, A, P, ``B``,
       ``MODE``, ``MIN_GRANT`` and ``GMAX``, and adding or removing two
       links. Every commit lands within two polling cycles and every grant
       stays exact across the commits.
     - commit re-derivation, DR-8
     - built
   * - ``commit_hold``
     - 256 active links. Prints the time from ``s_rpt`` to ``m_gate`` of the
       request held at commit points that change 1, 16 and 256 links and
       ``MODE``. The figures are measured, not bounded.
     - commit hold
     - built
   * - ``ledger_binds``
     - 256 links and ``B`` 3906 (125000 / 32): 56 backlogged and 200 idle
       with ``MIN_GRANT`` 4, where no
       grant may be cut below its base; then the idle links turn bursty so
       demands shift within a cycle and the ledger binds with the unserved
       reserve in force; then tiered mode with F and A and ``MIN_GRANT`` 0,
       where it must bind with assured parts in the reserved bases.
     - ledger, DR-6
     - built, third phase fails

Corner cases of the requirements
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 16 54 18 12

   * - test
     - what it checks
     - covers
     - status
   * - ``sei_behind``
     - Sparse REPORTs on an idle port so that ``t + RTT`` sets every start,
       mixed with bursts that put SEI ahead again.
     - SEI behind now + RTT
     - built
   * - ``remove_in_gq``
     - A link is disabled while its GATE waits in kd_gq behind a stall. The
       GATE is still sent, the REPORT closes the token, the link becomes FREE
       with DRAIN_DONE and a DEREGISTER record, and it is then added again.
     - link removed while its grant waits in kd_gq, DR-2
     - built
   * - ``remove_pending``
     - A link is disabled while its CANCEL re-poll is pending, and again when
       its REPORT is the held commit-point request. Both drain to FREE.
     - DR-2
     - built
   * - ``drift_after_grant``
     - The RTT changes by less than ``DRIFT_LIMIT`` after a grant has been
       issued. The outstanding window keeps its placement and the next one
       uses the new RTT. A step past the limit quarantines the link, which
       is then reranged and comes back ACTIVE with the new RTT.
     - RTT drift after a grant, reranging
     - built
   * - ``all_zero``
     - Every link reports zero. Each still gets a zero grant and a window of
       ``r``, the cycle is ``N(r + g)`` and no link is skipped.
     - all links reporting zero
     - built
   * - ``wrap_in_grant``
     - ``now`` is loaded close to 2^32 so that windows, deadlines and REPORT
       window checks straddle the wrap.
     - local time wrapping inside a grant
     - built
   * - ``disc_window``
     - Discovery is turned on by a commit under traffic. The first window
       follows the commit and each next one leaves ``DISC_PERIOD`` after the
       one before, within 64 TQ. Every discovery window is judged on the
       timeline by the model. REGISTER_REQs at ``S - 1``, ``S``,
       ``E + RX_TOLERANCE`` and one TQ later are taken or dropped as the
       window says. With ``DISC_PERIOD`` back at zero no window opens and every
       REGISTER_REQ is taken.
     - discovery windows, REGISTER_REQ intake
     - built

Burst monitoring, discovery and recovery
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The model keeps its own expected-window list, filled from the windows seen
on ``m_gate`` in start order, and judges every ``s_burst`` segment at its
transfer by the rule of the specification. It retires windows at
``E + MISS_TIMEOUT``, counts misses, quarantines, sends RETIRE re-polls
through the intake rules, blocks rogue ONUs and cancels their queued GATEs.
A GATE cancelled in kd_gq never reaches the model's list, which matters only
when windows lie closer together than ``RX_TOLERANCE``. A link that waits for
the retirement of a window whose REPORT was lost is exempt from the
two-cycle invariant until ``E + MISS_TIMEOUT``, and the tests below bound its
next grant directly. Every test runs four to sixteen links with on-off
traffic, RTT drift and random ``m_gate`` stalls around the fault, and ends
with the counter and event comparison.

In the last runs every check of these tests held except the end-of-test
counter check. The block does not count the RETIRE re-poll of a window whose
REPORT was accepted as ``DROP_STALE``, nor the RETIRE of a link that is
already RANGING or FREE as ``DROP_STATE``, so the tests are listed as xfail
until that is settled. The same check now fails every older test with traffic.
``discovery`` also finds that a collision never delays the next discovery
window.

.. list-table::
   :header-rows: 1
   :widths: 16 54 18 12

   * - test
     - what it checks
     - covers
     - status
   * - ``miss_quarantine``
     - An ONU leaves ``MISS_LIMIT + 1`` windows unanswered. The link is
       quarantined at that miss count (``MISS_QUAR``, MISS_QUAR event with
       the count, ``IRQ_STATUS.QUARANTINE``), reranged through REGISTER, the
       ranging window and REGISTER_ACK, and polled again. A second ONU also
       ignores its ranging GATEs, so with ``RANGE_RETRIES`` 1 its reranging
       fails: RANGE_FAIL event and counter, a DEREGISTER, and the link FREE.
     - misses, reranging
     - built
   * - ``early_late``
     - Three rounds on two links of ``MISS_LIMIT`` bursts sent early and late
       by more than ``RX_TOLERANCE``, each followed by an on-time burst. The
       counts match and no link is quarantined, so every on-time burst
       cleared the miss count. Bursts off by exactly ``RX_TOLERANCE`` are on
       time.
     - early and late segments
     - built
   * - ``rogue_block``
     - A segment from a committed but disabled link of ONU 4 lands in the
       window of link 1. ``ROGUE``, a ROGUE event naming ONU 4 and
       ``IRQ_STATUS.ROGUE`` follow, ``ONU_BLOCKED`` shows ONU 4, and its
       enabled link gets no GATE for 25,000 clocks while the others are
       polled. ``ONU_UNBLOCK`` restores its polling. An undecoded segment
       then raises a ROGUE event with ONU 0xFF and blocks nothing.
     - rogue detection, blocking
     - built
   * - ``block_new_link``
     - A rogue segment blocks ONU 4. Software then writes the entry of its
       link 4 again with a new weight and commits, so the entry lands in the
       other bank while the ONU is blocked. ``LINK_STATUS`` must show the
       block, three REPORTs of the link count ``DROP_STATE``, and the link
       gets no GATE for 25,000 clocks. After ``ONU_UNBLOCK`` it is granted
       again and the block bit is clear.
     - link entry written under a block
     - built
   * - ``discovery``
     - Five unregistered ONUs with RTTs of 400 to 440 TQ answer discovery
       windows at random offsets within a ``DISC_SPREAD`` of 40 TQ. Overlapping REGISTER_REQ bursts reach the
       block as one collision segment, and each ONU then skips 0 to 3
       windows. Every ONU ends up in the registration FIFO with its MAC and
       RTT, software adds a link for each and all are ranged. ``DISC_OPEN``
       and ``DISC_COLL`` match the model, windows are whole periods apart and
       only a collision delays one. A REGISTER_REQ one TQ past
       ``E + RX_TOLERANCE`` counts ``DROP_WINDOW`` and one with its receive
       time before its timestamp counts ``DROP_MALF``, and neither is pushed.
     - discovery, collisions
     - built
   * - ``commit_in_disc``
     - Six commits are written as a discovery GATE leaves, one of them
       changing ``DISC_PERIOD``. Each lands within two polling cycles, the
       window period runs on from the previous request, and a fresh ONU that
       answers each window is taken into the registration FIFO, so no window
       was moved or dropped. At least one commit must land before its window
       ends.
     - commit during a discovery window
     - built
   * - ``event_overflow``
     - Software reads no event. Sixteen RANGED events, eight quarantines with
       their RANGED events, three undecoded rogues and four drains raised
       close together overfill the 32-entry FIFO. Every event read at the
       end was raised, the rest equal ``EVT_OVF``, and ``IRQ_STATUS.OVERFLOW``
       is set.
     - event FIFO overflow
     - built

Statistics
~~~~~~~~~~

The statistics part of the model keeps the three counters of every link
from what the scoreboard already sees. Granted takes the data quanta of each
GATE record presented on ``m_gate``, which is its length less the report
time and, for a leader, less laser-on and sync. That grant has already been
compared with the allocation model. When the burst monitor model matches a
GATE window with an on-time, early or late segment, used takes
``min(U, G)`` with ``U`` from bits 87:64 of the segment, and wasted takes
the rest. A GATE window that retires unmatched adds its whole ``G`` to
wasted. A cancelled GATE never reaches the model, so it counts nowhere.

Every test now holds segments as well as REPORTs for a few clocks around
the disabling write at its end, because the model learns of the write only
at its response and the block drops every segment once it is disabled.

The model notes each polling cycle opening as a range of ``now``. A REPORT
opens its cycle within 16 clocks of its ``s_rpt`` transfer, which is at most
3 TQ at three ticks per 16 clocks, so its range is ``[n, n + 3]``. A RETIRE
or START re-poll opens at a clock the ports do not show, and we allow 2 TQ
before and 8 TQ after the moment the model sees its cause. A cycle time lies
between the low end of its opening less the high end of the previous one and
the high end less the low end, and ``CYCLE_LAST``, ``CYCLE_MIN`` and
``CYCLE_MAX`` must fall in those ranges. Between two REPORT openings the
tolerance is therefore 3 TQ either way. ``CYCLE_COUNT`` is compared exactly
when no re-poll was accepted within 12 TQ of a REPORT, because only then are
the intake order and the served bits known. Otherwise it may differ by the
number of such meetings. A CANCEL that the model learns of only from the
link's next GATE has no known time, and the cycle check then fails.

``stat_saturate`` is not built. A counter saturates at 2^48 - 1 quanta,
and a link can be granted at most one quantum per TQ, so it would take
2^48 TQ (52 days of port time, about 1.5 x 10^15 clocks) to get there.
Software cannot preset a counter, so the saturating add is not covered at
the top level.

.. list-table::
   :header-rows: 1
   :widths: 16 54 18 12

   * - test
     - what it checks
     - covers
     - status
   * - ``stat_counters``
     - 24 links, 12 of them in pairs on six ONUs so that bundles form, with
       on-off traffic (a frame every 400 TQ while on, about 0.6 of the port
       over all links), RTT drift and ``m_gate`` stalls. After a
       ``CNT_CLEAR`` taken while no record moves, one fault is injected
       every 3,000 clocks on average for 300,000 clocks: a muted window, a
       lost REPORT, a segment that reports up to 200 quanta more than it
       carried, or, on the links alone on their ONU, a burst 9 to 20 TQ
       early or late. After the quiet end every link's counters, and those
       of two unused links, equal the model's exactly, and granted equals
       used plus wasted in the block and in the model. The test fails unless
       a segment was capped at ``G``, a window retired unmatched, a segment
       was early, one was late and a follower was sent. The cycle figures
       are then checked as described above.
     - statistics counters, cycle figures
     - built
   * - ``stat_read_clear``
     - 12 links, 4 of them in pairs, with the same traffic and faults. A
       snapshot with bit 8 set is taken of a random link every 100 to 3,000
       clocks for 300,000 clocks. After the quiet end, 16 pairs of
       ``STAT_CMD`` writes are sent, the second offered in the clock of the
       first response. A second write answered ``SLVERR`` must leave the
       first snapshot in the data registers and the second link's counters
       untouched, and one answered ``OKAY`` is taken into the sums. The test
       fails if no pair met ``BUSY``. Half the links are then read with a
       clear, and their snapshots must sum to the model's totals. The other
       half, read without one, must show the totals less what was read.
       ``CNT_CLEAR`` then clears every link and the cycle figures read 0,
       0xFFFFFFFF, 0 and 0, and the end-of-test check finds every event
       counter at 0.
     - snapshot order, ``BUSY``, ``CNT_CLEAR``
     - built

Framed build
~~~~~~~~~~~~

The same bench runs the framed top ``kd_top_frame`` when it is compiled with
``+define+KD_FRAMED``, and ``dv/tests.list`` names these tests with a
``frame:`` prefix. The GATE sink is replaced by a map sink with random
backpressure up to ``KD_GATE_STALL_MAX`` clocks and a long stall on request
that holds a header past the deadline of the next map. The MAC hands each
map entry to its ONU when the entry leaves, and the ONU transmits it at
``S - RTT`` with the RTT the entry carries. A leader part and a continued
part begin with laser-on and sync, a follower's first part does not, and
only the last part ends with the REPORT. Every part gives its own
``s_burst`` segment. An ONU that can no longer reach a part leaves it idle.

The reference model keeps the frame grid from the headers it has checked.
Each header must carry the next number and start where the previous frame
ends. Its length must be a ``FRAME_LEN`` that was active at some time from
``LOOKAHEAD`` before the frame to its header, because the grid is fixed when
the timeline first places a window that far ahead. The first header after
reset is frame 0 and starts ``MAP_LEAD + FRAME_LEN`` after the enable, and
the first after a time load starts that far after the loaded time with a
number above the last one sent. A commit is seen by software a few clocks
after it lands, so around a commit both the old and the new value of
``FRAME_LEN`` and ``MAP_LEAD`` are accepted.

Each map is checked as it leaves:

* the header is presented no earlier than the clock in which ``now``
  reaches ``F_k - MAP_LEAD`` and, when the previous map left before that
  clock, at most ``KD_MAP_CLOSE_LAT`` (16) clocks after it,
* the count matches the entries and ``m_map_tlast`` is on the last record
  only,
* window entries come first, in strictly rising start order, each within
  its frame, and the REGISTER and DEREGISTER entries follow,
* a map never holds more than ``KD_MAP_DEPTH`` windows,
* a header presented more than 1 TQ after ``F_k - RTT_MAX - MAC_MARGIN``
  counts ``MAP_LATE`` and one exactly 1 TQ after it may count either way,
  because the block may judge the header one clock before it is seen.

A GATE window is checked once its last part has left. Every part ends where
its data ends, so a part carries its length less its laser-on and sync time
(none on a follower's first part) and less the report time on the last part.
The sum over the parts must equal the model's grant, checked as the polling
build checks a GATE length. The model then rebuilds the parts from the first
start with the split rule and the frame ends it knows, and compares every
part and its flags. The first start is checked like a polling start. A
start at SEI must be reachable, and a start set by ``now + GATE_LEAD + RTT``
must have a placement clock between the request's intake and the
presentation of its map header, and no later than the close of its frame. A
leader that starts on a frame start is accepted when the rule could have
given a start at or before it (step 1, the no-data rule or a full map), and
it counts ``MAP_FULL`` when the frame before it holds ``KD_MAP_DEPTH``
windows. Ranging and discovery entries go through the polling checks with
``S - RTT_MIN`` as their transmit start.

The four invariants hold on the map records. The first and fourth are
checked as in the polling build, on the parts and their windows. The second
compares each window's grant with the model. For the third we count a link
as granted in the polling cycle of its accepted request, as in the polling
build, and require its window to reach a map. Its map can wait up to
``LOOKAHEAD`` plus ``MAP_LEAD``, so in the framed build "within two cycles"
bounds the request, and the end-of-test check that no request is left
without its window bounds the map.

No framed test measures a utilization figure. The steady tests print the
REPORT-to-map latency, from the ``s_rpt`` transfer to the presentation of the
header of the map that holds the window's first part, and to the presentation
of that entry. The ranging unit brings up one link a frame in this build,
because each attempt waits for the next map, and this sets the length of every
framed test.

``frame:steady_256`` therefore runs in frames of ``KD_FRAME_LEN_MIN`` (1024
TQ) with ``MAP_LEAD`` at its minimum of ``RTT_MAX + MAC_MARGIN + 16`` (240 TQ),
so that its 256 links come up in about 1.5 million clocks, a little over one
frame a link. Its grants follow the cycle of the reference paper scaled by
s = 32. A budget of 125,000 TQ over 256 links gives 488 TQ a link, and
488 / 32 rounds to a ``GMAX`` of 15 TQ. The
test checks no figure against a tolerance, so the fixed delays need no bound
here, and the latency it prints holds at this scale only. The guard is 2 TQ,
because with a longer one a cycle of 256 idle polls outlasts a frame and every
later ranging window waits a cycle behind SEI. The links are committed in one
batch, since the ranging unit serves them one at a time in any case. The
latency figures count only the windows checked after the last link was
ranged.

We ran every framed test on the framed top with the ``kd_tl`` change that
ends a split part where its data ends, one at a time with the seeds of
``dv/tests.list`` and the exact grant check on every part. Wall times are from
the shared machine with other simulations running.

==========================  ========  =========  ==========================================================
test                        result    wall (s)   notes
==========================  ========  =========  ==========================================================
``frame:steady_16``         passed    103        181 windows, 11 splits, one cut where its data ends
``frame:steady_256``        passed    268        34,168 windows, 16,872 followers, 14 splits, 2 cut short
``frame:steady_weighted``   passed    116        185 windows, 7 splits
``frame:commit_traffic``    passed    125        30 splits, every counter and event as modelled
``frame:reset_traffic``     passed    43         20 maps, close at most 2 clocks after its time
``frame:wrap_in_frame``     passed    39         9 splits, one across the wrap
``frame:map_full``          passed    11         14 maps of 256 windows, 13 moves
``frame:map_late``          passed    51         one late map, ``MAP_LATE`` 1 as modelled
``frame:frame_time_load``   passed    54         held map sent whole, DEREGISTER of link 3 after the load
``frame:split_report``      passed    49         16 splits, 3 cut where their data ends
==========================  ========  =========  ==========================================================

In ``frame:steady_256`` the REPORT-to-map latency over the 1,401 windows after
the bring-up was 14,163 clocks on average and 25,223 at most to the header,
and 14,224 and 25,319 to the entry. In ``frame:steady_16`` and
``frame:steady_weighted``, with 16 links, frames of 2048 TQ and a ``MAP_LEAD``
of 1064 TQ, it was 10,867 and 9,130 clocks on average and 73,282 and 74,504 at
most to the header, and the entry followed its header by 8 and 19 clocks on
average.

The bring-up of ``frame:steady_256`` took 1,485,011 clocks, about 1,090 TQ a
link against the floor of one 1024 TQ frame. Evaluation of the RTL takes about
95% of the simulation time, so the test runs for about four and a half
minutes, longer than the three minutes we aim at, and we found no legal
setting that shortens it further.

After the later ``kd_tl`` checker changes were merged we ran every framed test
again except ``frame:steady_weighted`` and ``frame:commit_traffic``, and all
passed (``frame:steady_256`` in 291 s). The polling tests ``time_load`` and
``wrap_in_grant`` also passed with the scoreboard change below.

``frame:frame_time_load`` failed in the bench, not in the block. At a load the
scoreboard flushed its window checks with the loaded time, so the burst
monitor model retired every expected window before it forgot them. Link 3,
draining and still awaiting its window, then took a RETIRE re-poll that the
block rightly never gives, because a load empties the expected-window list
without counting anything. The flush now leaves the burst monitor model
alone.

.. list-table::
   :header-rows: 1
   :widths: 16 54 18 12

   * - test
     - what it checks
     - covers
     - status
   * - ``frame:steady_16``
     - 16 links with bursty traffic in limited mode, ``GMAX`` 7812 in frames
       of 2048 TQ, so large windows split. At least one split and no late
       map. Prints the REPORT-to-map latency.
     - framed timeline, split rule
     - passed
   * - ``frame:steady_256``
     - 256 links on 128 ONUs with two links each in frames of 1024 TQ, so
       bundles form in every frame, then 110,000 clocks of bursty traffic
       with a ``GMAX`` of 15 TQ. At least 1000 windows after the bring-up,
       a follower, no late map. Prints the REPORT-to-map latency.
     - followers, latency
     - passed
   * - ``frame:steady_weighted``
     - As ``frame:steady_16`` in weighted mode with weights 1 to 8.
     - weighted grants in maps
     - passed
   * - ``frame:commit_traffic``
     - Commits during traffic change ``GMAX``, ONU overheads,
       ``FRAME_LEN`` to 2048 and ``MAP_LEAD``, remove a link and add one. A
       later frame must take the new length, the removed link drains and the
       added one is granted.
     - frame grid changes
     - passed
   * - ``frame:reset_traffic``
     - Reset while a map is presented and stalled. ``m_map_tvalid`` is low
       in reset, and maps start again from frame 0 after the next enable.
     - reset rule
     - passed
   * - ``frame:wrap_in_frame``
     - A time load puts the wrap of local time 100 TQ before the end of the
       second frame after it, with backlogged grants of 1200 TQ in frames of
       2048 TQ. A frame must hold the wrap and a split window must span it.
     - wrap-safe frame arithmetic
     - passed
   * - ``frame:map_full``
     - Discovery windows of 1 TQ every TQ in frames of 1024 TQ fill each map
       to 256 windows. ``MAP_FULL`` counts the moves. No link is enabled,
       because a GATE segment that starts where a discovery window ends is
       judged as a discovery segment.
     - full map
     - passed
   * - ``frame:map_late``
     - The sink holds a header for about 1.3 frames, so the next map is late.
       ``MAP_LATE``, ``IRQ_STATUS.DEADLINE``, idle windows that retire as
       misses, and three windows or more per link afterwards.
     - late map
     - passed
   * - ``frame:frame_time_load``
     - Link 3 loses its REPORT and is removed, and a ``MISS_TIMEOUT`` of
       30000 TQ keeps its window open. A map is held for 2.3 frames and time
       is loaded while the following maps wait. The held map leaves whole,
       the waiting ones are discarded, the next map starts on the loaded
       time, and the DEREGISTER of link 3 is sent after the load. No window
       retires at the load, so link 3 drains without a RETIRE.
     - time load with maps pending
     - passed
   * - ``frame:split_report``
     - Four backlogged links with a report time of 400 TQ and a ``GMAX`` of
       600 TQ in frames of 2048 TQ, so the data of many split windows fits
       before the frame end while the report does not. At least one part
       must end where its data ends, and the exact grant check holds.
     - split rule, short parts
     - passed

Review findings
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 16 54 18 12

   * - test
     - what it checks
     - covers
     - status
   * - ``drop_report``
     - The MAC drops three REPORTs of one link after on-time bursts. Each
       time the link is granted again after ``E + MISS_TIMEOUT`` and before
       ``E + MISS_TIMEOUT`` plus one polling cycle of every link at ``GMAX``
       with its overheads, ``GATE_LEAD`` and ``RTT_MAX``, and no miss is
       counted. A drift step of ``RX_TOLERANCE + r + 10`` then puts the next
       REPORT of another link past its window (``DROP_WINDOW``) with a late
       burst, the link is granted again within the same bound, and the late
       windows that follow quarantine it and rerange it to the new RTT.
     - DR-1
     - built
   * - ``bundle_cancel``
     - An ``m_gate`` stall cancels a bundle. Leader and follower are
       cancelled together and the tail follower is reclaimed.
     - DR-3
     - built
   * - ``follower_deadline``
     - The leader is presented and then stalled. The follower takes its own
       deadline and is not cancelled again and again.
     - DR-11
     - built
   * - ``lookahead_min``
     - RTT of 200 us with the smallest ``LOOKAHEAD`` that passes the commit
       check. No grant is held for good and every link meets the two-cycle
       bound.
     - DR-4, DR-12
     - built
   * - ``time_load``
     - A time load with GATEs queued and tokens outstanding, once by a small
       step and once by more than 2^31. Queued GATEs are discarded, every
       link is re-polled and granted within two cycles, ``TIME_LOAD``
       increments and its interrupt is set.
     - DR-4, DR-16
     - built
   * - ``gate_stall``
     - ``m_gate_tready`` is held low for ``KD_GATE_STALL_MAX`` clocks across
       the head record's deadline. The presented record still leaves and
       later ones are cancelled at their deadlines.
     - DR-5
     - built
   * - ``min_grant``
     - 56 backlogged and 200 idle links with ``MIN_GRANT`` 4 and ``B``
       125000. The ledger does not bind after the first cycle.
     - DR-6
     - limited part built, the weighted part is in ``ledger_binds``
   * - ``bmon_reclaim``
     - Three ``m_gate`` stalls of ``KD_GATE_STALL_MAX`` clocks cancel queued
       GATEs, and the last one placed is reclaimed each time. Random traffic
       then fills the reclaimed space. ``ROGUE``, ``BURST_MISS``,
       ``BURST_EARLY`` and ``BURST_LATE`` stay at zero, no ONU is blocked and
       every link stays ACTIVE. Windows here are 2 TQ long with a guard of
       1 TQ, closer together than ``RX_TOLERANCE``, so every segment relies
       on matched and cancelled windows being passed over.
     - DR-14
     - built
   * - ``fair_rederive``
     - Eight weight changes on 32 backlogged links with a REPORT about
       every 32 clocks, each committed while ``m_gate_tready`` is held low
       for ``KD_GATE_STALL_MAX`` clocks again and again, so old-epoch
       requests are still in flight at the commit point. Every grant matches the model of its own epoch, and the test
       fails if fewer old-epoch requests than commits were in flight.
     - DR-8, DR-15
     - built

The unit benches (``dv/unit/tl`` and ``dv/unit/gq``) compare kd_tl and kd_gq
with a scalar model of the rule written inside each bench. The kd_tl bench
covers SEI behind ``now + RTT``, wrap inside a window, followers and their
deadlines, the lookahead hold, reclaim and time load (DR-3, DR-4, DR-11). The
kd_gq bench covers order, cancellation at the deadline, a stall across the
head's deadline and flush (DR-5). Both run with backpressure and a reset in
mid-traffic. The kd_disc_win bench (``dv/unit/disc_win``) checks that no
discovery request comes before it is due, that a due one starts within 10
clocks while the port is free, the collision factor ``1 + k``, the restart
at a time load and at a period change, and the frozen request fields.

The kd_map bench (``dv/unit/map``) plays kd_tl and kd_frame around kd_map
and checks every record on ``m_map`` against a model of the map rules kept
in the bench. It checks the header fields and count, each frame's windows in
order with their RTT, the messages taken up to the start of the map,
``m_map_tlast``, ``pr_valid`` and ``pr_data`` for every GATE entry,
``MAP_LATE`` and ``irq_deadline`` with ``now`` of the header's first clock,
``close_ready`` against the close queue, and the ``GATE_SENT`` and
``MAP_SENT`` totals. Its phases reach frames of 256 parts, parts up to about
150 frames ahead, a full store, a full close queue, a full message queue,
stalls up to and beyond ``KD_GATE_STALL_MAX``, time loads with a map in
progress, with maps waiting and with open parts, wrap of ``now`` and of the
frame numbers, and resets in mid-traffic, and it fails when one of them was
not reached. Seeds 1 to 30 pass. Nine single-line faults put into kd_map by
hand (lateness and its clock, the bank of the late deadline, the store
pointer after a time load, the run count, the frame match, the message
count, the presentation report) were each caught by seed 1.

Level table bench
~~~~~~~~~~~~~~~~~

The kd_fair bench (``dv/unit/fair``) compares every level result with
``kd_level_model``, a plain class in ``dv/tb/kd_level_model.svh`` that the
top-level model can include as well. The class finds the level by a binary
search over the 40-bit code with exact 64-bit sums. Before the run it is
checked against hand-worked answers, and against a second derivation that
saturates the links in order of their breakpoints ``ceil(D * 2^16 / w)``, on
200 random tables with 10 budgets each.

Each operation is drawn once with ``$urandom``. Its budget is taken from the
table as it will be after the write: 5 % anywhere, 10 % at or below the sum
of bases (X = 0), 15 % at, one below or just above the bases plus the
demands, 25 % within one TQ of the budget at which a chosen link saturates,
and the rest in between. The saturation budgets matter because the level can
sit exactly on a link's breakpoint, where the used water is no longer linear
in the level. ``m_lv_ready`` is random in most phases. ``+SEED=<n>`` seeds
the run and ``+test=<phase>`` runs one phase alone, without the coverage
counts.

The bench fails on any of these:

* a level or reserve that differs from the model,
* a result without a SEARCH operation, including in the 60 idle clocks after
  every phase,
* ``m_lv_valid`` falling, or ``m_lv_data`` changing, while ``m_lv_ready`` is
  low,
* ``s_op_ready`` or ``m_lv_valid`` high in a clock of reset or in the clock
  after it,
* no transfer for 2,000 clocks while work is pending,
* in a full run, any count of the cases below that stays at zero.

.. list-table::
   :header-rows: 1
   :widths: 16 54 18 12

   * - phase
     - stimulus
     - covers
     - status
   * - ``tables``
     - Tables of 1, 2, 3 to 16, 17 to 128, 129 to 255 and 256 live links, each
       filled first and then given 600 random operations, half of them
       searches, with some entries zeroed and rewritten.
     - level between the bounds, X = 0, every demand fitting
     - built
   * - ``ties``
     - Most links share one demand per unit of weight (1, 3, 1000 and 65535
       TQ), some with equal demand and weight, over 64 and 256 links.
     - equal demand levels
     - built
   * - ``extremes``, ``largest``
     - Weights of 1 and 255, demands of 0, 1 and 2^24 - 1, bases of 0 and
       2^24 - 1. Then all 256 links at the largest demand with weight 255 and
       with weight 1, and budgets from 0 to 2^24 - 1, so that the reserve and
       every sum reach their widths. Last, one link alone at weight 1 puts
       the level close to 2^40.
     - widths of products and sums
     - built
   * - ``zero_demand``, ``single``, ``zeroing``
     - Live links that all demand zero, one link that is zeroed and rewritten,
       and 40 % of the operations zeroing an entry.
     - zero entries
     - built
   * - ``cycles``
     - SERVE on 60 % and NEWCYC on 15 % of the operations, so that both
       often come in one operation.
     - reserve, served bits
     - built
   * - ``back_to_back``, ``backpressure``
     - Operations with and without SEARCH offered in every clock, with
       ``m_lv_ready`` high, over 256 links and over 4 links so that one link
       is often written twice in a row, and then with ``m_lv_ready`` high in
       only 20 % of the clocks and held low for 50 to 300 clocks now and
       then.
     - DR-7, held results
     - built
   * - ``reset``
     - Resets of 1 to 3 clocks while an operation or a result is pending. A
       search operation waits on ``s_op`` through the reset and must be taken
       in the first clock the port accepts.
     - reset rule
     - built
   * - ``soak``
     - Six tables of random size, 1,000 operations each, 80 % of them
       searches.
     - everything above, at length
     - built
   * - ``perf``
     - All 256 links live, ``m_lv_ready`` high and operations offered in
       every clock: 500 searches, 500 without SEARCH and 500 mixed.
     - DR-7
     - built

The ``perf`` phase measures the time from each ``s_op`` handshake to
``m_lv_valid`` and the interval from each accepted operation to the next.
It fails if a result comes later than 40 clocks, if the next operation after
a SEARCH operation is taken later than 24 clocks after it, or if the next
operation after one without SEARCH is taken later than 8 clocks after it. An
interval counts only when the next operation was offered in the clock after
the previous handshake. A bench that measures nothing fails as well. The
bench prints the largest latency, the shortest and longest interval after a
SEARCH operation and the longest after another.

Performance tests
-----------------

The performance tests scale time parameters by a common factor ``s``, never
the tick rate. Times are rounded to whole TQ (16 ns, half up) and every
target is recomputed from the rounded values. The pipeline delay,
``GATE_LEAD`` and ``MAC_MARGIN`` do not shrink with ``s``, so each test
either shows that they cannot reach its figure or chooses ``s`` so that they
move the figure by less than a fifth of its tolerance. Utilization is
measured as granted data time, read from the windows the block sent, over
elapsed time on the receive timeline, over whole polling cycles after a
warm-up. The used-data figure is printed beside it but not checked, because
packing whole frames leaves part of every large grant unused.

Utilization, limited mode
~~~~~~~~~~~~~~~~~~~~~~~~~

``util_limited`` (built) uses N = 16 links on 16 ONUs, one of them
backlogged and the others reporting zero. The parameters of the reference
paper ("Dynamic Bandwidth Allocation Schemes to Improve Utilization under
Non-Uniform Traffic in Ethernet Passive Optical Networks", section III) are
taken unscaled. Laser on, laser off and sync are 0, because the paper's guard
time includes them.

======================  ======================  ================
parameter               value                   TQ
======================  ======================  ================
Gmax                    125 us                  7813
guard g                 5 us                    313
report time r           0.512 us                32
RTT                     up to 32 us             up to 2000
``CYCLE_BUDGET``        N x Gmax                125008
======================  ======================  ================

The target is Gmax / (Gmax + N(r + g)) = 7813 / 13333 = 58.60 %, with a
tolerance of 0.5 points.

No scaling is needed. When the backlogged link reports, the windows of the
15 idle links (15 x 345 TQ) and one guard lie between ``now`` and SEI. The
fixed delays would only matter if RTT + ``GATE_LEAD`` + pipeline delay
exceeded 5488 TQ, and here they are at most 2000 + 256 + 18 TQ. SEI therefore
sets every start and the cycle is exactly Gmax + N(r + g). The test fails if
any start in the measured cycles is set by ``t + RTT``. ``CYCLE_BUDGET`` must
be at least N x Gmax for the LIMITED_SUM check to pass.

The test also checks the block's own figure over one utilization interval
of k = 3 cycles, I = 3 x 13333 = 39999 TQ, which runs alongside the
measurement. The interval sums count each window when the burst monitor
finishes it, by a match or a retirement. ``UTIL_INTERVAL`` is written half a
cycle after a window of the backlogged link finished, so both ends lie half a
cycle from that link's window-use updates and the interval holds exactly k
of them. ``UTIL_GRANTED / I`` must then equal the scoreboard's measured
granted utilization. The block can count an update on the other side of an
end only if it comes within the band of that end, which is the time the
write took plus 3 TQ (``KD_STAT_LAT`` is 8 clocks, 2 TQ, and the model logs
an update within a clock of its cause). The tolerance is the quanta of the
updates within the band of either end, at most one window per end, over I,
plus 0.01 points for rounding. ``UTIL_GRANTED`` and ``UTIL_USED`` must also
equal the sums of the window-use updates the model logged in the interval,
within the amounts logged inside the bands. With the ends placed this way
the edge amounts are normally zero and the figures must agree exactly.

Utilization, P2 mode
~~~~~~~~~~~~~~~~~~~~

``util_p2`` (built) repeats the set-up in weighted mode with
equal weights (one weight drawn per seed) and ``CYCLE_BUDGET`` B = N x Gmax,
which is the paper's N Gmax (section III-B). The backlogged link gets the
whole budget. A cycle lasts B + N(r + g), about 700,000 clocks unscaled, so
we scale by s = 8.

======================  ======================  ================
parameter               value                   TQ at s = 8
======================  ======================  ================
Gmax                    125 us                  977
guard g                 5 us                    39
report time r           0.512 us                4
B                       N x Gmax                15632
RTT                     1.6 us to 6.4 us        100 to 400
======================  ======================  ================

The target is B / (B + N(r + g)) = 15632 / 16320 = 95.78 %, within 0.5
points. The fixed delays cannot reach it. After the backlogged link's REPORT
the 15 idle windows and the guards take 16 (r + g) = 688 TQ, while RTT plus
``GATE_LEAD`` (72 TQ) plus the pipeline delay is at most 400 + 72 + 18 = 490
TQ. SEI therefore sets every start, and the test fails if any start of the
backlogged link in the measured cycles is set by ``t + RTT``. It measures five
cycles after two of warm-up. The utilization interval check of
``util_limited`` runs alongside over k = 3 cycles, I = 3 x 16320 = 48960 TQ.
The ``m_gate`` stalls of up to 128 clocks (24 TQ) move a window far less
than the half cycle between the backlogged link's window-use updates and the
ends.

Utilization knee
~~~~~~~~~~~~~~~~

``knee_limited`` (built) measures the RTT effect of section IV-C of the
reference paper in limited mode. Link 0 on ONU 0 plays the paper's ONU1 and
is backlogged. Links 1 to 15, one per ONU, offer a total load rho at a
constant byte rate with random frames of 64 to 1518 bytes, preamble and gap
counted. Link 0 has RTT = 100 us and the others a random RTT between half
that and 100 us, which leaves the paper's condition (14) unchanged. The
paper's threshold, equation (18), is

   rho_th = (RTT - (N - 1) r - N g) / (Gmax + r + RTT)

which is 0.338 for RTT = 100 us, g = 1 us and N = 16. Below rho_th the
utilization is Gmax / (Gmax + r + RTT) + rho, and above it
(Gmax + rho N (r + g)) / (Gmax + N (r + g)), equation (19).

In the block the cycle below the knee is Gmax + r + RTT + e. The extra delay
e is the pipeline delay from ``s_rpt`` to placement plus ``GATE_LEAD``, less
r, because the REPORT's receive time is the start of the REPORT. It does not
shrink with s and moves the knee by

   delta = rho_th(RTT + e) - rho_th(RTT)

which must stay below 0.02 / 5 = 0.004. We set ``MAC_MARGIN`` to 2 TQ and
``GATE_LEAD`` to 10 TQ, the smallest value that passes the MARGIN check with
``KD_TL_OUT_LAT_TQ`` = 8, and the GATE sink stalls for at most 4 clocks. The
pipeline delay is bounded by the 96-clock latency target, 18 TQ, so e is at
most 28 - r TQ.

=====  =====  ===  ==  =====  ======  ===========  =============
s      Gmax   r    g   RTT    rho_th  delta bound  delta, e = 13 - r
=====  =====  ===  ==  =====  ======  ===========  =============
1      7813   32   63  6250   0.3379  -0.0002      -0.0009
2      3906   16   31  3125   0.3390  0.0011       -0.0003
4      1953   8    16  1563   0.3368  0.0037       0.0009
5      1563   6    13  1250   0.3377  0.0051       0.0016
8      977    4    8   781    0.3365  0.0089       0.0034
=====  =====  ===  ==  =====  ======  ===========  =============

We use s = 4, the largest scale whose bound passes. The target is
rho_th = 1187 / 3524 = 0.3368, within 0.02, and ``CYCLE_BUDGET`` is
16 x 1953 = 31248 TQ. The test also measures e as the mean cycle length of
the points below the knee less Gmax + r + RTT, and fails if the delta it
gives exceeds 0.004. The last column uses the measured pipeline delay of
3 TQ.

The sweep runs rho = 0.60, 0.51, 0.42, 0.30, 0.22, 0.14 and 0.06, highest
first, so that each source enters a point in steady state. Each point
measures four cycles of link 0 after two cycles of warm-up (five at the first
point, which starts from idle links). A point is plotted at its carried load,
the data time granted to links 1 to 15 over the elapsed time, which equals
the offered load in steady state but is free of the frame-size noise of a
short window. The knee is located as follows:

* for every split of the points, sorted by carried load, with at least three
  points on each side, a least-squares line is fitted to each side,
* the split with the smallest total squared residual is kept,
* the knee is the carried load at which its two lines cross.

The test fails if the knee is more than 0.02 from the target, if the slope
below it is not within 0.15 of 1, or if the slope above it is not within 0.1
of N(r + g) / (Gmax + N(r + g)) = 0.164.

``knee_p2`` (built) runs the same sweep in weighted mode with
equal weights and B = N x Gmax, at s = 32 because a cycle is N times longer
(Gmax 244, B 3904, r 1, g 2, RTT 195 TQ). Equation (22) gives
rho_th = 148 / 3952 = 0.037, and equation (23) gives
B (1 + rho) / (B + r + RTT) below it and B / (B + N(r + g)) = 98.79 % above
it. The test prints the measured curve beside equation (23) and the knee from
the same two-line fit with at least two points a side, and fails if any point
more than 0.02 above rho_th is more than 0.5 points from 98.79 %. Above the
knee SEI sets every start, so the fixed delays cannot reach that branch. The
points are rho = 0.48, 0.24, 0.12, 0.06, 0.03, 0.015 and 0.

Single runs with seed 61 gave the curves below (utilization in percent, and
the paper's value at the carried load). ``util_p2`` measured 95.78 % granted
and 93.26 % used against 95.78 %.

=======  =======  ========  ==========  =======  =======  ========  ==========
limited                                 P2
--------------------------------------  --------------------------------------
offered  carried  measured  paper (19)  offered  carried  measured  paper (23)
=======  =======  ========  ==========  =======  =======  ========  ==========
0.06     0.053    60.65     60.73       0        0        94.74     95.22
0.14     0.142    69.52     69.60       0.015    0.002    94.93     95.44
0.22     0.226    77.96     78.04       0.03     0.023    96.66     97.45
0.30     0.298    85.09     85.17       0.06     0.056    98.77     98.79
0.42     0.441    90.82     90.82       0.12     0.124    98.78     98.79
0.51     0.536    92.37     92.37       0.24     0.227    98.75     98.79
0.60     0.570    92.93     92.93       0.48     0.589    98.57     98.79
=======  =======  ========  ==========  =======  =======  ========  ==========

The limited knee lies at 0.3378 against 0.3368, with branch slopes of 1.000
and 0.164 and a measured e of 5 TQ. The P2 knee lies at 0.050 against 0.037,
from only two points below it. Below the knee the P2 curve runs about 0.5
points under equation (23), because in weighted mode the level search
lengthens the pipeline and the backlogged link's cycle by about 19 TQ at
s = 32, which alone moves the threshold to 0.042. The level is also computed
from the other links' last demands, one cycle old. At the lowest loads a
window of four cycles holds very few frames, so the carried load can differ
much from the offered one. The highest point of each sweep is carried at less
or more than it is offered, because its sources are still filling or the
previous point's queues are still draining. The two sweeps took 153 s and
127 s of processor time on a loaded machine, and ``util_p2`` 64 s.

Latency
~~~~~~~

``latency`` (built) runs 256 active links in limited mode with one
REPORT every 32 clocks and ``m_gate_tready`` high. It reports the largest
time from a REPORT's ``s_rpt`` transfer to the ``m_gate`` transfer of the
GATE it produced and fails above 96 clocks.

The REPORT rate is set by the window length, because each REPORT ends its
window. With ``GMAX`` 3 TQ, every link backlogged, r = 2, g = 1 and laser and
sync at 0, each link takes 3 + 2 + 1 = 6 TQ of the timeline, which is
exactly 32 clocks at three ticks every 16 clocks. Link l sits on ONU
l mod 128, so consecutive grants never share an ONU and no window is
bundled. A cycle is 256 x 6 = 1536 TQ, and RTTs from 100 to 1000 TQ keep
RTT + ``GATE_LEAD`` + 18 TQ below it, so SEI sets every start and the
lookahead limit never holds a grant. No time scaling enters, since the
figure is in clocks.

``latency_modes_<mode>`` runs the same measurement in each mode with
non-zero grants. Two links share each ONU, so a follower's REPORT comes
``r`` = 2 TQ (11 clocks) after its leader's, and three REPORTs within 16
clocks (3 TQ) cannot occur. A pair costs laser-on 1, ``r`` twice and ``g``
1, that is 6 TQ, and the grants add 3 TQ a link on average: ``B`` is 768 =
256 x 3 in the weighted and tiered runs, whose sources offer more than
that. In the limited run ``GMAX`` is 6 (with ``B`` 256 x 6 to pass
LIMITED_SUM) and each source offers about 3 TQ a cycle. Each frame is under 1 TQ
(``QUANTA_SCALE`` 40), so demands follow the on-off sources. The test
checks from the receive times that the REPORTs came one every 30 to 40
clocks and never three within 3 TQ, and fails otherwise, because the bound
holds only at that rate.

``commit_hold`` measures the latency of the request held at the commit
point for commits that change 1, 16 and 256 links and one that changes
``MODE``, and prints the four figures for the README.

Fairness
~~~~~~~~

``fair_weighted`` and ``fair_tiered`` scale time by 32: ``B`` is
125000 / 32 = 3906 TQ and RTTs are drawn up to 12500 / 32 = 390 TQ. The
overheads (laser 2 and 2, sync 2, ``r`` 4, ``g`` 8) do not enter the
shares, and neither do the pipeline delay, ``GATE_LEAD`` or ``MAC_MARGIN``,
because each share is computed from the table a request sees and not from
time. Link 0 has weight 1 and links 1 to 7 (1 to 4 in the weighted run)
weight 255, all backlogged, which puts the level near 2 TQ as in DR-9. The
other links have random weights (1 to 64 in the weighted run) and on-off
sources of random load, so some are held by the level and some by their own
demand. In tiered mode links 1 to 31 get random F, A
and P and ``MIN_GRANT`` is 4. A cycle is about 4500 TQ (24000 clocks).

The measurement covers the 64 polling cycles after three cycles of
warm-up. A link's share is the sum of its grants in those cycles. Its
allocation is the sum, over the same requests, of ``base + min(D, w * L)``
with ``L`` the exact real level of the table the request saw, capped by the
ledger as the specification caps the grant. Bursty demands shift the level
within a cycle, so the ledger does bind now and then in these runs. The test
fails a link whose share differs from its allocation by more than 1 % of
the allocation, or by more than 1 TQ where 1 % is smaller, because grants
are whole quanta and the carry can hold a sum to within 1 TQ and no closer.
The 16-bit fraction of the level adds at most 255 x 64 / 2^16 = 0.25 TQ.
The weighted run also fails if the weight-1 link's allocation is under
100 TQ, or if rounding each share down without the carry would still pass
for it, so a missing carry cannot go unseen.

Coverage
--------

``make coverage`` builds the top-level testbench and the unit benches a
second time with ``--coverage-line --coverage-user``, in
``build/coverage``, and runs every line of ``dv/tests.list`` and every unit
bench through ``scripts/run_tests``, as ``make test`` does. The runs share
one working folder, so each must write its own data file. The runner
therefore starts them through ``scripts/coverage_exec``, which names the file
after the bench, test and seed. ``verilator_coverage`` merges the files, and
the merged data, an lcov file and the annotated sources are kept in
``build/coverage/report``. ``scripts/coverage_report`` then prints the
figures of every file of ``rtl/`` and lists what fails. The runner takes
``NPROC`` jobs (``nproc`` honours ``OMP_NUM_THREADS``, which the target sets).
Stopping the target does not stop the tests already running, because
``timeout`` gives each its own process group, so they must be ended by
their ids.

We count two figures for each RTL file:

* lines, the source lines spanned by Verilator's line points (statement
  blocks, case items and ``else if`` arms). A line is covered when a point
  on it counted at least once.
* branches, every arm of an ``if`` (an ``if`` without ``else`` has an empty
  ``else`` arm), every arm of a ``?:`` and every case item.

Expression and toggle coverage are not collected. The points of every
instance of a module are added together, and the unit benches add to the top
level. The target fails when a file is below 90 % on either figure, a cover
property of a checker was never hit, a run fails, a run that passed left no
data, or a waiver no longer matches its line. A known failure (``xfail``)
does not fail it, and its data counts when the run wrote any.

Exclusions
~~~~~~~~~~

Code that cannot be reached in the shipped configuration is waived in
``dv/coverage_waivers.txt``. Each line names the file and line, the point
kind (``block``, ``if``, ``else``, ``case``, ``elsif``, ``cond_then``,
``cond_else``) or the label of a cover property, the source text of that
line, and the reason::

   rtl/kd_x.v:120 else | end else begin | reason

The report checks that the text is still on that line, so a waiver never
slides onto other code when a file changes, and it fails a waiver whose
point was hit. Code that a test could reach is never waived. It is a
coverage hole and goes to the test owners with the stimulus that would reach
it. The waivers so far:

=====================  =====================  ===============================================
file                   points                 reason
=====================  =====================  ===============================================
``kd_fair_recip.v``    17 ``default`` arms    every value of the 4-bit case selector is listed
``kd_fair_div.v``      ``default`` of state   reset and every state lead to IDLE, RUN or DONE
``kd_disc.v``          ``default`` of drg     all four codes of the 2-bit state are named
=====================  =====================  ===============================================

Cover points
~~~~~~~~~~~~

Every ``cover property`` of ``dv/checkers`` must be hit. The test plan asks
for the points below.

.. list-table::
   :header-rows: 1

   * - test plan
     - cover property
   * - start set by SEI, by ``t + RTT`` and by the bundle tail
     - kd_tl_chk ``c_start_sei``, ``c_start_reach``, ``c_start_tail``
   * - a follower placed
     - kd_tl_chk ``c_follower_placed``
   * - a follower refused because the tail is another ONU's (or no GATE),
       because the tail end is out of reach, or because the leader is
       neither presented nor far enough from its deadline
     - kd_tl_chk ``c_refused_other_onu``, ``c_refused_unreachable``,
       ``c_refused_leader_late``
   * - a follower taking the leader's deadline and its own
     - kd_tl_chk ``c_follower_lead_deadline``, ``c_follower_own_deadline``
   * - the lookahead hold
     - kd_tl_chk ``c_lookahead_hold``
   * - a window that spans the wrap of ``now``
     - kd_tl_chk ``c_window_wraps``
   * - cancellation at the deadline
     - kd_gq_chk ``c_cancel_at_deadline``
   * - reclaim of the last window, and a cancel of a window that is no
       longer the last
     - kd_tl_chk ``c_reclaim``, ``c_cancel_not_last``
   * - each drop counter
     - kd_reg_chk ``c_drop_malf``, ``c_drop_disable``, ``c_drop_state``,
       ``c_drop_token``, ``c_drop_window``, ``c_drop_llid``,
       ``c_drop_stale``, ``c_drop_drift``, ``c_burst_drop``
   * - each re-poll reason accepted and dropped as stale
     - kd_rpt_chk ``c_retire_granted``, ``c_retire_stale``,
       ``c_cancel_granted``, ``c_cancel_stale``, ``c_start_granted``
       (a START is never stale, its drops are ``c_start_dropped``)
   * - a REPORT and a re-poll for one link meeting at the intake
     - kd_rpt_chk ``c_report_meets_repoll``
   * - every link state transition of the specification's table
     - kd_ctx_chk ``c_free_to_ranging``, ``c_ranging_to_draining``,
       ``c_active_to_draining``, ``c_quarantined_to_draining``,
       ``c_ranging_to_active``, ``c_ranging_to_free``,
       ``c_active_to_quarantined``, ``c_quarantined_to_ranging``,
       ``c_draining_to_free``
   * - commits with 0, 1, 16 and 256 changed entries (link entries written
       since the last commit)
     - kd_reg_chk ``c_commit_none``, ``c_commit_one``,
       ``c_commit_sixteen``, ``c_commit_all``
   * - a mode change
     - kd_reg_chk ``c_mode_change``
   * - every commit error cause of the polling build (1 to 10)
     - kd_cfg_chk ``c_fail_base_sum``, ``c_fail_fa_peak``, ``c_fail_gmax``,
       ``c_fail_weight``, ``c_fail_margin``, ``c_fail_lookahead``,
       ``c_fail_limited_sum``, ``c_fail_rebind``, ``c_fail_rtt_range``,
       ``c_fail_mode``
   * - the ledger binding
     - kd_alloc_chk ``c_ledger_binds``
   * - a credit from a cancelled GATE
     - kd_alloc_chk ``c_gate_credit``
   * - a new cycle opened by a re-poll
     - kd_alloc_chk ``c_repoll_opens_cycle``
   * - the event and registration FIFOs full
     - kd_reg_chk ``c_event_fifo_full``, ``c_regf_full``
   * - an ``m_gate`` stall of ``KD_GATE_STALL_MAX`` clocks
     - kd_gq_chk ``c_gate_stall_max``

Causes 11 and 12 belong to the framed build and get their points with it.

Coverage results
~~~~~~~~~~~~~~~~

The full target has not run to its end. On ``next`` alone every top-level
test that checks the counters at its end fails on the read of counter 32
(``0x280`` answers SLVERR), and a failing run leaves through ``$fatal``
before Verilator writes its data, so that base gives figures for the unit
benches only. We therefore measured with the ``stat`` branch merged into the
worktree for the build and not committed. Its kd_reg decodes the new
counters. The coverage binaries of that tree ran 36 lines of
``dv/tests.list`` and the six unit benches, two at a time. Not run were
``model_check``, ``link_add`` seed 7, ``steady_16``, ``steady_256``,
``latency``, the utilization, knee and latency-mode tests,
``fair_tiered``, ``reconfig_weighted``, ``commit_hold`` and
``ledger_binds_tiered``, and ``fair_weighted`` was stopped unfinished.
``discovery``, ``disc_window`` and ``commit_in_disc`` failed on the
``BURST_OK`` count (counter 24) in that tree and wrote no data, and the kd_gq
bench fails because its model leaves the new ``KD_PR_GRANT`` field of
``pr_data`` at zero.

===============  ================  ================  ======
file             lines             branches          waived
===============  ================  ================  ======
kd_alloc.v       57/57 100 %       68/70 97.1 %      0
kd_bmon.v        61/61 100 %       75/77 97.4 %      0
kd_cfg.v         44/44 100 %       41/45 91.1 %      0
kd_cfg_check.v   65/67 97.0 %      63/64 98.4 %      0
kd_ctx.v         94/95 98.9 %      74/75 98.7 %      0
kd_disc.v        92/100 92.0 %     127/143 88.8 %    1
kd_fair_recip.v  290/290 100 %     272/272 100 %     17
kd_gq.v          24/25 96.0 %      28/28 100 %       0
kd_rpt.v         90/92 97.8 %      89/89 100 %       0
kd_tl.v          117/119 98.3 %    88/90 97.8 %      0
all 30 files     1425/1441 98.9 %  1464/1497 97.8 %  19
===============  ================  ================  ======

The other 20 files are at 96 % or more on both figures. kd_disc is the only
file below 90 %. Its missed arms are the waits of the ranging sequence on
``aux_ready``, ``m_grant_ready`` and ``evt_ready``, and a link that leaves
RANGING while its sequence runs. They went to the test owners, and the
failed discovery tests may reach some of them. 59 of the 74 cover
properties were hit. The 15 that were not are ``c_two_ends``,
``c_fail_rebind``, ``c_ranging_to_draining``, ``c_quarantined_to_draining``,
``c_drec_stalled_by_reset``, ``c_disc_sent``, ``c_disc_waits``,
``c_drop_window`` and ``c_window_deferred`` of kd_disc_rec,
``c_drop_token``, ``c_drop_llid``, ``c_drop_stale``, ``c_retire_stale``,
``c_cancel_stale`` and ``c_report_meets_repoll``.

With the setup code at ``-O1`` the kd_tb coverage build was stopped
unfinished after 33 minutes. Unoptimized, it took 14 and 9 minutes with
``NPROC=2`` on this machine under a load of about 22, and the unit benches
one to two minutes each. With coverage a top-level test ran from 2 s
(``regmap``) to 393 s (``discovery``), and the 36 took 28 minutes of wall
time at two jobs. The whole list, with the
long measurement tests, will not fit in half an hour on two cores.

``make NPROC=2 coverage`` itself was run on ``next`` with ``dv/tests.list``
cut to three lines for the check. It built from the compiler cache, ran the
three tests and five unit benches two at a time, merged and reported in 21 s,
and failed as it must on the two counter-read failures, the kd_gq bench and
the files below 90 %.

Formal proofs
-------------

SymbiYosys proves the properties that simulation misses most easily on the
two units that order and own windows: kd_tl with 4 links on 2 ONUs, and kd_gq
with ``DEPTH = 4``. ``make formal`` runs every ``formal/*.sby`` file from the
``formal`` folder and fails when a task fails, ends undecided, times out
(600 s per task) or cannot run because ``sby``, Yosys or a solver is missing.
Yosys reads the RTL with its built-in ``read_slang``. The target is not part of
``make ci``.

Each harness (``formal/kd_tl_fv.sv``, ``formal/kd_gq_fv.sv``) states its
properties as immediate assertions, because that is what the Yosys flow
takes. The same properties are kept as concurrent SVA in the bound checkers
``dv/checkers/kd_tl_chk.sv`` and ``dv/checkers/kd_gq_chk.sv``, which Verilator
runs in the unit benches and at the top level.

GATE queue
~~~~~~~~~~

The harness watches two records, A and then B, which the source marks with
serials 1 and 2 while every other record carries serial 0. Because the source
may pick any record as A and any later one as B, a property shown for the
pair holds for every pair. The properties are:

* a record leaves once, by a cancel or by entering the output register, and
  only after it was taken, and a record sent on ``m_gate`` was presented
  first,
* nothing is lost: a record taken and not dropped by a flush stays in the
  queue, exactly once and not stale, until its cancel or presentation is seen,
* a presented record is held on ``m_gate`` until it is taken,
* when A and B both wait, the one that leaves first has the earlier deadline
  (wrap-safe), and with equal deadlines it is the one taken first, unless
  both were kept over a flush,
* ``pr`` reports exactly the presented GATE records, and an
  ``irq_deadline`` comes with a cancel.

The proof is by k-induction with depth 6, so it is unbounded. Induction needs
the reachable states described, so the harness also asserts queue invariants:
the valid bits are packed and match the count, entries are sorted by deadline
and span less than 2^29 TQ, a stale entry is never a message, each entry's own
deadline equals its queue deadline, and a live entry with serial 1 or 2
matches the watched record's deadline and kind. The cover task reaches a full
queue holding A and B, each order case and a pair kept over a flush within 16
steps.

The assumptions, and what they leave out:

* ``now`` starts at zero after reset and ticks at most every other clock,
* records have a type from GATE to DEREGISTER, and LINK, ONU, LLID, CYCLE,
  GRANT, START, LENGTH and BUNDLE are zero. Followers and their own deadlines
  are therefore not covered, and only ONU 0 can be blocked,
* a deadline lies within 64 TQ of ``now`` and within 2^29 TQ of every queued
  record. This leaves out a record that waits longer than 2^29 TQ, which the
  ``m_gate`` stall limit and the lookahead range exclude,
* an offered record is held until it is taken.

Timeline
~~~~~~~~

The harness keeps the last two announced windows, rolls the last one back
when a cancel names it while the timeline is idle, and forgets both at a time
load. The properties are:

* a window never overlaps the one before it: a leader starts at or after the
  previous end plus its laser-off and guard, a follower at or after the
  previous end, and the overlap guard never fires,
* SEI never moves back except by a reclaim or a time load, checked on the
  register from clock to clock, and a placement never sets it earlier,
* a reclaim notice comes exactly when the last window is cancelled while the
  timeline is idle, and names that window,
* one request is handled at a time, a window request announces exactly one
  window before its GATE record is queued, and a message announces none,
* the queued length equals ``E - S`` of the announced window.

The harness also asserts timeline invariants that tie its history to SEI, the
tail and the saved state. The proof is bounded at 16 steps (``abc bmc3``). A
request takes 7 clocks from the clock it is taken to the clock its window is
announced, so 16 steps hold two complete placements after reset, and with
them every case that needs two windows: two leaders, a leader and its
follower, a reclaim of the first window with the next request taken in the
same clock, and a window placed again after a time load. The cover task
reaches each of these by step 14. A third window needs 22 steps, so the
overlap check against a window restored by a reclaim is left to simulation.

We tried k-induction on kd_tl as well, and it did not close. Besides
invariants on every pipeline register, it needs a bound on how far SEI lags
``now``. SEI is aged only in idle clocks without a reclaim, so a run of
reclaims, each with the next request taken in the same clock, can keep SEI
behind ``now`` without limit, and no invariant over a window of time holds.

The assumptions, and what they leave out:

* ``GATE_LEAD`` below 32, ``MAC_MARGIN`` plus ``KD_TL_OUT_LAT_TQ`` at most
  ``GATE_LEAD``, and ``LOOKAHEAD`` below 64, all held for the run,
* ``now`` ticks at most every other clock, and a time load may come in any
  clock with any time,
* requests are legal, on links 0 to 3 with link i on ONU i/2, grants and
  round trips below 16, serials below 4 and each ONU's overheads below 4 and
  held for the run. A change of an ONU's laser-off or guard between two
  windows of a bundle is therefore not covered,
* grants arrive only on ``s_grant`` as GATE requests, and ranging, discovery
  and messages only on ``s_disc``, each held until taken,
* cancels and presentations name links and serials below 4.

Checkers
~~~~~~~~

The checkers carry the same properties for every record and window of a
simulation. The GATE queue checker keeps a ledger of the waiting records by
arrival, so it checks every pair rather than a watched one. It matches a
leaving record by type, link and serial, and where two waiting records share
these it takes the one the queue would send first. The timeline checker
states SEI order on the placement update only, because the kd_tl bench forces
SEI back to provoke the overlap guard, and it leaves the guard itself to that
bench. It also lets a follower set SEI earlier, though never before the tail
end, because the rule ``SEI = E + laser_off + guard`` allows that when the
ONU's laser-off or guard shrank since its tail was placed.

==================  ==========================================  ========================
property            harness assertion                           checker
==================  ==========================================  ========================
no overlap          ``kd_tl_fv``, ``pw_fire && prev_valid``     ``a_no_overlap``
SEI order           ``sei_step``, ``sei_place_step``            ``a_sei_place_forward``
reclaim exact       ``rc_valid == rollback_past``               ``a_reclaim_exact``
one window          ``pw_valid``, ``gq_fire``                   ``a_one_window``,
                                                                ``a_gq_after_pw``,
                                                                ``a_one_request``
taken once          ``a_leaves``, ``a_fire``                    ``a_leaves_once``,
                                                                ``a_presented_once``
nothing lost        ``a_count``                                 ``a_nothing_lost``
presented held      ``past_stall``                              ``a_gate_hold``
deadline order      ``b_less_a``                                ``a_leave_earliest``,
                                                                ``a_sorted``
==================  ==========================================  ========================

Results
~~~~~~~

================  ========================  =====  ================  ==========
task              engine                    depth  result            wall time
================  ========================  =====  ================  ==========
``kd_gq prove``   smtbmc yices, induction   6      proved            42 s
``kd_gq cover``   smtbmc yices              16     5 of 5 reached    7 s
``kd_tl bmc``     abc bmc3                  16     passed            132 s
``kd_tl cover``   smtbmc yices              16     5 of 5 reached    18 s
================  ========================  =====  ================  ==========

The times are from one ``make formal`` run (2 min 56 s in all) on a shared
machine, on kd_tl with the framed additions and ``FRAMED = 0``. Each proof was also run once on a faulty copy of its unit, and both
failed as they should:

* kd_gq inserting a new record ahead of equal deadlines failed the prove task
  at step 5,
* kd_tl starting a leader at ``t + RTT_i`` without looking at SEI failed the
  no-overlap assertion at step 14.

Protocol models
---------------

Two Murphi models run under ``make model`` (rumur, C compiled with
``-O2 -mcx16``), outside CI. Each must finish within five minutes, and a
model that does not is cut down, with what it leaves out written here.

* ``model/kd_reg_handshake.m`` covers registration and deregistration for
  one link and two ONUs, with discovery collisions, message loss, random
  backoff, retries, software add and remove, and a NACK from the ONU. A
  message that a state does not expect is an error. It checks that no LLID is
  held by two ONUs, that an ACTIVE link's ONU is registered with its LLID once
  messages settle, and that there is no deadlock.
* ``model/kd_token.m`` follows the grant token through the intake, cycle by
  cycle, for two links: the checks, busy and awaiting, serials, pending
  entries replaced by newer ones, the same-link stall, the commit hold and
  epoch, DRAINING close and time load. It checks that a link never holds more
  than one outstanding grant, that an active link is always granted again,
  that DRAINING reaches FREE, and that there is no deadlock.

Both models pass under ``make model``. The sizes are the smallest at which
requests collide.

==========================  =========  ========  ==========================
model                       states     run time  result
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
  clock, folds allocation and the timeline into one stage, holds two records
  in the GATE queue and one sent window per link. Quarantine, drift,
  blocking, disabled periods, the ledger and cycle numbers beyond the served
  bits are not in it. That a drain ends and that a token is never lost are
  checked as safety invariants, because their liveness proofs took about
  three minutes more.

What they found, each now a rule of the specification. Each comes back as a
counterexample when one named constant at the top of its model is flipped.

* Ranging that gives up after its REGISTER_ACKs were lost left the ONU
  holding the LLID, so a re-add to another ONU gave one LLID to two ONUs.
  Ranging now sends a DEREGISTER before the link becomes FREE.
* A DEREGISTER must leave before the link's next REGISTER, so a waiting
  DEREGISTER is served before a new ranging attempt.
* A lost DEREGISTER leaves the ONU holding the LLID until its MPCP timeout,
  so software must not reuse the LLID for another ONU within that time.
* Without the same-link stall, a REPORT and a RETIRE of one window pass the
  intake in one clock and both are granted.
* A START set for every link (ONU unblock, ``CTRL.ENABLE``) replaced a
  pending CANCEL, was then dropped because the link was awaiting, and the
  link was never granted again. START now has its own pending bit.
* A stale RETIRE of an older window replaced a pending CANCEL of the newer
  one. A RETIRE or CANCEL is now stored only while the link awaits the window
  it names.

The START case is the top-level test ``start_over_cancel``: a CANCEL is
pending when software sets ``CTRL.ENABLE`` or writes ``ONU_UNBLOCK``, and the
link must be granted again exactly once. The cases with ``ONU_UNBLOCK``
written while enabled race a window of a few clocks that the ports do not
show, so only the two cases written while disabled are certain to hit it. The
RETIRE cases need the burst monitor and are planned with it. The fixes were
checked in throwaway benches and by checker assertions in ``kd_rpt_chk``
(``a_stale_cancel_ignored``, ``a_cancel_over_retire``,
``a_window_cleared_by_take``) and ``kd_disc_chk``
(``a_deregister_before_free``).

Mutants
-------

``scripts/mutant_draw`` draws 30 lines once with ``shuf`` from a fixed random
source across the units, half in control logic and half in the datapath, and
picks each fault from a fixed list of operators. The rows go into
``dv/mutants.tsv`` as old text, new text and the test that must catch the
fault, and the table is committed before any run. A row leaves only if it
does not build or its line is gone, and later draws only add rows.

``make mutants`` applies each selected row to a copy of ``rtl/`` and runs its
test. A failing test kills the mutant, while a build error or a time-out is
reported as such and is not a kill. A survivor gets a new test or is shown
equivalent with eqy or mcy, and at most two rows may be waived, each with a
reason. A unit's rows join CI in the landing where its own tests first pass.

What has run
------------

The last full ``make test`` on the integrated design, with both builds, ran
every line of ``dv/tests.list`` and the eight unit benches: 73 passed, none
failed, and ``ledger_binds_tiered`` failed as its known issue. The runs took
5,850 CPU seconds in all. ``bash .ci/run`` on a clean clone with an empty
HOME then passed on the landed design: lint, elab and formal passed, test
gave the same 73 passed and none failed, and ``make mutants`` killed 29 of
its 30 rows and waived m029. It took 38 minutes on this 8-core machine. The figures below
are from that run. Every grant of the
allocation tests matched the model exactly, none was checked loosely and no
alternative table order was needed.

===========================  ========================  ================================================
test                         target                    measured
===========================  ========================  ================================================
``latency``                  96 clocks at most         25 clocks at most over 6667 GATEs
``latency_modes_limited``    96 clocks at most         25 clocks at most
``latency_modes_weighted``   96 clocks at most         70 at most, 64 mean, REPORT every 33.4 clocks
``latency_modes_tiered``     96 clocks at most         70 at most, 64 mean, REPORT every 32.1 clocks
``util_limited``             58.60% +- 0.5             58.60% granted, 56.90% used
``util_p2``                  95.78% +- 0.5             95.78% granted, 93.26% used
``knee_limited``             0.3368 +- 0.02            0.3378, fixed delay shift 0.0009
``knee_p2``                  within 0.5 points         98.57% to 98.78% above the knee, knee 0.0495
``fair_weighted``            1 % or 1 TQ               worst 0.07 %, weight-1 link 145 TQ of 145.1
``fair_tiered``              1 % or 1 TQ               worst 0.24 %, weight-1 link 303 TQ of 303.7
``reconfig_weighted``        two polling cycles        10 commits, each within one cycle, 591 grants
``reconfig_tiered``          two polling cycles        10 commits, each within two cycles, 595 grants
``fair_rederive``            grants of own epoch       25 old-epoch requests in flight at 8 commits
``commit_hold``              none, printed             74, 124, 924 clocks for 1, 16, 256 links, 925 for MODE
``commit_traffic``           two polling cycles        every commit within one cycle
``drop_report``              timeout and a cycle       granted again 1006 to 1007 TQ after the window
``ledger_binds``             see the test              cut at most 8 TQ, 74 binds with a reserve
===========================  ========================  ================================================

Without the carry the weight-1 link would have had 256 TQ in ``fair_tiered``
and 128 TQ in ``fair_weighted``. ``ledger_binds_tiered`` runs the phases of
``ledger_binds`` and then a tiered phase, where the ledger bound only at the
ends of cycles with no assured part in the reserve. It stays a known issue
until its stimulus is reworked.

The kd_fair bench gave these figures on seeds 1 to 10:

.. list-table::
   :header-rows: 1

   * - figure
     - target
     - measured
   * - latency, ``s_op`` handshake to ``m_lv_valid``
     - 40 clocks at most
     - 36 clocks at most, over about 750 results a seed
   * - next operation after a SEARCH operation
     - 24 clocks at most
     - 16 to 18 clocks
   * - next operation after one without SEARCH
     - 8 clocks at most
     - 4 clocks at most

The four new mutant rows of kd_fair and kd_bmon were all killed by their unit
benches before they joined CI. The kd_alloc rows drawn earlier pointed at
lines that the weighted modes removed, so they left the table and two new
kd_alloc rows were drawn. One of them only swaps which of two equal values is
loaded and is waived as equivalent. The unserved-count row is back in force
with ``ledger_binds``, now that the ledger binds in weighted mode. The row of
the per-link copy of an ONU's blocked bit was put back with ``rogue_block``
and survived it, because that line only feeds a link entry written while its
ONU is already blocked, which no test did then. ``block_new_link`` now
writes such an entry. It kills the mutant (the kd_ctx checker stops the run
on the stale copy), so the row is active again with that test, at its moved
line.

``make model`` passed both Murphi models (47,944 and 1,655,262 states) in
an earlier landing and was not run again. Not run yet: the gate-level check
from X in Icarus, and any completed layout. Coverage has run in part, as
stated under Coverage results.

The statistics tests ran first as single runs of the binary on the polling
build with kd_stat merged, and then in the full run above.

=============================  ==========================  ==============================================
test                           target                      measured
=============================  ==========================  ==============================================
``stat_counters`` 201          exact per link              24 links, 281 windows matched (17 capped),
                                                           28 retired unmatched, 12 cycle openings
``stat_read_clear`` 202        sums exact                  179 snapshots under traffic, 16 of 16 writes
                                                           while BUSY answered ``SLVERR``
``util_limited`` interval      58.60% +- edge              23439 of 23439 logged, 58.60%, edge 0
``util_p2`` interval           95.78% +- edge              46896 of 46896 logged, 95.78%, edge 0
=============================  ==========================  ==============================================

In every run the cycle figures fell inside the model's ranges and
``CYCLE_COUNT`` matched exactly, but no cycle was opened by a re-poll, so
the re-poll range of 2 TQ before and 8 TQ after its cause is not yet tried.
To see that the per-link comparison can fail, we built the testbench once
with the model's cap of used at ``G`` removed: ``stat_counters`` then failed
with 29 mismatches.
