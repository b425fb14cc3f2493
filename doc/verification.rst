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
     - 16 links with bursty traffic in limited mode, RTTs of 144 to 200 us,
       with RTTs, ``GMAX``, ``CYCLE_BUDGET`` and the overheads divided by a
       time scale of 4. Every GATE is compared with the model and the ledger
       never binds after the first cycle.
     - grant timeline, limited mode, DR-13
     - built
   * - ``steady_256``
     - 256 links on 128 ONUs with two adjacent links per ONU, so bundles form
       every cycle. No miss or overlap may appear. The overheads are 1 and
       2 TQ and the guard 4 TQ, which still covers two ONUs drifting apart
       by two steps each, because every ranging window waits behind one
       polling cycle of the links already active.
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
       the weight of 16 links, ``MIN_GRANT``, and then only ``GMAX``. Then 16
       entries are written again with their active values, four links get
       ``F`` and ``A`` while ``MODE`` moves to weighted, and ``MODE`` moves to
       tiered with ``MIN_GRANT`` below those four ``F``. Each commit must send
       one table request per live link whose key it changes between the swap
       and the release (1, 16, 256, none, none, none and 4), counted by the
       test from the entries it wrote, within the hold given under Latency
       and throughput in the interface specification. The links are ranged
       with every REPORT lost on the fibre and ``MISS_TIMEOUT`` at 8000 TQ,
       so a link already active is polled again only when its window
       retires and each ranging window meets a nearly empty timeline instead
       of a whole polling cycle. The block is then disabled,
       ``MISS_TIMEOUT`` is committed back, every window retires, and the
       enable serves the pending RETIRE re-polls in link order. The few
       windows still in flight at the disable retire as misses. ``latency``
       brings its links up the same way, and the other tests of 256 links do
       not, for the reasons given under Run times.
     - level table, commit point, key-change rule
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
       with ``MIN_GRANT`` 4, where
       no grant may be cut below its base over two cycles; then the idle
       links turn bursty for three cycles, so demands shift within a cycle
       and the ledger must bind at least three times with the unserved
       reserve in force. ``ledger_binds_tiered`` adds the tiered phase
       described under Time loads, placement and commit hold.
     - ledger, DR-6
     - built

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
   * - ``drop_llid``
     - Three REPORTs inside link 2's window carry another link's LLID, the
       broadcast LLID and an LLID with a high bit set. Each counts
       ``DROP_LLID`` and leaves the token, so link 2's own REPORT behind them
       is granted with the next serial. Then 32 of link 3's REPORTs are lost,
       and a copy with a wrong LLID is sent near the clock in which the
       window retires, one clock later in each trial, so that it meets the
       RETIRE re-poll at the intake. Every copy counts ``DROP_LLID`` and every
       RETIRE is granted.
     - ``DROP_LLID``, a REPORT and a re-poll of one link at the intake
     - passed
   * - ``repoll_stale``
     - With ``CTRL.ENABLE`` at 0, link 2's GATE is cancelled behind a stall
       and link 3's window retires without its REPORT, so a CANCEL and a
       RETIRE wait. Nothing is counted while the intake is disabled, also
       after a time load has closed both tokens. Once ``CTRL.ENABLE`` is set,
       both re-polls are served ahead of the STARTs, fail the token rule and
       count ``DROP_STALE`` as the model does, and links 2 and 3 restart with
       the serials that follow their last windows.
     - stale RETIRE and CANCEL, ``DROP_STALE``
     - passed
   * - ``two_ends``
     - Link 0's REPORT is the held request of a commit that changes
       ``GMAX``. The REPORTs of six more links wait at the MAC meanwhile and
       follow it 20 clocks later, and four REPORTs with 20 TQ of drift
       follow those two clocks apart, 28, 33 or 38 clocks behind link 0's in
       three trials. Link 0 and the six are granted in the new epoch, and
       the four links are quarantined, get their zeroing table requests and
       come back through ranging with the new RTT before the next trial.
     - a grant and a table request of one epoch ending in one clock
     - passed
   * - ``cycle_repoll``
     - One link alone, with five of its REPORTs lost (two in a row), so
       that a RETIRE opens the next cycle. ``CYCLE_LAST``, ``CYCLE_MIN``,
       ``CYCLE_MAX`` and ``CYCLE_COUNT`` are read after each of 14 openings
       and held to the model's range for each, including the cycles from one
       RETIRE to the next.
     - cycle time of a cycle opened by a re-poll
     - passed
   * - ``restart_repolls``
     - 256 links on 128 ONUs in weighted mode are ranged with every REPORT
       lost, the block is disabled, every window retires, and the enable
       releases 256 RETIRE re-polls together while on-off sources start
       sending. The intake's own cycle numbers are read at its request port,
       and every active link must be granted within two of them. Before the
       rule that a REPORT opening a new cycle waits for the re-polls of
       unserved links, link 0 went from cycle 5 to cycle 8.
     - a restart with a pending re-poll on every link
     - passed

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

Discovery windows, ranging values and close windows
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests cover the open discovery-window table, the ranging values frozen
at the REGISTER record, and the burst monitor's judgement of windows closer
together than ``RX_TOLERANCE``. They are in ``kd_tests_discovery.svh`` and
keep the four invariants on.

The model keeps the table of open discovery windows as the specification
describes it. A window enters when its discovery GATE is seen on ``m_gate``,
with ``E + RX_TOLERANCE`` and ``E + RX_TOLERANCE + RTT_MAX`` taken from the
values active then, and leaves once ``now`` passes the second. Every
REGISTER_REQ is judged against all the windows still in the table at its
``s_rpt`` transfer. A window seen on ``m_gate`` was placed no later, and
every window still in the table then was in it at the placement, so the
scoreboard fails a test when a discovery window arrives while eight windows
are still open. The same argument bounds the expected-window list of the
burst monitor: a window presented while the model holds 512 windows that
retire at least 2 TQ later is an error. The model holds no cancelled window,
so both checks can only count fewer windows than the block holds.

For ranging, the model takes the values of an attempt when its REGISTER is
presented. A commit that lands between the REGISTER's placement and its
presentation is not visible, so while a commit is pending, or within 100 TQ
after software has seen one land, both value sets are kept. The ranging
window's length picks one of them, and a test whose commits leave two sets
with one length fails as unable to tell. The window's placement check, the
REGISTER_ACK judgement and the time-out all use the set picked.

We ran the tests of this section that changed, one run each with the seed
of ``dv/tests.list``, on the instrumented build of this branch with the
landed RTL, on the shared machine at a load of about 20. CPU times are from
these runs. The burst monitor tests were not run again.

==============================  ==========  ========  ============================================================
test                            result      CPU (s)   notes
==============================  ==========  ========  ============================================================
``disc_overlap_windows``        passed      128       4 windows, 1 collision, GATEs at most 54,000 TQ apart
``disc_overlap_windows_256``    passed      87        5 windows, 1 collision, bring-up in 136,527 clocks
``commit_in_ranging``           passed      103       plain build, 35 commits, 1 early REGISTER_ACK ignored
``disable_in_ranging``          passed      35        2 REBIND failures, 2 drains, link 4 ranged after 3 time-outs
``disc_place_at_load``          passed      57        24 loads, 14 windows sent just before one, 32 after
==============================  ==========  ========  ============================================================

``disc_overlap_windows`` used to wait for the end of the last discovery
window before it switched discovery off. Every period placed a new window
whose end lay further ahead than the next request, so the wait never ended
and the test ran into its watchdog. The spacing of up to five periods that
collisions cause is what the specification asks for. The test now switches
discovery off first, bounds each gap by five periods and 500 TQ, and sets
its watchdog after the bring-up from that bound. The three discovering ONUs
that share one RTT also share one random stream now, so they collide in the
first window with every seed. With 256 links the full-size period
would leave 736 TQ per period for grants, about a tenth of what one cycle of
256 links needs, and each of the 256 ranging windows waited behind the
polling of the links already up. The 256-link run therefore uses the scaled values of
its row below and loses its REPORTs during the bring-up.

None of the 14 pairs of a REGISTER_REQ and a REPORT in
``disc_overlap_windows`` reached ``c_window_deferred`` of kd_disc_rec, and
neither did the 16 trains of ``disc_drop_sweep``. To see why, we printed the
drop, the intake's strobe and the owed count from the checker in a scratch
run of ``disc_drop_sweep``. The intake strobed once every two clocks along a
train, and a REGISTER_REQ's drop came two clocks sooner after its ``s_rpt``
transfer than a REPORT's strobe after its own. A REGISTER_REQ sent right
behind a train was dropped in the clock of the last strobe, was owed in the
next clock and counted there, and one sent ahead of a train was dropped four
clocks before the first strobe. The point stays waived with these figures
as its argument, which leaves only a REPORT decided four clocks late after a
window re-read as a way to reach it. ``disc_drop_sweep`` passed with seed
312 on the plain build of this branch in 40 CPU s.

``commit_in_ranging`` no longer overlaps bursts at the receiver. Besides the
drift steps of 40 TQ, its timestamp fault of 100 TQ gave the near ONUs a
valid REGISTER_ACK with an RTT 100 TQ too long, and their next bursts came
early by that much. The fault now puts the measured RTT past every
``RTT_MAX`` the commits use.

The test used to send its early REGISTER_ACK while the full expected-window
list held the ranging window back. It never found that moment, and the case
could not have been judged from the ports anyway, because a window is placed
before it waits for room in the list, so an ACK in that wait meets a placed
window. The early ACK is now sent while ``CTRL.ENABLE`` is 0 after the
attempt has timed out. No retry can start then, so no ranging window is
placed, and the ACK must be ignored. The ranging ONU leaves that attempt
unanswered so that the time-out is certain.

The ``REPOLL`` count of 21 against 22 in the model came from a RETIRE at the
end of the run. The model served it in the clock in which the run ended,
just before the disabling write of the end of test, and the block's
``REPOLL`` never rose again. The block retires a window up to some tens of
clocks after the model, so its RETIRE most likely became pending after the
write and waited, as pending re-polls must while ``CTRL.ENABLE`` is 0. This
fits the block, not the model, but the link and window were not traced. The
run of the new stimulus did not meet it, and the race stays open for any
test whose last RETIRE falls next to the disabling write.

Commits that left ``RTT_MAX`` unchanged could give two value sets of one
ranging window length (the first commit of the list phase restarted the
``RTT_MAX`` steps, and the last commit changed only ``MISS_TIMEOUT``), which
the model cannot tell apart. Every commit of the test now steps ``RTT_MAX``.

No coverage run of this test was made on this branch. ``commit_at_register``
now drives both points. On the instrumented build, run with
``+verilator+error+limit+50`` so that it goes on past the assertion below,
it hit ``c_commit_before_range`` twice and ``c_onu_read_again`` six times
in 68 CPU s, and their waivers are removed. The assertion ``a_grant_hold`` of kd_disc
failed twice in that run, so the test is listed as xfail:

* at a NACK followed by the cycle-opening REPORT 10 clocks later, the
  commit landed in the clock after kd_tl took the REGISTER record, and the
  ranging request offered in that clock changed before kd_tl took it
  three clocks later,
* with the GATE queue held full, the commit landed while the REGISTER record
  waited 120 clocks for kd_tl, and the record changed in the landing clock.

The specification freezes the attempt's values in the clock in which kd_tl
takes the REGISTER record, so the ranging request must not change after it.
The ranging window lengths of the run fitted the value set the model chose,
but the model cannot tell the two sets apart within 100 TQ of a landing.

``disc_place_at_load`` moves a time load one clock at a time across the
moment a discovery window falls due. ``c_place_at_load`` of kd_disc_win was
not reached at any offset. Its table write follows a placed-window record
by one clock, kd_tl offers no record in a load clock, and the load reaches
kd_disc_win one clock late, so the point is waived as unreachable.

The burst monitor model follows the candidate rule of the specification. A
segment is judged against the cursor window, the window after it and every
later window up to ``KD_BMON_JUDGE`` from the cursor whose span holds ``bs``,
and its own windows among them are tried in list order, the first on-time
one first.

.. list-table::
   :header-rows: 1
   :widths: 16 54 18 12

   * - test
     - what it checks
     - covers
     - status
   * - ``disc_overlap_windows``, ``disc_overlap_windows_256``
     - 16 backlogged links, ``RTT_MAX`` 12,600 TQ and a ``DISC_PERIOD`` of
       13,500 TQ, shorter than the polling cycle, which the test reads back
       and requires, over four discovery windows. Eight discovering ONUs
       with RTTs from 200 TQ to 12,500 TQ answer every window. Three of them
       share one RTT and one random stream until their answers have
       collided, and are then moved apart, because every collision delays the next window by one to four
       periods. Every REGISTER_REQ that an ONU gets through must come out of
       the registration FIFO with its MAC, RTT and receive time, and at least
       one must be taken by a window older than the last one placed. Each
       discovery GATE must follow the one before within five periods and
       500 TQ, or within that time after the oldest open window leaves when
       the table is full. For each window, single REGISTER_REQs at ``S - 1``
       and ``S`` of the new window, at ``S - 1``, ``S``,
       ``E + RX_TOLERANCE`` and one TQ later of the window before (and of
       the last window), with a receive time before the timestamp, and
       inside a window that left the table at least 30 TQ earlier are sent
       with all other upstream records held, and ``REG_REQ``,
       ``DROP_WINDOW`` and ``DROP_MALF`` are compared after each. Every
       outcome must occur. Fourteen pairs of a REGISTER_REQ outside every
       window and a REPORT outside its link's window, on consecutive clocks
       or further apart, the REPORT first in ten of them, must each count
       two ``DROP_WINDOW``. Discovery is
       switched off before the test waits for the last REGISTER_REQs. The
       256-link run has 86 ONUs, divides every RTT and ``DISC_SPREAD`` by
       four, and uses a period of 3,500 TQ and ``GMAX`` 10, below its
       polling cycle of about 4,350 TQ. The period was 5,000 TQ until the
       cycle read back 4,346 TQ in the last full run, which we have not
       traced. Its links are brought up with their
       REPORTs lost and ``MISS_TIMEOUT`` at 4,000 TQ, so the ranging windows
       do not wait behind the polling of the links already active.
     - open discovery-window table
     - passed
   * - ``commit_in_ranging``
     - 16 active links and four ranged links with RTTs of 450 to 690 TQ.
       Commits every 200 to 4,000 clocks step ``RTT_MAX`` through 700, 740
       and 780 TQ and change ``RX_TOLERANCE``, ``MISS_TIMEOUT`` and the
       ranged ONUs' laser-off and guard, so that two consecutive value sets
       never give one ranging window length. The ranged links take turns
       through NACKs, time-outs, REGISTER_ACKs received after the window
       end, timestamps early enough to put the measured RTT past every
       ``RTT_MAX`` used, drift steps that rerange them, and ``CTRL.ENABLE``
       low during an attempt. A drift step is 20 TQ, past ``DRIFT_LIMIT``
       (16), one at a time, and the other ONUs have a guard of 24 TQ, so no
       stepped burst reaches its neighbour. Every attempt is judged on the
       values of its REGISTER. A second phase fills the expected-window
       list while commits go on with ``MISS_TIMEOUT`` and the ONU entries
       unchanged, starts with a late drift step of link 16 and takes only
       late ones. In the first phase ``CTRL.ENABLE`` is dropped during an
       unanswered attempt until it times out, and a REGISTER_ACK sent then,
       before a retry can place a window, must be ignored. Every commit steps
       ``RTT_MAX``. At least four commits must land during an attempt, and a
       failed ACK, a time-out, an early ACK and a disable must all occur, and
       no link may still be ranging at the end.
     - frozen ranging values, ranging waits
     - passed
   * - ``commit_at_register``
     - 40 silent links and one ranged link whose ONU leaves its ranging
       GATEs unanswered. For each trial the REPORTs are held while a commit
       validates that changes the ranged ONU's overheads, ``RX_TOLERANCE``,
       ``RTT_MIN`` and ``RTT_MAX``. A NACK then ends the attempt, and 6 to 14
       clocks after it, one clock apart from trial to trial, a REPORT that
       opens the next polling cycle lands the commit across the next
       attempt's ONU word read, REGISTER record and ranging request. In two
       more trials the GATE queue is kept full by back-to-back stalls of
       ``KD_GATE_STALL_MAX`` clocks with one ready clock between them, so
       the REGISTER record waits for the timeline when the commit lands.
       Every ranging window is judged against the value sets of its
       REGISTER, and the last attempt must range the link.
     - commit at the REGISTER record
     - xfail
   * - ``disc_drop_sweep``
     - Twelve silent links with RTTs of 2,000 to 2,400 TQ. A REGISTER_REQ
       outside every open discovery window and a train of six REPORTs outside
       their links' windows are sent 0 to 6 clocks apart in both orders, or
       on consecutive clocks, and each train must count seven
       ``DROP_WINDOW`` with ``REG_REQ`` equal to the model.
     - shared ``DROP_WINDOW`` strobe
     - passed
   * - ``disable_in_ranging``
     - Four active links. Two commits that give link 1 a new ONU and then a
       new LLID fail with cause REBIND, ``COMMIT_ERR`` counts both, the
       epoch stays and the link is still polled. Link 4, whose ONU ignores
       its ranging GATEs, and link 5 are enabled in one commit, so link 5
       waits in RANGING while link 4's attempts time out. A drift step of
       24 TQ quarantines link 2, which then waits in QUARANTINED. One commit
       disables links 2 and 5 while link 4 is still being ranged. Both must
       read FREE, with two ``DRAIN_DONE``, their DRAIN_DONE events and two
       DEREGISTER records, and neither may get a REGISTER. Link 4 is then
       answered and must become ACTIVE with a RANGED event.
     - REBIND, a RANGING or QUARANTINED link disabled
     - passed
   * - ``disc_place_at_load``
     - Four silent links and a ``DISC_PERIOD`` of 1,500 TQ. In each of 24
       sweeps a time load that keeps ``now`` is made one clock later than in
       the sweep before, starting 2 TQ before the next discovery window
       falls due. After each load, REGISTER_REQs at ``S`` and at
       ``E + RX_TOLERANCE`` of every discovery window sent from 300 clocks
       before the load on are judged against the model, whose table holds
       only windows sent after the load. Windows sent before and after a
       load must both occur, and every load must be followed by a window.
     - time load next to a discovery placement
     - passed
   * - ``bmon_close_windows``
     - Six links on six ONUs with one RTT, backlogged and silent in turn, so
       a cycle's windows lie 0 to 2 TQ apart and a silent link's window is
       1 TQ long. In each of eight rounds a silent link misses its window
       and the next link's burst is up to ``RX_TOLERANCE`` early or late.
       After each round ``BURST_OK``, ``BURST_MISS``, ``BURST_EARLY``,
       ``BURST_LATE``, ``ROGUE``, ``OVERLAP`` and ``MISS_QUAR`` equal the
       model, exactly one miss was counted, the present link's miss count is
       zero and no ONU is blocked. At least one round must need a window
       past the first two judged.
     - close windows
     - not run this round
   * - ``bmon_list_full``
     - 32 links with zero grants and ``MISS_TIMEOUT`` at 10,000 TQ, so the
       expected-window list fills. The test requires a window presented
       with the list nearly full, between 460 and 544 GATEs in one time-out
       while it is full, and a faster rate after ``MISS_TIMEOUT`` is
       lowered. No window may be lost or sent twice. A request held for a
       free entry keeps the start it was placed with, so with a
       ``MAC_MARGIN`` of 16 TQ some GATEs are cancelled at their deadline,
       and ``IRQ_STATUS.DEADLINE`` is allowed.
     - full expected-window list
     - passed
   * - ``miss_saturation``
     - ``MISS_LIMIT`` 255 and a link that misses 300 windows in a row. The
       link stays ACTIVE with no MISS_QUAR, and ``BURST_MISS`` counts 300.
       After a commit lowers the limit to 254, one more miss quarantines the
       link, and its MISS_QUAR event carries the saturated count 255. The
       link is then reranged.
     - miss count saturation
     - passed

Spacing bound
~~~~~~~~~~~~~

The timeline keeps the burst monitor's spacing rule itself (interface
specification, Grant timeline, Spacing bound). The model holds the ends of
the last eight windows and split parts it has checked since reset or a time
load, and takes ``B`` from the oldest of them with the ``RX_TOLERANCE`` of
the placement. A leader may then start at SEI, at ``B`` or at ``t + RTT``,
and a bundle candidate whose tail ends before ``B`` must be placed as a
leader. In the framed build a later part starts at the frame end or at
``B``, whichever is later, and moves on to the end of its frame when it
would carry no data quantum at ``B``. A continued part may therefore start
up to ``2 * RX_TOLERANCE + 1`` TQ after its frame start.

Two things the ports do not show make the bound uncertain, and the model
then checks only what must hold:

* The placement clock lies between the request's intake and the GATE, so
  around a commit that changes ``RX_TOLERANCE`` both values are kept, and a
  start between the two bounds is accepted.
* A cancelled window counts in the block's bound but never reaches the
  model. For the next eight placements the model's bound is only a lower
  limit, so a start after it that nothing else explains is accepted, and a
  follower is never required.

The scoreboard also checks every window and part in start order: it must
start later than the end of the one eight places before it plus
``2 * RX_TOLERANCE``, with the lowest value that can apply to its placement.
Only windows seen on ``m_gate`` or in a map are counted, so the check cannot
report a false violation next to a cancelled window.

.. list-table::
   :header-rows: 1
   :widths: 16 54 18 12

   * - test
     - what it checks
     - covers
     - status
   * - ``bmon_spacing``, ``frame:bmon_spacing``
     - Ten idle links on ONU 0 and two on ONU 1 at the reset
       ``RX_TOLERANCE`` of 8. Laser-on and sync are 2 TQ (sync 1 TQ on
       ONU 1), report 2 TQ, laser-off and guard 1 TQ, and the RTTs are 400
       and 409 TQ, so followers are 2 TQ long and the two ONUs' windows lie
       next to each other. Every segment is moved 6 to 8 TQ early or late at
       random, and in every other round one follower's segment is lost. After
       each round ``BURST_OK`` must equal the segments sent, ``BURST_MISS``
       the segments lost, and ``BURST_EARLY``, ``BURST_LATE``, ``ROGUE``,
       ``OVERLAP`` and ``MISS_QUAR`` the model. No ONU may be blocked and
       ``IRQ_STATUS.ROGUE`` must stay clear. The run is repeated with 16
       links on ONU 0, or with all 254 that ONU 1 leaves free when
       ``+SPACING_LINKS=254`` is given. The bound must end at least one
       bundle in each run. The framed build uses frames of 1,024 TQ and a
       ``MAP_LEAD`` of 900 TQ.
     - spacing bound, close windows
     - passed
   * - ``bmon_spacing_raise``
     - The first run of ``bmon_spacing``, then a commit raises
       ``RX_TOLERANCE`` to 12 under traffic. Each segment is moved up to
       the own tolerance ``T`` of its window, 8 for the windows placed before
       the commit and 12 for those placed after it, and both kinds must be
       sent while a window of the other value is listed. Right after the
       landing, one old window is lost whose segment would leave the cursor
       on it under 12, and the old window eight places later, which starts
       within 12 TQ of the lost window's end plus 8, is sent exactly 8 TQ
       early. Once the old windows have retired, ``BURST_OK`` must equal the
       segments sent and ``BURST_MISS`` the one lost, with no rogue alarm,
       no blocked ONU and the other burst counters equal to the model. The
       rounds are then run at 12, and a second commit lowers the value back
       to 8 with the same checks, the old windows' segments moved up to
       12 TQ.
     - own tolerance and spacing across commits
     - xfail

We ran these tests one at a time with the seeds of ``dv/tests.list`` on the
plain build (no coverage) of this branch, first on the RTL of main and then
with the timeline change merged, on the shared machine. CPU times are from
those runs.

On the RTL of main both tests failed at the first bundle of ten, during the
bring-up, where the ninth window after a leader was placed as a follower:

* ``bmon_spacing 309``: ``window link 0 serial 9 S 5813: follower on a tail
  that ends at 5813, before the spacing bound 5816``,
* ``frame:bmon_spacing 310``: ``window link 0 serial 9 S 21022: follower on a
  tail that ends at 21022, before the spacing bound 21025``.

With the timeline change merged:

==============================  ==========  ========  ============================================================
test                            result      CPU (s)   notes
==============================  ==========  ========  ============================================================
``bmon_spacing``                passed      33        287 and 431 segments moved, 2 lost in each run, bound ended 23 bundles in each
``bmon_spacing`` (254 links)    passed      279       seed 309, ``+SPACING_LINKS=254``, bound ended 530 bundles in the 254-link run
``frame:bmon_spacing``          passed      60        154 and 232 segments moved, 2 lost in each run, bound ended 12 bundles in each
``bmon_spacing_raise``          passed      37        bound ended 23 bundles at ``RX_TOLERANCE`` 8 and 48 at 12
``frame:bmon_spacing_raise``    passed      55        seed 311, not in ``dv/tests.list``
``link_add``                    passed      17, 19    seeds 1 and 7
``steady_16``                   passed      98
``bmon_close_windows``          passed      55
``bmon_list_full``              passed      38
``frame:steady_16``             passed      62
``frame:split_report``          passed      55
``frame:map_full``              passed      260
``frame:long_window``           passed      396
==============================  ==========  ========  ============================================================

The new ``bmon_spacing_raise`` follows the own tolerance ``T`` that the
specification now gives every listed window. We ran it with seed 311 on the
plain build of this branch and on a scratch build with the burst monitor and
timeline change of the own tolerance merged, both with the models of that
change. On this branch it failed right after the raise, at ``counter 24
reads 399, expected 400``: link 254 lost its window at 21533, and the segment
that link 2 sent 8 TQ early for its window eight places later was not judged
on time, as the cursor rule predicts when the lost window is judged with
the active value of 12. With the change merged it passed in 42 CPU s. Around the raise 21
segments were moved at 8 TQ and 15 at 12 TQ, 9 and 3 of them sent beside a
window of the other value, and around the lower 22 and 17 segments were
moved at 12 and 8 TQ, 10 and 3 of them beside a window of the other value.
``bmon_spacing`` and ``commit_in_ranging`` passed on both builds with the
models of our first version of this change, and were not run again with the
present ones.

Zero grants never split, so no run moved a later part to the bound. That
case is left to the kd_frame and kd_tl benches.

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
given a start at or before it (step 1, the no-data rule or a full map).

A move past a full map counts ``MAP_FULL`` only while the full frame is
open. Once that frame has closed, step 1 moves the window to ``F_C`` and
nothing is counted. The model therefore notes a possible move for every full
frame between the start the rule gave and the frame start the window took,
unless the request was taken after the header of the full frame was
presented, which makes it a step-1 move. The placement clock is known only
up to the header of the window's own map, which comes after the close of the
full frame, so at the end of a test ``MAP_FULL`` must lie between the model's
count and that count plus the possible moves. Ranging and discovery entries
go through the polling checks with ``S - RTT_MIN`` as their transmit start.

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
batch, since the ranging unit serves them one at a time in any case.

We looked for a shorter legal bring-up and found none. The ranging unit must
serve RANGING links one at a time (Registration and ranging in the interface
specification), and an attempt ends only with the REGISTER_ACK, which comes in
the frame of its ranging window, so links cannot be ranged in parallel. Nor
can one link be ranged and the others loaded, because software never writes
active state (Configuration and commit): a link entry holds no RTT and no
link state, and only a valid REGISTER_ACK makes a link ACTIVE. The bring-up
therefore stays at a little over one 1024 TQ frame a link. The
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
average. At the time scale of 2 that these tests now use (frames of 1024 TQ,
``MAP_LEAD`` 514 TQ) it was 6,242 and 6,382 clocks on average and 50,168 and
54,733 at most to the header, and the entry followed by 11 clocks on average
in both.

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
     - 16 links with bursty traffic in limited mode, every time divided by
       a scale of 2, so ``GMAX`` 3906 in frames of 1024 TQ and large windows
       split. At least one split and no late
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
       added one is granted. Two commits with ``GMAX`` halved must fail, one
       with ``MAP_LEAD`` 1 TQ below ``RTT_MAX + MAC_MARGIN + 16`` (cause 11)
       and one with ``FRAME_LEN`` 1023 (cause 12). Each must report its
       cause, count ``COMMIT_ERR``, set ``IRQ_STATUS.COMMIT_ERR`` and keep the
       epoch, and the grants, frame lengths and close times that follow are
       checked against the active values.
     - frame grid changes, DR-23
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
     - 256 idle links on 128 ONUs in frames of 1024 TQ, with ``MAP_LEAD`` at
       its minimum, so each link is polled about once a frame and the
       windows of a frame take 768 TQ. A commit then sets ``RTT_MIN`` equal
       to ``RTT_MAX`` and ``DISC_OH`` to 1, so discovery windows of 1 TQ every
       100 TQ add up to eight windows a frame. A map must hold 256 windows, a
       window must move past a full map and ``MAP_FULL`` must count at least
       one move, within the model's bounds. Discovery windows alone no
       longer fill a map, because a discovery request waits for a free entry
       of the eight-entry open-window table.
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
   * - ``overlap_twice``
     - Fault injection: kd_tb forces kd_tl's SEI back to ``now`` in the start
       step of two placements one placement apart, on 8 backlogged links.
       Both windows are moved behind their predecessors, ``OVERLAP`` reads 2,
       ``IRQ_STATUS.OVERLAP`` is set and the event FIFO holds two OVERLAP
       events (code 6, info 0) naming the two links in order, beside the
       RANGED events the model expects.
     - overlap guard, two events close together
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

Time loads, placement and commit hold
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests follow the SEI carried through a time load, the bounded frame
search of the framed build, the token and window judged together at the
intake's decision, and the commit hold with its re-derivation by key change.
Each runs with the four invariants on and ends with the counter and event
comparison.

For the time load the model keeps SEI at its distance ahead of ``now``
through the load, as far as the windows it has seen place it. Windows that
the load discarded also moved the block's SEI, so one gap before the first
window after the load is accepted, within ``LOOKAHEAD``. The model fails a
ranging attempt that has started when the load changes ``now`` by other than
one tick, and a discovery or ranging
record presented before the load and sent after it leaves on the old
timeline. The scoreboard keeps every window sent, with its presentation
clock (of its map header in the framed build), so that the windows on each
side of a load can be compared in physical time.

.. list-table::
   :header-rows: 1
   :widths: 16 54 18 12

   * - test
     - what it checks
     - covers
     - status
   * - ``time_load_presented``, ``frame:time_load_presented``
     - Eight backlogged links, discovery every 2500 TQ, and three time loads
       (back by 95,536 TQ, forward by 70,000 TQ and to the value ``now``
       holds), each while a newly added link's ranging window, a discovery
       window and GATE windows that were already sent lie ahead. Every
       window sent before a load is moved to the new time base by
       ``mpcp_load_time - now``, and no window sent after the load may start
       before the latest of their ends plus that ONU's laser-off and guard.
       Every active link is granted twice after each load, and each ranged
       link is ACTIVE at the end. In the framed build a second commit, one
       polling cycle after the one that adds the second load's link, sets
       ``FRAME_LEN`` from 2048 to 1024 TQ. The ranging window placed between
       the two stays in a frame of 2048 TQ, because a new length applies only
       after the furthest frame that holds a window. The second load waits
       until the last map sent holds a frame of 2048 TQ that ends after
       ``now + MAP_LEAD + FRAME_LEN``, and the first frame after the load
       must be 1024 TQ long and begin before that end (DR-21). At the third
       load a discovery window of 1164 TQ in flight runs past the end of its
       frame.
       At the end discovery is put off by 2^31 - 1 TQ, and ``DISC_OPEN``
       may then exceed the model by the discovery windows a load discards
       (one a load, four in the framed build).
     - time load, SEI, DR-21
     - polling build passed, framed build xfail
   * - ``frame:long_window``
     - 256 links in frames of 1024 TQ with REPORTs every 32 clocks. One
       discovery window with ``DISC_OH`` and ``DISC_SPREAD`` at 65535 covers
       128 frames while the REPORTs of the windows before it still arrive,
       and their grants are placed behind it. ``s_rpt`` never holds a record
       longer than 16 clocks before and after the window, nor longer than
       ``KD_TL_SEARCH_MAX`` plus 16 clocks once it is placed. No REPORT is
       dropped, no map is late, every map passes its checks, and traffic
       resumes at the same rate once the window has passed. The source
       queues built up during the window are emptied 2000 TQ before it
       ends. 200 frames
       cannot be reached with one window: ``DISC_OH`` and ``DISC_SPREAD``
       are 16-bit and ``RTT_MAX - RTT_MIN`` must stay below ``MAP_LEAD``,
       which sets the REPORT rate.
     - frame search bound, intake rate
     - passed
   * - ``drop_token_window``, ``frame:drop_token_window``
     - One backlogged link. Copies of its real REPORT, one byte longer, are
       sent 0 to 128 clocks after it (framed: 0 to 46 clocks after it, and 0
       to 23 clocks after the map entry that carries the next window). The
       copy's receive time lies in the window just closed, so a token read
       with the old window would grant it. Each copy counts exactly once, as
       ``DROP_TOKEN`` or ``DROP_WINDOW``, none is granted, the outcome
       changes once over the sweep, from ``DROP_TOKEN`` to ``DROP_WINDOW``,
       and every copy taken after the GATE or entry was presented counts
       ``DROP_WINDOW``. The model awaits a window only once its GATE has
       left, so a ``DROP_WINDOW`` before that is taken from the block.
     - token and window at the decision
     - passed
   * - ``commit_latency``
     - 256 active links at one REPORT every 32 clocks, in limited, weighted
       and tiered mode in turn. Commits write 1, 16 and 256 link entries,
       change only ``LOOKAHEAD`` (limited) or ``GMAX``, and change the mode.
       The test counts the links whose key the commit changes, prints the
       longest ``s_rpt`` to ``m_gate`` latency around each commit and fails
       above 96 clocks plus the hold stated for that count under Latency and
       throughput in the interface specification. Figures above 96 clocks
       are printed as missed targets.
     - commit hold, latency
     - xfail on ``main``
   * - ``ledger_binds_tiered``
     - The phases of ``ledger_binds``, with the links brought up without
       ``MIN_GRANT`` and a commit setting it to 4, then tiered mode with ``MIN_GRANT``
       0, ``QUANTA_SCALE`` 40, F of 0 to 2 TQ and A of 4 to 12 TQ. The
       links that were idle send at a steady rate that gives each a demand
       of F + 1 TQ a cycle, so each base in the table holds 1 TQ of its
       assured part, and twice their rate rises to F + A + 6 TQ a cycle for
       two cycles. A base then grows when its link reports, after the
       backlogged links have taken the excess of the cycle. The ledger must
       bind at least three times while an unserved base with an assured
       part is in the reserve, and every grant is checked against the model.
       This is the state of the kd_alloc checker's cover point
       ``c_ledger_binds_tiered_assured``.
     - ledger, DR-6
     - xfail, see below

We ran these tests one at a time on the design of ``main`` (both builds,
Verilator 5.052) on the shared machine under a load of 30 to 45, so wall
times are about four times the CPU times given here.

================================  ========  =======  ==========================================================
test                              result    CPU (s)  notes
================================  ========  =======  ==========================================================
``time_load_presented``           failed    97       every load: 15, 15 and 17 windows start before the end of a
                                                     window sent before it, as expected before the SEI is carried
``frame:time_load_presented``     failed    103      loads 1 and 2: a discovery window starts 1070 and 47 TQ
                                                     before the end of a window of a map sent before the load,
                                                     ``DISC_OPEN`` 38 against 32 within the 12 allowed
``frame:long_window``             failed    422      see below
``drop_token_window``             passed    23       72 copies, ``DROP_TOKEN`` up to 4 clocks before the GATE,
                                                     ``DROP_WINDOW`` from 3 clocks before it
``frame:drop_token_window``       passed    56       48 copies, the change 3450 clocks before the map entry
``commit_latency``                failed    181      see below
``ledger_binds_tiered``           passed    347      4 binds with an assured part in the reserve
``ledger_binds_tiered``           failed    131      the kd_alloc checker's ``a_sync_end_expected`` fires at
                                                     the commit that sets ``MIN_GRANT`` 4 after the bring-up
``wrap_in_grant``                 passed    60       with the SEI carried through the load in the model
``time_load``                     failed    26       the first window after the load starts before the SEI the
                                                     model carries through it
``frame:frame_time_load``         passed    66       with the SEI carried through the load in the model
``frame:wrap_in_frame``           passed    43       with the SEI carried through the load in the model
================================  ========  =======  ==========================================================

The first ``ledger_binds_tiered`` run is of the stimulus before the bring-up
without ``MIN_GRANT`` and the shorter phases, with a low demand of
F + 1 + A / 2, and the second of the stimulus as listed except that
``ledger_binds`` shared its bring-up. ``ledger_binds`` with its shorter
phases was not run. In ``time_load_presented`` the link being ranged at the
third load, which writes the value ``now`` already holds, was ranged by the
model and never by the block (``RANGE_OK`` 10 against 11, its RANGED event
missing). The model failed the attempt at every load, while kd_disc fails it
only when ``now`` changes by other than one tick, as Registration and ranging
words it. The model now does the same, so at that load the attempt ends at
its timeout, with its REGISTER_ACK lost with the other upstream records.
This was not run again, and the link then still has to be ranged by the
retry.

In ``frame:long_window`` the 256 links came up in 1,410,951 clocks and the
discovery window covered 128 frames. ``s_rpt`` never held a record, before,
around or after the window, and 248 REPORTs were taken while the grants were
placed behind it. The run failed on the stimulus: the queues built up during
the window held the REPORTs to one every 48 clocks afterwards, which the
emptying of the queues now avoids (not run again). It also read ``MAP_FULL``
0 where the frame model counted one window moved past a full map.

We traced that count to the frame model. Frame 257 of seed 303
(``[266508, 267532)``) held 256 windows at the end of the bring-up, and its
header was presented at ``now`` 266318, its close. The window of link 15 was
requested at ``now`` 266509, after that close, and the rule gave it the
start 267408 (SEI) inside frame 257. The timeline moved it to 267532, the
start of frame 258, by step 1, which counts nothing. The model counted every
leader moved to a frame start after a full frame, so it was wrong, and it now
applies the rule described under Framed build. With that model the run
passed its ``MAP_FULL``, map and ``s_rpt`` checks (the move above is listed
as a step-1 move, ``MAP_FULL`` 0), and no window moved past a full frame
behind the discovery window. It failed only its REPORT spacing before the
window (26.4 clocks), because its warm-up had been cut from 20,000 to 10,000
clocks. With the warm-up back at 20,000 clocks it passed: REPORTs every 32.1
clocks before and 32.0 after the window, no ``s_rpt`` wait, 248 REPORTs taken behind the window
of 128 frames, 403 maps checked and no late map.

We ran the changed framed tests and the polling ``time_load_presented`` on
the coverage-instrumented benches, one at a time per test, on the shared machine under
a load of 20 to 25, which stretches CPU times as well as wall times.

================================  =========  =======  ==========================================================
test                              result     CPU (s)  notes
================================  =========  =======  ==========================================================
``frame:commit_traffic``          passed     181      causes 11 and 12 reported, ``COMMIT_ERR`` 1 and 2, both
                                                      cover points hit
``frame:map_full``                passed     365      frames 257 to 260 held 256 windows, ``MAP_FULL`` 7 with 6
                                                      possible moves checked at that time, one step-1 move
``frame:long_window``             failed     569      spacing before the window, see above
``frame:long_window``             passed     563      with the warm-up restored
``time_load_presented``           passed     81       no window too early at the three loads
``frame:time_load_presented``     failed     265      see below
================================  =========  =======  ==========================================================

The specification fixes a frame's length when a window is first placed in
it, and a committed ``FRAME_LEN`` applies only after the furthest frame that
holds a window when the commit lands. The old stimulus of
``frame:time_load_presented`` committed the new length together with the
link whose ranging window was to be in flight at the second load, so that
window and the maps around it were rightly of 1024 TQ, and the check that the
last map before the load held 2048 TQ could not hold. The test now shortens
the grid in a second commit and waits for the moment the shortened-frame
case needs. Its first run with that stimulus (seed 302) was stopped at the
3,000 s limit. Its wait for the new link's ranging window did not end when
the link had been ranged while the second commit was pending, which is the
likely cause, and that wait now also ends when the link leaves RANGING. The second run loaded correctly at the first
and third loads, with no window too early, but in three attempts at the
second load the ranging window was never in flight once the second commit
had landed with the last map sent still of 2048 TQ, so that load was not
made and the test failed. It stays a known failure.

``frame:long_window`` and ``frame:map_full`` cannot meet the CPU aims of 200
and 150 seconds. Both need 256 ranged links, and the ranging unit brings up
one link a frame of at least 1024 TQ, so the bring-up alone takes 1.41
million clocks, about 350 CPU seconds under this load. ``frame:long_window``
then waits 128 frames (about 700,000 clocks) for the maps behind its
discovery window. One discovery window cannot cover 200 frames of 1024 TQ
(the limit is about 192 frames with ``RTT_MAX`` at 65,519 TQ, and 128 at the
REPORT rate of the test), so the kd_frame bench keeps the 210-frame case.

``commit_latency`` brought up 256 links in 661,911 clocks and measured the
longest ``s_rpt`` to ``m_gate`` latency around each commit:

==================  ========  =========  ==========  ======  =======
mode                commit    keys       latency     bound   over 96
==================  ========  =========  ==========  ======  =======
limited             1 link    1          35          108     0
limited             16 links  16         85          168     0
limited             256       254        885         1120    789
limited             LOOKAHEAD 0          31          99      0
weighted            MODE      0          925         99      829
weighted            1 link    1          74          108     0
weighted            16 links  16         124         168     28
weighted            256       254        924         1120    828
weighted            GMAX      0          70          99      0
tiered              MODE      239        925         1060    829
tiered              1 link    1          74          108     0
tiered              16 links  16         124         168     28
tiered              256       255        924         1124    828
tiered              GMAX      0          70          99      0
==================  ========  =========  ==========  ======  =======

The move from limited to weighted changes no key, so the hold stated for it
is 3 clocks, but the design of ``main`` re-derives every link and takes 925
clocks. Every other figure lies within its bound, and the ones above 96
clocks are missed targets of the 96-clock latency.

``drop_token_window`` passes on ``main``: the sweep never found a copy
judged with a mixed token and window, nor one counted ``DROP_TOKEN`` after
its GATE was presented, so the fault the new rule removes is not visible at
the ports in this test. ``time_load``, ``wrap_in_grant``,
``frame:frame_time_load`` and ``frame:wrap_in_frame`` check the new rule too,
because the model now carries SEI through every load, and ``time_load`` fails
on ``main`` for that reason.

Only the two token sweeps fit the 60 s aimed at for a new test. The others
need 256 links or three loads with their waits, and the bring-up of 256
links alone takes 660,000 clocks in the polling build and 1.4 million in the
framed build.

The unit benches (``dv/unit/tl`` and ``dv/unit/gq``) compare kd_tl and kd_gq
with a scalar model of the rule written inside each bench. The kd_tl bench
covers SEI behind ``now + RTT``, wrap inside a window, followers and their
deadlines, the lookahead hold, reclaim and time load (DR-3, DR-4, DR-11). Its
time loads carry SEI as the model predicts, also with a window placed and
withdrawn by the load, and a directed phase loads time backwards, forwards and
anywhere with SEI at least 1000 TQ ahead and checks that the next window
starts after the clear time of the last one before (DR-21). Another phase
forces SEI back in two placements in a row, once with the OVERLAP event taken
at once (the guard fires 9 clocks apart) and once held, so the second move
waits for the first event. The
kd_gq bench covers order, cancellation at the deadline, a stall across the
head's deadline and flush (DR-5). Both run with backpressure and a reset in
mid-traffic. The kd_disc_win bench (``dv/unit/disc_win``) checks that no
discovery request comes before it is due, that a due one starts within 10
clocks while the port is free, the collision factor ``1 + k``, the restart
at a time load and at a period change, and the frozen request fields.

The same bench plays kd_tl for the open-window table. It places each
discovery window a few clocks (up to 1,500 in one phase) after its request is
taken, so that two requests can be in flight, and keeps its own table of the
windows with the latitude the specification allows when a window enters or
leaves. It checks that no request starts while the windows and the requests
in flight fill the table, that a due request waits only while the table may
be full, and that every REGISTER_REQ receive time hits exactly when it lies in
``[S, E + RX_TOLERANCE]`` of a window in the table. Its table phases are:

.. list-table::
   :header-rows: 1

   * - phase
     - stimulus
   * - full table
     - ``DISC_PERIOD`` 50 TQ with windows of about 1,600 TQ, so the table
       stays full and requests wait for an entry
   * - slow placement
     - each request held 300 to 1,500 clocks before its window is placed
   * - edges
     - every 400 clocks, a directed sweep over ``S - 1``, ``S``, ``S + 1``,
       ``E + RX_TOLERANCE - 1``, ``E + RX_TOLERANCE`` and
       ``E + RX_TOLERANCE + 1`` of every window in the table
   * - sparse
     - ``DISC_PERIOD`` 3,000 TQ, at most two windows open
   * - table mixed
     - random periods, lengths and placement delays, commits, collisions and
       time loads that move ``now`` forward or back, with receive times near
       the edges of random windows, also of windows a time load has cleared

The bench fails when the table was never full, never held two windows, never
held a request back, or when no REGISTER_REQ was taken by a window other than
the newest, no edge was probed from both sides, or no window cleared by a
time load was probed. Seeds 1 to 4 pass. Three faults put into kd_disc_win by
hand were each caught by seed 1: an open start edge, a time load that leaves
the table alone, and a room check that ignores the requests in flight.

The kd_frame bench (``dv/unit/frame``) checks kd_frame against a model of
the timer and kd_tl's framed placement against a model of the placement
rules, with the grid, closes and grid changes played by the bench. Its model
carries SEI through time loads and moves it with every part handed over, and
the bench checks that the first part after every load starts after the clear
time of the last part before it, on the new time base (DR-21). Directed
phases place that part after a discovery window that ran past its frame end
and after frames shortened by the load. A discovery window over 210 frames of
``KD_FRAME_LEN_MIN`` is followed by a grant, whose part must reach kd_map
within ``KD_TL_SEARCH_MAX + 10`` clocks of its request (34 clocks), and again
with a length change 100 frames on (174 frames, 50 clocks). Behind a
discovery window of 20 frames, 400 grants of zero data with overheads of a
few TQ fill the frame after the window with ``KD_MAP_DEPTH`` parts, and the
bench fails when no part moves on from that full frame (seed 1 moves four
parts, each counting one ``MAP_FULL``). A part the rules
allow must be handed over within ``3 KD_TL_SEARCH_MAX`` clocks in every phase,
which leaves room for a restart by a close and by a grid change, because the
bench changes the grid far more often than commits do.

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

Burst monitor bench
~~~~~~~~~~~~~~~~~~~

The kd_bmon bench (``dv/unit/bmon``) plays the timeline, the GATE queue and
the receiver around kd_bmon and keeps its own expected-window list. Its model
judges every segment by the table of the specification, with the cursor
window, the windows judged and the choice of the own window, and retires
windows in list order. At every judgement the bench compares the outcome and
the cache slot of the matched window with the model. After each phase it
compares the counters, the RETIRE re-polls by link and serial, the events,
the blocked ONUs, the used and wasted quanta of every link and the miss count
of every link. A segment of a link waits while a window of that link is about
to retire, or has retired in the model and not yet in the unit, because the
miss count depends on the order of the two.

.. list-table::
   :header-rows: 1
   :widths: 16 54 18 12

   * - phase
     - what it checks
     - covers
     - status
   * - ``close``, ``close_long``
     - 400 and 200 pairs of windows of two ONUs, 4 to 20 and 30 to 60 TQ
       long, 0 to ``RX_TOLERANCE`` apart. One burst of each pair is missing
       and the other is on time, early or late by up to ``RX_TOLERANCE``.
       Every present burst counts ``BURST_OK``, every missing window one
       ``BURST_MISS``, and there is no ROGUE, no block and no early or late
       burst.
     - rule R3 of the burst monitor
     - pass
   * - ``crowd``
     - 300 groups of three to eight windows of 2 to 4 TQ on links of
       different ONUs, 0 to 2 TQ apart, with one or two bursts present. The
       same counts as ``close``, and at least one burst must be matched past
       the first two windows.
     - DR-33, DR-34, cover ``c_judged_beyond_two``
     - pass
   * - ``crowd_links``
     - 300 groups of two to six windows on four links of two ONUs, so one
       link can have two windows in a group. One burst per group, the same
       counts as ``close``.
     - DR-35
     - pass
   * - ``saturate``
     - ``MISS_LIMIT`` 255. Link 80 misses 300 windows in a row. Its miss
       count stays at 255, it is not quarantined and no MISS_QUAR is counted.
       An on-time burst then clears the count.
     - cover ``c_miss_at_255``
     - pass
   * - ``full``
     - 2,000 windows placed up to 60,000 TQ ahead with every outcome of the
       table. The list reaches 512 entries, placement waits at a full list,
       every window is taken once, judged and retired once (RETIRE re-polls
       by link and serial), and traffic resumes as windows retire.
     - cover ``c_full_waiting``
     - pass

The kd_bmon checker compares the head and every held cache slot with a
shadow of the list, checks that the slots keep start order and follow the
tail, that the own window chosen is the first on time or else the first, and
that the miss count steps, saturates at 255 and clears as specified.

The earlier phases (``rate``, ``mixed``, ``short``, ``load`` and
``quarantine``) cover one segment every 12 clocks, every outcome of the
table with cancellations and reclaims, short bundles, a time load and a
quarantine. Run against the matching as it stood before the cache, the
``close`` phases passed, and ``crowd`` and ``crowd_links`` failed with the
faults DR-33 to DR-35.

The bench passes on its fixed seed with the window cache, in about 18 s. A
build with ``--coverage-user`` hit the four new cover points of the kd_bmon
checker (``c_judged_beyond_two`` 241 times, ``c_full_waiting`` 54,120
clocks, ``c_miss_at_255`` 45 times, ``c_picked_second_on_time`` once).
Mutant m027 (the cursor window's data stuck at 0) is still killed by the
bench. With the cache, ``drop_report``, ``miss_quarantine``,
``early_late``, ``rogue_block``, ``discovery``, ``bmon_reclaim``,
``frame:split_report`` and ``bmon_close_windows`` passed on their seeds of
``dv/tests.list``. ``bmon_list_full`` and ``miss_saturation`` failed on
their seeds in the versions first merged. The first raised
``IRQ_STATUS.DEADLINE``, which the specification allows when a GATE waits
at a full list past its deadline, and the second expected a quarantine
after on-time bursts had cleared the miss count, where the reference model
agreed with the block. Both tests were changed for these points, and the
changed versions of ``bmon_list_full``, ``miss_saturation`` and
``bmon_close_windows`` then passed against the window cache.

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
scaled by s = 8. Laser on, laser off and sync are 0, because the paper's guard
time includes them.

======================  ======================  ================  ================
parameter               value                   TQ at s = 1       TQ at s = 8
======================  ======================  ================  ================
Gmax                    125 us                  7813              977
guard g                 5 us                    313               39
report time r           0.512 us                32                4
RTT                     8 us to 32 us           500 to 2000       62 to 250
``CYCLE_BUDGET``        N x Gmax                125008            15632
======================  ======================  ================  ================

The target is Gmax / (Gmax + N(r + g)), with a tolerance of 0.5 points. The
scale is the largest whose rounding moves the target by less than a fifth of
the tolerance:

=====  =====  ===  ===  =========  ===============
s      Gmax   r    g    target     shift from s = 1
=====  =====  ===  ===  =========  ===============
1      7813   32   313  58.599 %   0
4      1953   8    78   58.666 %   0.067
8      977    4    39   58.679 %   0.080
16     488    2    20   58.095 %   -0.504
=====  =====  ===  ===  =========  ===============

At s = 8 the target is 977 / 1665 = 58.68 %. When the backlogged link reports,
the windows of the 15 idle links (15 x 43 TQ) and one guard lie between
``now`` and SEI. The fixed delays would only matter if RTT + ``GATE_LEAD`` +
pipeline delay exceeded 684 TQ, and here they are at most 250 + 72 + 18 TQ
(``GATE_LEAD`` 72 and ``MAC_MARGIN`` 64, as in ``util_p2``). SEI therefore
sets every start and the cycle is exactly Gmax + N(r + g). The test fails if
any start of the backlogged link in the measured cycles is set by
``t + RTT``. ``CYCLE_BUDGET`` must be at least N x Gmax for the LIMITED_SUM
check to pass. After three cycles of warm-up the test measures the whole
cycles that fall within the next five cycle times, and fails below three.

The test also checks the block's own figure over one utilization interval
of k = 3 cycles, I = 3 x 1665 = 4995 TQ, which runs alongside the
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
we scale by s = 16.

======================  ======================  ================  ================
parameter               value                   TQ at s = 8       TQ at s = 16
======================  ======================  ================  ================
Gmax                    125 us                  977               488
guard g                 5 us                    39                20
report time r           0.512 us                4                 2
B                       N x Gmax                15632             7808
RTT                     12.8 us to 51.2 us      100 to 400        50 to 200
======================  ======================  ================  ================

The target is B / (B + N(r + g)), within 0.5 points. Unscaled it is
125008 / 130528 = 95.771 %. At s = 8 it is 15632 / 16320 = 95.784 %, and at
s = 16 it is 7808 / 8160 = 95.686 %, 0.085 points below the unscaled figure
and so within a fifth of the tolerance. At s = 32 the rounding gives the
same 95.686 %, but the 15 idle windows and a guard then take only 176 TQ,
of which ``GATE_LEAD`` and the pipeline delay alone use 90 TQ, so the RTTs
would have to shrink to keep SEI in front. We therefore stay at s = 16.

The fixed delays cannot reach the figure. After the backlogged link's REPORT
the 15 idle windows and the guards take 16 (r + g) = 352 TQ, while RTT plus
``GATE_LEAD`` (72 TQ) plus the pipeline delay is at most 200 + 72 + 18 = 290
TQ. SEI therefore sets every start, and the test fails if any start of the
backlogged link in the measured cycles is set by ``t + RTT``. It measures five
cycles after two of warm-up. The utilization interval check of
``util_limited`` runs alongside over k = 3 cycles, I = 3 x 8160 = 24480 TQ.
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

We use s = 8, which halves the run. Its bound for the longest pipeline delay
does not pass (s = 4 is the largest scale whose bound does), so the figure
rests on the measured e, which is checked in every run. The target is
rho_th = 593 / 1762 = 0.3365, within 0.02, and ``CYCLE_BUDGET`` is
16 x 977 = 15632 TQ. The test also measures e as the mean cycle length of
the points below the knee less Gmax + r + RTT, and fails if the delta it
gives exceeds 0.004. The last column uses the measured pipeline delay of
3 TQ.

The sweep runs rho = 0.60, 0.51, 0.42, 0.30, 0.22, 0.14 and 0.06, highest
first, so that each source enters a point in steady state. Each point
measures four cycles of link 0 after two cycles of warm-up (five at the first
point, which starts from idle links). ``knee_p2`` measures two cycles a point,
because above its knee the budget fixes the cycle. A point is plotted at its carried load,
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
0.06     0.068    61.98     62.27       0        0        94.68     95.22
0.14     0.159    71.06     71.34       0.015    0.021    96.62     97.26
0.22     0.200    75.18     75.47       0.03     0.029    97.45     97.94
0.30     0.322    87.21     87.64       0.06     0.061    98.76     98.79
0.42     0.446    90.90     90.90       0.12     0.107    98.73     98.79
0.51     0.532    92.31     92.31       0.24     0.219    98.69     98.79
0.60     0.572    92.98     92.98       0.48     0.706    98.79     98.79
=======  =======  ========  ==========  =======  =======  ========  ==========

The limited knee lies at 0.3414 against 0.3365, with branch slopes of 0.994
and 0.164 and a measured e of 9 TQ, which gives a delta of 0.0034. The P2
knee lies at 0.043 against 0.037, from only two points below it. Below the knee the P2 curve runs about 0.5
points under equation (23), because in weighted mode the level search
lengthens the pipeline and the backlogged link's cycle by about 19 TQ at
s = 32, which alone moves the threshold to 0.042. The level is also computed
from the other links' last demands, one cycle old. At the lowest loads a
window of a few cycles holds very few frames, so the carried load can differ
much from the offered one. The highest point of each sweep is carried at less
or more than it is offered, because its sources are still filling or the
previous point's queues are still draining. The two sweeps took 151 s and
176 s of processor time on the instrumented build, and ``util_p2`` 64 s.

Latency
~~~~~~~

``latency`` (built) runs 256 active links in limited mode with one
REPORT every 32 clocks and ``m_gate_tready`` high. It reports the largest
time from a REPORT's ``s_rpt`` transfer to the ``m_gate`` transfer of the
GATE it produced and fails above 96 clocks. Its links are brought up as in
``commit_rederive``.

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
``MODE``, and prints the four figures for the README. Its links have ``F``,
``A`` and ``P`` zero and ``MIN_GRANT`` is 0, so the ``MODE`` change (weighted
to tiered) changes no key and re-derives nothing.

The kd_rpt checker holds the rule for ``DROP_TOKEN`` against
``DROP_WINDOW``. For every REPORT past the state and LLID checks,
``DROP_TOKEN`` rises exactly when the link is not awaiting in the decision
clock, ``DROP_WINDOW`` exactly when it is awaiting and the receive time lies
outside the window, and the window that the decision uses always belongs to
the link's current serial (``a_drop_token_follows_state``,
``a_drop_window_follows_state``, ``a_window_current_at_decision``).
``a_reread_blocks_decision`` keeps the head from being decided while its
window is read again.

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

The regression itself is the coverage run. ``make test`` builds both
top-level testbenches and the unit benches once, with ``--coverage-line
--coverage-user``, in ``build/coverage/test``, and runs every line of
``dv/tests.list`` and every unit bench from there. The runs share one working
folder, so ``scripts/run_tests`` gives each its own data file in
``build/coverage/data``, named after the test and seed (``unit_<bench>`` for a
unit bench). A run that does not pass, xfail runs included, has its file
removed, so coverage counts passing runs only and a point that only a known
failure reaches stays waived. ``make coverage`` runs ``make test`` and then the report, and
``make coverage COV_REUSE=1``, which CI uses, reports on the data of the
regression that has just run. ``verilator_coverage`` merges the files, and the
merged data, an lcov file and the annotated sources are kept in
``build/coverage/report``. ``scripts/coverage_report`` then prints the figures
of every unit and every file of ``rtl/`` and lists what fails.

Only the RTL is instrumented for lines and branches. ``make test`` writes a
Verilator configuration with ``coverage_off -file "dv/*"`` into
``build/coverage`` and passes it with the coverage options, so the testbench,
its classes, the unit benches and the checkers get no line or branch points,
while the checkers' cover properties are kept. The RTL points and their counts
are the same with and without it (see Continuous integration).

The instrumented benches run slower than the plain ones and take longer to
build. The plain build in ``build/test`` is still made by hand (``make
build/test/kd_tb/Vkd_tb``) and by ``make mutants``, whose copies of the RTL
compile mostly from the ccache that it fills. ``TEST_LIST`` points the runner
at another list for a partial run.

Stopping the target does not stop the tests already running, because
``timeout`` gives each its own process group, so they must be ended by their
ids.

We count two figures:

* lines, the source lines spanned by Verilator's line points (statement
  blocks, case items and ``else if`` arms). A line is covered when a point
  on it counted at least once.
* branches, every arm of an ``if`` (an ``if`` without ``else`` has an empty
  ``else`` arm), every arm of a ``?:`` and every case item.

Expression and toggle coverage are not collected. The points of every
instance of a module are added together, both builds and the unit benches
add to one count, and a unit is the set of files that share its ``kd_<unit>``
prefix (``kd_rpt_out.v`` counts with kd_rpt). The target fails when the lines
or the branches of all RTL files together are below 90 %, a cover property
of a checker is neither hit nor waived, a run fails, a run that passed left
no data, or a waiver no longer matches its line or waives a point that was
hit. A unit below 90 % is marked in the report but does not fail the target
on its own. A known failure (``xfail``) does not fail it, and its data counts
when the run wrote any.

Exclusions
~~~~~~~~~~

Code that cannot be reached in the shipped configuration is waived in
``dv/coverage_waivers.txt``. Each line names the file and line, the point
kind (``block``, ``if``, ``else``, ``case``, ``elsif``, ``cond_then``,
``cond_else``) or the label of a cover property, the source text of that
line, and the reason::

   rtl/kd_x.v:120 else | end else begin | reason
   dv/checkers/kd_x_chk.sv:88 c_label | c_label : | reason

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

Every ``cover property`` of ``dv/checkers`` must be hit or waived with a
reason. The report reads the list from the checker sources, by the label in
front of each ``cover property``, so a point added to a checker joins the list
without a change to any script, a point whose checker no bench binds counts
as missed, and a cover property without a label fails the report. A waiver
names the checker line that holds the label, the label, the text of that
line and the reason. The test plan asks for the points below.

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
   * - a window placed between a REPORT's table read and its decision, the
       window read again, and the REPORT then dropped as ``DROP_WINDOW``
     - kd_rpt_chk ``c_window_reread``, ``c_reread_window_drop``
   * - the tiered-mode ledger cutting a grant while the reserve holds an
       unserved live base with an assured part (a base above
       ``max(F, MIN_GRANT)``)
     - kd_alloc_chk ``c_ledger_binds_tiered_assured``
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
   * - a burst judged against a window past the first two of the cursor,
       and an own window on time chosen over an earlier own window
     - kd_bmon_chk ``c_judged_beyond_two``, ``c_picked_second_on_time``
   * - the window list full with a window waiting
     - kd_bmon_chk ``c_full_waiting``
   * - a miss counted at a miss count of 255
     - kd_bmon_chk ``c_miss_at_255``

Causes 11 and 12 belong to the framed build and get their points with it.

Coverage results
~~~~~~~~~~~~~~~~

The full target has not run on this branch. We started
``make NPROC=4 coverage`` with ``TEST_LIST`` cut to 41 lines, and stopped it
after 20 minutes, when the instrumented ``kd_tb`` build had compiled 21 of
its 330 files under a machine load of 35 to 47. We then finished the
``kd_tb`` build alone with two jobs, and ran four lines of the list and two
unit benches on it, with the data written as ``make test`` writes it::

   TEST_LIST=<4 lines> COVERAGE_DATA=build/coverage/data \
     scripts/run_tests -j 4 build/coverage/test tl gq
   make NPROC=4 coverage COV_REUSE=1

The runs were ``steady_16``, ``util_limited``, ``util_p2``, ``drop_report``
and the kd_tl and kd_gq benches, all passing. The report failed, as it must
on so little data: lines 67.9 % and branches 66.4 %, 30 of the 76 cover
properties hit and 46 missed, and no data from kd_frame and kd_map, which
only the framed build reaches. The figures show that the report works on
the merged data of both kinds of bench, and say nothing about the
regression's coverage.

===========  ================  ================  ======
unit         lines             branches          waived
===========  ================  ================  ======
kd_alloc     70/77 90.9 %      86/96 89.6 %      0
kd_bmon      75/83 90.4 %      105/115 91.3 %    0
kd_cfg       79/116 68.1 %     86/111 77.5 %     0
kd_core      0/0               4/8 50.0 %        0
kd_ctx       89/95 93.7 %      69/75 92.0 %      0
kd_disc      89/128 69.5 %     128/183 69.9 %    1
kd_fair      161/436 36.9 %    121/392 30.9 %    18
kd_fifo      4/4 100 %         14/14 100 %       0
kd_gq        25/25 100 %       28/28 100 %       0
kd_ram       3/3 100 %         12/12 100 %       0
kd_reg       126/180 70.0 %    108/168 64.3 %    0
kd_rpt       125/139 89.9 %    137/145 94.5 %    0
kd_rr        5/5 100 %         4/4 100 %         0
kd_stat      30/31 96.8 %      59/62 95.2 %      0
kd_tl        158/209 75.6 %    140/244 57.4 %    0
all 33       1039/1531 67.9 %  1101/1657 66.4 %  19
===========  ================  ================  ======

The last figures over most of the list come from an earlier landing, before
the framed build was joined: 36 lines and the unit benches of the time gave
lines 98.9 % and branches 97.8 % over all RTL, kd_disc was the only file
below 90 % (lines 92.0 %, branches 88.8 %, in the waits of the ranging
sequence on ``aux_ready``, ``m_grant_ready`` and ``evt_ready`` and a link
that leaves RANGING while its sequence runs), and 15 of the 74 cover
properties then listed were not hit: ``c_two_ends``, ``c_fail_rebind``,
``c_ranging_to_draining``, ``c_quarantined_to_draining``,
``c_drec_stalled_by_reset``, ``c_disc_sent``, ``c_disc_waits``,
``c_drop_window`` and ``c_window_deferred`` of kd_disc_rec,
``c_drop_token``, ``c_drop_llid``, ``c_drop_stale``, ``c_retire_stale``,
``c_cancel_stale`` and ``c_report_meets_repoll``. None of them is waived,
because each can be reached by a test. Until the first full run shows them
hit, ``make coverage`` and with it ``make ci`` will fail on them.

Formal proofs
-------------

SymbiYosys proves the properties that simulation misses most easily on the
two units that order and own windows: kd_tl with 4 links on 2 ONUs, and kd_gq
with ``DEPTH = 4``. ``make formal`` runs every ``formal/*.sby`` file from the
``formal`` folder and fails when a task fails, ends undecided, times out
(600 s per task, 900 s for the kd_tl tasks) or cannot run because ``sby``,
Yosys or a solver is missing. Yosys reads the RTL with its built-in
``read_slang``. ``make ci`` runs the target beside the regression.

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
* the first window after a time load starts at or after the clear time of the
  last window before it, both taken on the new time base (``mpcp_load_time``
  plus that clear time's distance ahead of ``now``, or zero when it lay
  behind), also after two loads in a row,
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

Three runs tried to take the proof past two placements, each on the harness
as it stands, on a machine loaded with other builds, and none finished:

* ``abc pdr`` (an unbounded proof) ran for 40 minutes and kept restarting its
  frames without converging,
* ``abc bmc3`` at depth 24 reached step 17 after 16 minutes, with each step
  taking about twice as long as the one before,
* ``smtbmc bitwuzla`` at depth 24 was still in step 16 after 34 minutes.

A third placement, and with it the overlap check against a window restored
by a reclaim after it, therefore stays with simulation (the kd_tl bench and
the ``a_no_overlap`` checker at the top level).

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
ONU's laser-off or guard shrank since its tail was placed. At a time load
the timeline checker works out the SEI the rule carries and compares it with
the register two clocks later, and it checks the first window (and, in the
framed build, the first part handed to kd_map) after the load against the
clear time of the last one before it. It also counts the clocks of every
frame search from its entry step to its decision and fails one that exceeds
``KD_TL_SEARCH_MAX`` while both frame lengths are at least
``KD_FRAME_LEN_MIN``. Cover points mark a load with SEI ahead of ``now``, a
window checked after a load, a jump step of 128 frames or more and a search
of 40 clocks or more.

==================  ==========================================  ========================
property            harness assertion                           checker
==================  ==========================================  ========================
no overlap          ``kd_tl_fv``, ``pw_fire && prev_valid``     ``a_no_overlap``
SEI order           ``sei_step``, ``sei_place_step``            ``a_sei_place_forward``
order across loads  ``pw_fire && order_valid``                  ``a_load_order_announced``,
                                                                ``a_load_order_handed``
SEI carried         (simulation only)                           ``a_sei_carried``
frame search        (simulation only)                           ``a_search_bounded``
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
``kd_tl bmc``     abc bmc3                  16     passed            486 s
``kd_tl cover``   smtbmc yices              16     7 of 7 reached    24 s
================  ========================  =====  ================  ==========

The kd_tl rows are from the harness with the order check across time loads,
on kd_tl with SEI carried through a load and the jump search, run on a
machine under a load average of about 45. The bmc task used 141 s of
processor time there, against 131 s for the same RTL without the order check,
so the wall time is mostly the shared machine. A second ``make formal`` run,
started at a lower priority beside two testbench builds, passed both kd_gq
tasks but stopped the kd_tl bmc task at its 900 s limit after step 13, so the
proof needs a machine that is not saturated to finish within the limit.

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
test. The test must have passed without the mutant, and that verdict is read
from the regression in ``build/coverage/test``, so ``make test`` has to run
first. A row whose test has no result there, a result older than its bench,
or a bench older than its sources is not judged, and the target fails. A
failing test kills the mutant, while a build error or a wall-clock time-out
is reported as such and is not a kill. The testbench's cycle watchdog fails
the test, so it does kill. A survivor gets a new test or is shown
equivalent with eqy or mcy, and at most two rows may be waived, each with a
reason. A unit's rows join CI in the landing where its own tests first pass.

Continuous integration
----------------------

CI runs ``bash .ci/run`` on a clean clone with an empty HOME. The script
runs ``apt-get update``, installs the apt packages it uses (make, the
compilers, Perl, Python, awk, coreutils, diffutils and ccache), checks the
tools that come with the build image (Verilator with ``verilator_coverage``,
Yosys, slang, SymbiYosys, yosys-abc, yosys-smtbmc and Yices) and runs
``make ci`` with ``NPROC`` set to the number of cores.

``make ci`` runs, in order:

#. ``make test``, which builds the instrumented benches under one job server
   of ``NPROC`` jobs and then runs the list and the unit benches ``NPROC`` at a
   time. ``make lint``, ``make elab`` and ``make formal`` start with it, each
   as a single process, and their logs are printed once the coverage report
   is done.
#. ``make coverage COV_REUSE=1``, which merges and judges the data of that
   regression without building or running anything again.
#. ``make mutants``, which takes the unmutated verdict of each named test
   from that regression, builds the plain benches its rows name, fills the
   ccache with them, and runs the rows ``NPROC / 2`` at a time with two
   compile jobs each.
#. A table of the wall and CPU seconds of every target, taken with bash's
   ``time`` (CPU is user plus system time of the target and everything it
   waited for). A target whose figure is missing fails the run.

The long tests stand at the top of ``dv/tests.list``, so the runner starts
them first and no long test is left running alone at the end of the stage.

Run times
~~~~~~~~~

The last CI run on the landed design took 3,705 s wall and 21,753 CPU s on
the 8-core CI machine. It failed only on a cover point reached by an xfail
run, which coverage no longer counts.

==========  ==========  ==========
target      wall (s)    CPU (s)
==========  ==========  ==========
test        2,329       15,426
mutants     1,373       6,007
lint        73          51
elab        100         77
formal      208         189
ci          3,705       21,753
==========  ==========  ==========

The limit is 90 minutes on 2 cores, which leaves about 9,000 CPU seconds for
the whole of ``make ci``, with no test or build chain over about 20 minutes.
The aim is 30 minutes on 8 cores.

We profiled ``latency`` with ``perf`` over 120 s of its bring-up on the
instrumented build. About 90 % of the samples fell in the code that Verilator
generates for the RTL and the bound checkers at the clock edge, 4 % in its
assertion controls, and under 5 % in the testbench classes, the models and
the scheduler. A long run is therefore set by its number of clocks, at 2,700
to 3,800 clocks per CPU second for the full design, and a faster testbench
would gain little.

The 256-link tests spend most of their clocks bringing their links up,
because each ranging window waits behind one polling cycle of the links
already active, so the bring-up grows with the square of the link count. The
framed build ranges one link a frame. The clocks until the last link was
ACTIVE and until the last line the test printed, and the CPU seconds of the
instrumented run, are from a rehearsal of ``bash .ci/run`` on a clean clone
of the landed design while the machine was idle:

===========================  ==============  ============  =======
test                         bring-up        last line     CPU (s)
===========================  ==============  ============  =======
``steady_256``               1,319,531       1,619,534     594
``frame:steady_256``         1,484,907       1,594,910     423
``ledger_binds``             1,347,907       1,491,910     390
``latency``                  1,140,123       1,320,126     363
``commit_rederive``          1,144,923       1,247,330     314
``ledger_binds_tiered``      661,803         1,077,402     271
``latency_modes_tiered``     742,807         948,930       245
``latency_modes_limited``    663,207         854,586       228
``latency_modes_weighted``   665,107         860,066       221
``commit_hold``              662,607         789,874       186
===========================  ==============  ============  =======

These ten runs hold about 2,700 CPU seconds of bring-up. The register map
has no way to load a link's RTT and state, so a bring-up without ranging
would need the testbench to write the context of kd_ctx, the intake's
re-poll entries, kd_fair's level table and the model behind the block's
back. We have not done that. ``ledger_binds`` keeps ``MIN_GRANT`` during its
bring-up, which doubles the cycle that each ranging window waits behind, but
bringing it up without ``MIN_GRANT`` would make it a copy of the first
phases of ``ledger_binds_tiered``, which uses the same seed, so it is left as
it is.

We then ranged the links with every REPORT lost, as described in the
``commit_rederive`` row. Ranging is still one link at a time, but each ranging
window now meets a nearly empty timeline. A link took about 2,100 clocks
with RTTs of 100 to 300 TQ and ``GATE_LEAD`` 128, and about 1,000 clocks
with RTTs of 40 to 100 TQ and ``GATE_LEAD`` 100. We ran the ten tests once
each with this bring-up, on the instrumented polling build at a load of
about 15 on eight cores. The three limited-mode tests passed, and
``latency`` and ``commit_rederive`` now use it. The figures before are
those of the rehearsal above.

========================  ================  ===============  ===========  ==========  ===========================================
test                      bring-up before   bring-up after   CPU before   CPU after   figure after
========================  ================  ===============  ===========  ==========  ===========================================
``steady_256`` 12         1,319,531         547,855          594          382         latency max 148, mean 35 clocks over
                                                                                      655 GATEs, 328 followers
``latency`` 21            1,140,123         546,517          363          195         25 clocks at most over 6666 GATEs
                                                                                      (25 over 6667 before)
``commit_rederive`` 59    1,144,923         574,387          314          176         holds of 7, 57, 857, 2, 2, 2 and 17 clocks
                                                                                      for 1, 16, 256, 0, 0, 0 and 4 requests
========================  ================  ===============  ===========  ==========  ===========================================

``steady_256`` is kept as it was, although it passed. Its traffic phase of
300,000 clocks holds less than one polling cycle at ``GMAX`` 488 TQ, and
most of the windows it checked came from the idle cycles of its bring-up:
33,563 windows and 16,589 followers before against 2,615 and 328 (655
GATEs, latency max 148 clocks, against 33,306 and 202 before, both
counted from the start of the run). The quiet bring-up would drop those
checks, and a longer traffic phase would have to replace them.

The other seven stopped soon after the restart. In weighted and tiered mode
``latency_modes_weighted``, ``latency_modes_tiered``, ``commit_hold``,
``ledger_binds`` and ``ledger_binds_tiered`` each failed a grant or
two-cycle check within about 8,000 clocks of the enable, ``commit_latency``
failed a grant check after its commit into weighted mode, and
``latency_modes_limited`` carried one REPORT every 41.3 clocks against the
30 to 40 it needs. We traced them to two faults. The block let REPORTs of
links already served open cycle after cycle while the 256 released re-polls
were still being served, so link 0 went from cycle 5 to cycle 8 in the
block's own numbering. The model served every released re-poll in link
order in the clock of the enable instead of round-robin in turn with
``s_rpt``, which moved its cycle boundaries and ledger. With the intake rule
that a REPORT opening a new cycle waits for the re-polls of unserved links
(specification, Intake), and the model serving them round-robin, all seven
passed with the quiet bring-up (97 to 122 CPU s each on a plain build, 153
to 340 with the usual one), and they now use it. ``restart_repolls`` keeps
the case.

Build and compiler options, in CPU seconds (user plus system), measured on
this machine at a load of 20 to 30 on eight cores:

===================================================  ==========  ==========
build                                                build (s)   run (s)
===================================================  ==========  ==========
``kd_tb`` instrumented, ``-O1``, empty cache         1,133
``kd_tb`` instrumented after a testbench edit        1,072
kd_fair bench instrumented, ``OPT_FAST=-O1``         172         10.1
kd_fair bench instrumented, ``OPT_FAST=-O2``         1,123       9.5
===================================================  ==========  ==========

A testbench edit rebuilds every file of ``kd_tb``, because the symbol table
header changes and every file includes it through the precompiled header.
ccache helps only where the generated C++ is the same, which is why a clean
CI clone pays about 1,100 CPU seconds for each top-level bench. ``-O2`` made
the kd_fair bench run about 6 % faster (three runs each, 9.6 to 10.5 s at
``-O1`` and 8.4 to 10.3 s at ``-O2``) and cost 6.5 times the build, so the
build options stay at ``OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1``. Coverage
adds about a quarter to a run (``drop_report`` took 55 CPU seconds plain and
70 instrumented in an earlier measurement).

What we changed, with the figures before (the rehearsal above, or the last
integrated regression where the rehearsal has none) and after (this branch,
alone, on the instrumented build):

=============================  ==========  ==========  ==============================================
test                           before (s)  after (s)   change
=============================  ==========  ==========  ==============================================
``knee_limited`` 61            324         151         time scale 8 instead of 4
``knee_p2`` 61                 268         176         two measured cycles a point instead of four
``commit_in_ranging`` 303      131         41          the run ends at its first error
``frame:steady_16`` 201        177         88          time scale 2, frames of ``KD_FRAME_LEN_MIN``
``frame:steady_weighted`` 203  157         89          as ``frame:steady_16``
=============================  ==========  ==========  ==============================================

A top-level test now ends at its first error. ``tb_error`` prints the
``TEST FAILED`` line and leaves through ``$fatal`` at once, and an assertion
of a checker already stopped the run at its first failure (Verilator's
``+verilator+error+limit`` is 1). ``commit_in_ranging`` stopped at its first
overlapping burst, with the same first error as before, and the m028 run of
``fair_rederive`` below ended at its first assertion failure.

``knee_limited`` at s = 8 rounds GMAX to 977 TQ, r to 4 TQ, g to 8 TQ and the
RTT to 781 TQ, and the threshold of equation (18) recomputed from them is
0.3365. The knee measured 0.3414 (0.3378 against 0.3368 at s = 4), well
within 0.02, and both branch slopes stayed at their expected values (0.994
and 0.164). The fixed delay below the knee grew from 5 to 9 TQ and moves the
threshold by 0.0034, which is close to the 0.004 the test allows, so a seed
or a pipeline change that adds a few TQ of delay can fail that check.

``knee_p2`` measured each point over two cycles after the same warm-up. Above
the knee the budget fixes the cycle, and the four points there gave 98.69 %
to 98.79 % against 98.79 % (98.57 % to 98.78 % over four cycles). The knee
moved from 0.0495 to 0.0426 against 0.0374 from equation (22). It is not
checked, for the reason given under Performance tests.

The framed steady tests of 16 links divide every time by 2: RTTs of 100 to
300 TQ, GMAX 3906 TQ, frames of 1024 TQ, half the ONU overheads and half the
traffic time. GMAX stays above the frame, so windows still split, and the
ranging unit still brings up one link a frame, now in half the clocks.
``frame:steady_16`` brought its links up in 104,343 clocks (205,343 before)
and then checked 176 windows with 9 splits and no late map (181 and 11
before). ``frame:steady_weighted`` checked 174 windows with 10 splits (185
and 7). Their REPORT-to-map latencies are given under the framed results.

Mutant builds
~~~~~~~~~~~~~

A mutant build verilates its copy of the RTL, takes from ccache every
generated file that the mutant leaves unchanged, compiles the rest and links.
Every generated file includes the precompiled header, which holds the symbol
table header and the root header, so a change to either misses the cache on
every file of the bench. We timed each compile of a plain ``kd_tb`` built
from an empty cache:

=====================================  =======  ============
plain ``kd_tb``, empty cache           files    CPU (s)
=====================================  =======  ============
root files                             26       161
precompiled headers                    2        11
Verilator runtime library              4        17
testbench classes and interfaces       248      464
=====================================  =======  ============

The 248 class files hold little code, but each one loads the 1.8 MB root
header through the precompiled header, which took about a second even for a
file of under 1 kB. ``scripts/tidy_verilated`` runs after Verilator and
compiles these files in four fast and four slow groups, each of which
includes its files in turn. The groups took 102 CPU seconds against the 464
of the separate files. The root files, the constant pool and the symbol
table keep their own objects, because they are the files that a mutant
changes. ``link_add`` 1 passed on the grouped plain build in 15.7 CPU seconds
(15.0 on the ungrouped build).

Verilator 5.052 does not always write the same C++ from the same sources. In
four of six runs on unchanged sources, in output folders of different names,
``kd_stream_if`` and ``kd_time_if`` swapped places in the include list of
``Vkd_tb__Syms.h`` and in the list of classes, and the indent of their
``--debug`` trace lines changed with them. Address randomization made no
difference (two of the four runs used ``--no-aslr``). Because the symbol
table header is in the precompiled header, such a swap costs a full build,
as the instrumented ``kd_tb`` of the clean clone under Time budget shows. The
script therefore sorts that include list, cuts the trace indent to one space
and groups the class names in sorted order. Each module header includes the
headers it needs, so their order does not matter. After the script the
outputs of the two orders were the same file for file.

We verilated the plain ``kd_tb`` with each of its 16 mutants and compared the
C++ with the unmutated output. Twelve rows change 1 to 11 generated
files. m008, m010, m011 and m028 change the root header, because it declares every
variable of the design and these mutants add or remove some, so they still
compile every file. With the groups the compile of m011 took 322 CPU
seconds, against about 685 for a full plain build before. We did not try
Verilator's hierarchical mode, because ``kd_tb.sv`` reads signals inside
``u_rpt`` and ``u_tl`` by hierarchical name.

Row m028 (``s_lv_ready`` held low) was judged by ``latency_modes_weighted``,
221 CPU seconds on the instrumented bench. ``fair_rederive`` 109 failed on
that mutant after 4.4 CPU seconds, on the kd_alloc checker's
``a_level_taken``, so it is the row's test. ``link_add`` 1 passed on it and
is no substitute.

We ran ``make mutants NPROC=2`` with an empty cache after the class groups
were in place, on a regression of the seven top-level tests that the rows
name and the kd_tl, kd_gq, kd_fair and kd_bmon benches, while the load of the
machine stood at 13 to 16 on eight cores. It took 3,974 s wall and 3,664 CPU
seconds. 25 rows were killed and m029 was waived. m030 to m033 were not
judged, because that regression had no kd_stat or kd_map bench, so their
builds and runs are missing from the figure. m011 still ran ``ledger_binds``
there. The cache counted 619 hits and 349 misses. The last CI record before
this change was 6,219 CPU seconds at ``NPROC=6`` on a warm shared cache,
with 3,285 hits and 1,548 misses.

==============================================  ==========  ==========
CPU seconds                                     before      after
==============================================  ==========  ==========
instrumented ``kd_tb`` and four unit benches    1,286       905
their 11 runs                                   548         559
full compile of a plain ``kd_tb``               about 685   322
``make mutants``                                6,219       3,664
==============================================  ==========  ==========

The coverage files of the 11 runs were the same byte for byte with and
without the groups. The ``make mutants`` figures differ in more than the
groups, as said above.

Row m011 (``s2_unserved_reg`` held at 0) is judged by
``ledger_binds_tiered`` 111, which failed on the plain mutant build after 138
CPU seconds (link 55 granted 293 against 5 from the model). ``ledger_binds``
111 failed on the same build after 290 CPU seconds. ``min_grant`` 53,
``remove_in_gq`` 45, ``commit_hold`` 110 and ``reconfig_tiered`` 108 passed
on it. Without the mutant, ``ledger_binds_tiered`` 111 passed on the plain
build in 230 CPU seconds.

Coverage of the RTL only
~~~~~~~~~~~~~~~~~~~~~~~~

The testbench and the checkers had 548 points in ``kd_tb``, 76 of them cover
properties, against 33,057 line and branch points in the RTL. Keeping them
out leaves the cover properties and shrinks the generated C++ from 49.6 to
48.5 MB. We measured
build and run on the kd_tl bench without ccache, before and after:

=================================  ==========  ==========
kd_tl bench, instrumented          before      after
=================================  ==========  ==========
points, RTL                        309         309
points, testbench and checkers     384         13
generated C++                      1.19 MB     0.98 MB
build, CPU (s)                     57.9        69.9
run, CPU (s), mean of five         3.72        4.23
=================================  ==========  ==========

The RTL points and their counts were the same in both runs, and so were the
13 cover properties. The build and run times moved within the spread of this
machine under load (single runs lay between 3.3 and 4.9 s), so we see no
saving on kd_tl, and on ``kd_tb`` the change can save about 2 % of the
build. The cost of coverage is in the RTL's own points, which the figures
need.

Time budget
~~~~~~~~~~~

We started ``make ci NPROC=4`` in a clone of this branch at 07:54, with the
shared compiler cache, while synthesis and the other branches kept the load
of the machine between 20 and 27 on eight cores. ``make lint`` passed in
562 s wall and 55 CPU seconds, ``make elab`` in 704 s and 80, and ``make
formal`` in 1,318 s and 213. The instrumented ``kd_tb`` missed the cache on
every file, although this branch's worktree had built it from the same
sources an hour before, because the two Verilator runs wrote the include
list of ``Vkd_tb__Syms.h`` in a different order, and every file includes
that header through the precompiled header. ``kd_tb_frame`` came out the
same and hit on every file. After 35 minutes the ``kd_tb`` build had compiled
301 of its 372 files and no test had run, so we stopped the run at 08:29 to
leave the machine to the others. There is no ``make ci`` table from this
branch.

The figures below are therefore estimates. They start from the last CI run
and take off what each change saved in our runs.

==============  ===========  ============  =================================================
target          last run     this branch   change (CPU s)
==============  ===========  ============  =================================================
test            15,426       about 14,900  knee sweeps 265, framed steady tests 157,
                                           ``commit_in_ranging`` 90
mutants         6,007        about 5,830   m028 judged by ``fair_rederive`` instead of
                                           ``latency_modes_weighted``, about 180
lint            51           51
elab            77           77
formal          189          189
total           21,753       about 21,050
==============  ===========  ============  =================================================

At about 21,000 CPU seconds ``make ci`` would take about 175 minutes on two
cores and be stopped at 120, and about an hour on eight. The 90-minute limit
and the 30-minute aim are both still missed, by about 12,000 CPU seconds.
The larger parts that are left:

* about 2,700 CPU seconds of runs that ended at the 900 s limit in the last
  CI run (``disc_overlap_windows``, ``disc_overlap_windows_256`` and
  ``frame:long_window``), whose fixes are under way. A run that fails on a
  check now stops there, but these fail on the cycle watchdog or on the
  counters read at the end,
* about 2,700 CPU seconds of ranging 256 links one at a time in ten tests,
  which only a testbench load of the link contexts behind the block's back
  could remove,
* the instrumented builds of the two top-level benches, which a clean clone
  makes from an empty cache (905 CPU seconds for ``kd_tb`` and four unit
  benches with the class groups of Mutant builds, 1,286 before, and
  ``kd_tb_frame`` not measured),
* the four mutants that change the root header (m008, m010, m011 and m028),
  each a full plain compile of ``kd_tb`` (322 CPU seconds for m011 with the
  class groups), and m011's run of ``ledger_binds_tiered`` (138),
* ``fair_weighted`` and ``fair_tiered`` (930 together), which need their 64
  cycles at s = 32.

Integrated run
~~~~~~~~~~~~~~

After the branches of this round were merged, we ran ``make ci NPROC=6`` on
a clean clone of the merged design, with the shared compiler cache and the
machine loaded by layout and synthesis runs. It passed: 92 runs passed and
``frame:time_load_presented`` failed as its xfail line says, coverage
reached 99.4 % of lines and 98.6 % of branches with 92 of 96 cover points
hit and 4 waived, lint, elab and formal passed, and 29 mutants were killed
with m029 waived.

==========  ==========  ==========
target      wall (s)    CPU (s)
==========  ==========  ==========
test        2,789       12,217
coverage    5           5
lint        132         56
elab        170         81
formal      429         198
mutants     1,469       6,219
ci          4,263       18,776
==========  ==========  ==========

The runs themselves took 9,712 CPU seconds. The runs that ended at the
900 s limit in the last CI run now pass in 87 to 520 CPU seconds, and
``frame:long_window`` (518) and ``frame:map_full`` (358) are among the
longest, both for the ranging of 256 links. With cold instrumented builds
the total is about 20,000 CPU seconds, so the 2-core limit is still missed
by about 11,000.

What has run
------------

On the integrated design of this landing we ran ``make lint``, ``make elab``
and ``make formal`` (all passed) and ``make NPROC=8 test`` once, on a machine
loaded with synthesis and layout runs. The regression gave 76 passed and
5 failed, with 6 known failures. ``steady_256``, ``fair_weighted`` and
``fair_tiered`` failed on the 900 s wall-clock limit only, and each passed
when run again alone. ``frame:map_full`` and ``frame:wrap_in_frame`` failed
on their own stimulus. The first is now a known failure, and the second loads
its time further ahead of the wrap and passed when run again. After that run
the ranging unit and its checker were changed to take a time load from
``mpcp_load``, and ``time_load``, ``time_load_presented``, ``discovery``,
``frame:frame_time_load`` and ``frame:wrap_in_frame`` then passed on the
rebuilt benches, and ``frame:time_load_presented`` found no window too early
at its three loads but failed its own check of the frame length before the
second load. ``make coverage COV_REUSE=1`` on that run's data gave 98.9 %
of the RTL's lines and 98.3 % of its branches, no unit below 90 %, and 80 of
96 cover points hit, the other 16 waived as known issues. ``make mutants`` and
``bash .ci/run`` were not run on the landed design. The runs of the
individual branches are described with their sections above.

The full ``make test`` of the previous landing, with both builds, ran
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
``commit_hold``              none, printed             74, 124, 919 clocks for 1, 16, 256 links, 69 for MODE
``commit_traffic``           two polling cycles        every commit within one cycle
``drop_report``              timeout and a cycle       granted again 1006 to 1007 TQ after the window
``ledger_binds``             see the test              cut at most 8 TQ, 74 binds with a reserve
===========================  ========================  ================================================

The ``commit_hold`` row was measured again, on its own, after commits began
to re-derive only the entries whose key changes. The ``MODE`` change of that
test changes no key, and the 256-link commit still misses the 96-clock target
by 823 clocks.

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
an earlier landing and was not run again. The gate-level check
(``make gls``) and the unit layouts (``make pnr``) ran later and are given
with the measured results.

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
