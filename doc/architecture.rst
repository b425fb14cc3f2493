Kaltern-DBA architecture
========================

Kaltern-DBA computes the upstream grants of one 10G-EPON port. Every accepted
REPORT, and every internal re-poll, travels down one in-order pipeline of four
stages: intake (kd_rpt), allocation (kd_alloc), timeline (kd_tl) and issue
(kd_gq, or kd_map in the framed build). The other units sit beside that
pipeline. They hold the per-link context, change parameters between polling
cycles, range new links, check bursts and collect statistics.

The block runs on one clock (``clk``, 333 MHz) with one synchronous
active-low reset (``rst_n``). There is no second clock domain. The interface
specification fixes what is seen at the ports and registers, and these notes
describe how the units share that work.

Units
-----

::

                 s_axil                                        irq
                   |                                            ^
                 kd_reg <----- commit, epoch, events ---- kd_cfg
                   |                                        |
                   | table access            drain, unblock |
                   v                                        v
      s_rpt ---> kd_rpt ---> kd_alloc ---> kd_tl ---> kd_gq ---> m_gate
                  ^  |          :           ^  |        |
                  |  |      kd_fair         |  |        | cancel (cx)
                  |  v                      |  |        v
                  | kd_disc ----------------+  |   kd_tl, kd_alloc,
                  |    discovery and ranging   |   kd_rpt re-poll
                  |                            |
                  +-- re-poll entries          +--> placed windows (pw)
                  |                                 kd_ctx, kd_disc, kd_bmon
                  |
                  +-- RETIRE ------ kd_bmon <--- s_burst

      kd_ctx holds link state, tokens and the context RAMs for every unit.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - unit
     - job
   * - kd_reg
     - AXI4-Lite slave, global shadow registers and the two active banks,
       table commands, event and registration FIFOs, counters, interrupts
   * - kd_ctx
     - link state, tokens and serials in flops, link and ONU tables in two
       banks, link dynamic and window words, all RAMs of the main path
   * - kd_rpt
     - intake of REPORTs and re-polls, token and window checks, RTT update,
       bytes to quanta, polling cycle, commit hold, live bits and level-table
       requests
   * - kd_alloc
     - allocation modes, base amounts, Gmax and peak caps, level operations,
       weighted shares and carries, the per-cycle ledger, bundle candidates
   * - kd_fair
     - ordered demand table with prefix sums and the weighted max-min water
       level
   * - kd_tl
     - local time, SEI, RTT-compensated placement, shared guard, deadlines,
       lookahead hold, overlap guard, spacing bound, reclaim, time load, and
       in the framed build the frame search and split
   * - kd_gq
     - polling build only: GATE records ordered by transmit deadline,
       cancellation of late records, the ``m_gate`` output register
   * - kd_frame, kd_map
     - framed build only: the frame timer, and the window store, close queue
       and message queue behind ``m_map``
   * - kd_cfg
     - commit validation and sequencing, epoch, in-flight accounting, drain,
       ONU unblock
   * - kd_disc
     - discovery windows, registration, ranging and reranging, RTT
       measurement, deregistration
   * - kd_bmon
     - expected-window list, burst matching, misses, retirement, rogue
       detection
   * - kd_stat
     - per-link granted, used and wasted quanta, cycle time, utilization

RAMs sit behind ``kd_ram_sp`` (one port) and ``kd_ram_1r1w`` (one read and
one write port).

Build tops
----------

Both builds share every unit but the last stage. kd_core holds the shared
units and their wiring, and each top places it (``u_core``) beside its own
last stage. The tops keep their own ports and parameters and tie off the
core inputs that their last stage does not drive.

.. list-table::
   :header-rows: 1
   :widths: 16 28 56

   * - top
     - last stage
     - core setting
   * - kd_top_poll
     - kd_gq (``u_gq``)
     - ``FRAMED`` 0, ``m_mq_ready`` and ``ft_run`` low, ``msg_room`` high,
       ``ft`` zero
   * - kd_top_frame
     - kd_frame (``u_frame``), kd_map (``u_map``)
     - ``FRAMED`` 1, ``m_gq_ready`` and ``cx_valid`` low

kd_core passes ``FRAMED`` on to kd_reg, kd_tl and kd_cfg and uses it for two
selects of its own. In the framed build kd_ctx takes the link window of kd_tl
(``lw``) in place of the accepted placed window, and the reclaim input of
kd_bmon is tied low because kd_tl never reclaims there.

.. list-table::
   :header-rows: 1
   :widths: 36 14 50

   * - kd_core signal
     - dir
     - use
   * - ``now``, ``epoch``, ``ctrl_enable``, ``gp_bank0``, ``gp_bank1``
     - out
     - local time, epoch and active parameter banks
   * - ``gp_shadow``, ``commit_swap``
     - out
     - shadow parameters and the swap clock, read by kd_frame
   * - ``tl_restart``
     - out
     - time load from kd_tl, the flush of the last stage
   * - ``blocked_vec``
     - out
     - blocked ONUs, read by kd_gq
   * - ``m_gq_valid``, ``m_gq_ready``, ``m_gq_data``
     - out, in, out
     - ``KD_QG_`` records to kd_gq
   * - ``cx_valid``, ``cx_data``
     - in
     - cancellations from kd_gq
   * - ``m_mq_valid``, ``m_mq_ready``, ``m_mq_data``, ``msg_room``
     - out, in, out, in
     - ``KD_MQ_`` records to kd_map
   * - ``ft_run``, ``ft``
     - in
     - frame timer state from kd_frame, also read by kd_reg
   * - ``close_hold``, ``wr_frame``
     - out
     - kd_tl to kd_frame
   * - ``pr_valid``, ``pr_data``
     - in
     - presented GATE entries, read by kd_tl and kd_stat
   * - ``cnt_inc_last``, ``irq_deadline``
     - in
     - counter strobes and deadline interrupt of the last stage

Hierarchical paths to a shared unit run through the core instance (for
example ``u_dut.u_core.u_rpt`` in the testbench). The counter strobes of all
units are ORed into one vector, so the kd_core checker asserts in both builds
that no two units strobe the same counter in one clock.

Main pipeline
-------------

Intake
~~~~~~

kd_rpt takes one request at a time, alternating between ``s_rpt`` and the
pending re-poll entries. It reads the link configuration, ONU parameters,
dynamic word and outstanding window from kd_ctx, runs the checks of the
specification in order and converts the queue length to quanta with a 32x17
multiply split over stages. An accepted REPORT closes the link's token and
makes the link busy through ``tk_accept``. kd_rpt also keeps the served
bitmap and the 16-bit cycle number, and stamps each request with its cycle,
the new-cycle flag, its epoch and the number of active links not yet served.
REGISTER_REQ and REGISTER_ACK records pass unchanged to kd_disc.

kd_rpt has four submodules. kd_rpt_pend holds the
pending re-poll entries, kd_rpt_table the live bits and the table request
pick, kd_rpt_dec the three front stages, the decision queue, the checks and
the outcome strobes, and kd_rpt_out the back half with the request queue.
kd_rpt itself keeps the input register, the issue arbitration with the
interlock, the commit point and the polling cycle.

The input register stores ``CTRL.ENABLE`` with the record, so a REPORT is
judged on the enable of its ``s_rpt`` transfer. A REPORT taken while enabled
is issued after a fall as well. The wait of a cycle-opening REPORT for
pending re-polls applies only while the enable is 1, because re-polls are
not issued otherwise and the REPORT would block the input register until
the next rise.

The window read in front stage 1 and the serial sampled with it belong
together. When the head of the decision queue is a REPORT for an awaiting
link whose serial has moved on since that read, a window was placed in
between, and the head is not decided. kd_rpt then sends a re-read of the
link's window through the front stages ahead of every other source (it
reads only the window RAM), and front stage 3 writes the new window margins
and serial into the head entry. The head is decided in the next clock, four
clocks later than it would have been, against the window of the decision
clock. Without the re-read the choice between ``DROP_TOKEN`` and
``DROP_WINDOW`` would depend on pipeline timing.

The ranging unit writes a link's dynamic word through the auxiliary port of
kd_ctx, while kd_rpt may hold requests of that link between their read of the
word and their write-back. kd_ctx raises ``ld_aux_wait`` while such a write
waits in its slot, and kd_rpt then issues and decides nothing. kd_ctx lets the
write land only while ``ld_quiet`` shows that no request is in the front
stages or the back half, so every request that read the word before it waits
in the decision queue. The landing (``ld_aux``) replaces the RTT, valid bit
and demand of each queue entry of that link, as if the entry had read the word
after the write, and the head takes its RTT change again in one extra clock
before it is decided. A request decided before the wait began saw the link
before the ranging unit moved it to ACTIVE, so it was granted nothing. The wait
lasts at most about eight clocks and comes once per ranging.

kd_rpt also keeps the level table in kd_fair in step with the link states.
It holds a live bit per link, set by every granting request, and sends table
requests (``KD_RQ_SYNC``) as a third source beside ``s_rpt`` and the
re-polls:

* a zeroing request for every live link that is neither active nor busy,
* at a commit, one request for every live link whose entry inputs changed.

A table request reads the link's entry and dynamic word like any request but
skips the decision queue. It is pushed into the back half from front stage 3,
so its request-queue slot is promised when it is issued. It takes no token,
changes no served bit and gives no grant, and kd_alloc ends it with a
``sync_end`` pulse instead of passing it to kd_tl. The pick is a round-robin
priority search over the bit vector of links that want a table request
(kd_rpt_table), registered once, and the picked link is checked again
against the current bits in the clock of issue.

Allocation
~~~~~~~~~~

kd_alloc computes the grant for the request's mode and caps it with the
ledger, which holds the sum of the grants given in the current cycle. It
marks a grant as a bundle candidate when the previous grant it sent went to
the same ONU. Its pipeline has three parts:

* Four front stages read the parameters of the request's epoch and derive
  the limited grant, the base amount, the excess demand ``D`` and the
  reserve ``unserved * MIN_GRANT``. The last of them issues the request. Its
  level operation goes into a four-entry queue towards kd_fair, and a
  granting request goes into an eight-entry wait queue. A table request ends
  there with a ``sync_end`` pulse.
* Level results from kd_fair go into a queue as deep as the wait queue, so
  ``s_lv_ready`` never falls and a stalled kd_tl cannot lose a result. The
  head of the wait queue leaves in order when its level is there (weighted
  and tiered) or at once (limited).
* A request with a level passes four share stages (kd_alloc_share). The
  8 x 40 product ``w * L`` is formed as three 8 x 16 pieces, added with the
  carry in two steps, and compared with ``D``. A limited request skips
  these stages while they are empty, so the limited path keeps its length.
  The ledger stage follows, with ``FL_RESERVE`` as the reserve in tiered
  mode.
* In the clock after the ledger, the link's new 24-bit carry is formed from
  the share's fraction and the quanta of the share that the ledger took, and
  written back. The ledger stage passes on the cut less one, which is the
  complement of its own difference, so it needs no second subtractor. Both
  amounts are saturated at 256 TQ, where the carry is full. The carry is
  read on entry to the share stages and written at least six clocks later,
  which is safe because a link's next granting request is accepted only
  after its window is placed.

Every stage after the wait queue moves with the output handshake, and the
front stages move while the two queues have room. The carry store (256 x 24
bits) is in flops with a per-link written bit, so a carry reads as zero
until its link's first share. A START or RETIRE has a demand of zero, so its
share equals ``D`` and it clears the carry. This is how a link that is added
again starts from zero.

Timeline
~~~~~~~~

kd_tl places one window at a time. It takes ``s_disc`` from kd_disc ahead of
``s_grant`` from kd_alloc. The SEI update is a loop-carried chain, so kd_tl
spreads one placement over several clocks and accepts a new one at least
every 16 clocks. Each placed window goes to kd_ctx (which sets the link
awaiting and stores ``[S, E)``), to kd_disc and to kd_bmon on the ``pw``
bus, and its GATE record goes to kd_gq. REGISTER and DEREGISTER messages take
no window and go straight to kd_gq.

kd_bmon judges a segment against at most ``KD_BMON_JUDGE`` windows from its
cursor, so kd_tl keeps the spacing bound that makes this enough. Every
window carries the ``RX_TOLERANCE`` latched with its snapshot of ``now`` on
the ``pw`` bus (``KD_PW_TOL``), and kd_bmon judges it with that value ``T``.
We hold the reach of the last eight windows in a ring of flops with a live
bit per entry. An entry is the later of the window's own ``E + T`` and the
entry written before it, so a window placed after a lowered tolerance never
pulls the reach back below an older window's. ``E + T`` is summed in the end
step next to ``E``, and kd_tl_part sums it in the fit step for each end a part
can take, so neither decision gets an adder. The ring is kept as follows:

* the polling build writes an entry when a window is placed, the framed
  build when kd_map takes a part, both before the ``pw`` handshake,
* a time load clears every live bit in the clock in which the queued and
  unannounced windows are dropped, so the ring matches kd_bmon's list,
* a reclaim leaves the ring alone, which only makes the bound stricter,
* one entry per clock is compared with ``now`` and loses its live bit once
  it is 2^30 TQ behind, long before its difference could wrap.

The bound ``B`` is registered every clock as the oldest entry plus the
``RX_TOLERANCE`` latched with the snapshot of ``now`` plus one. It is folded
into SEI in the reach step, which also decides whether the tail still reaches
``B``, so the start step keeps its one compare against ``t + RTT_i`` and the
placement path gets no deeper. A window is written to the ring at least two
clocks before the next reach step, so ``B`` is always settled there.

SEI and the tail follow ``now`` only in idle clocks, and a request can be
taken in the very clock that reclaims the window before it. The reclaim
therefore restores the saved SEI and tail aged in its own clock, SEI no
earlier than ``now`` and the tail dropped if it ends before
``now + GATE_LEAD``, with the same compares the idle ageing uses. Without the
ageing, a run of such requests would let SEI fall behind ``now`` by the time
each was held, until its signed compares wrapped. The ageing changes no
placement. Every start is at least ``t + RTT_i``, which is not before
``now`` of the reclaim clock, so an SEI behind that ``now`` loses the
maximum either way, and the tail is dropped by the rule that forgets it in
every idle clock.

GATE queue
~~~~~~~~~~

kd_gq keeps up to 32 records (parameter ``DEPTH``) in a register array
sorted by deadline, with insertion by parallel compare and shift. The head
moves to the output register when that register is free, and a late record
is cancelled at that moment instead. A record already in the output register
always leaves, because cancelling it could not stop the MAC from sending it.
Each record entering the output register is reported to kd_tl on ``pr``,
because the follower rule depends on whether the bundle's leader has been
presented. A GATE of an ONU that ``blocked_vec`` marks is cancelled at the
same point like a late one, without the deadline interrupt.

A follower is judged by its own deadline once its own leader has been
presented, and the record's ``QG_SHOWN`` bit says so. kd_tl sets the bit
while it holds the record if it has seen the leader on ``pr``. Inside the
queue we rely on the order the timeline guarantees. A follower whose leader
has not been presented carries the leader's deadline and arrives after it,
and a leader placed between the two has been cancelled before the follower
was placed (Reclaim). When a leader leaves the head, its followers are
therefore the ones in the run of equal deadlines behind it, up to the next
live leader, and kd_gq sets their bit. Each entry keeps a tie bit (deadline
equal to the entry below), set on insertion from the compare the insertion
already makes, so the run needs no deadline compare against the head. A follower
taken in the clock its leader is presented, or in the next one before kd_tl
has seen ``pr``, is matched the same way against the head or against the
deadline of the leader just presented.

The own deadline is formed on arrival as the transmit start less the margin
of the newest leader taken. When that leader is cancelled, the margin goes
back to the leader before it, because the timeline can then follow the
older bundle again. A follower also carries its leader's link and serial,
which only the bound checker reads to judge every record by the rule on its
own.

Backpressure and loops
~~~~~~~~~~~~~~~~~~~~~~

Backpressure runs from ``m_gate`` through kd_gq, kd_tl, kd_alloc and kd_rpt
to ``s_rpt``. Anything that would close a loop back into kd_rpt
(cancellations from kd_gq, ranging done from kd_disc, unblock from kd_cfg,
retirement from kd_bmon) sets a per-link pending re-poll entry instead of
entering a queue, so it can never block its sender.

Level unit
----------

kd_fair holds the level table and finds the water level for kd_alloc. It
takes level operations on ``s_op`` (``KD_FO_``) in order and answers each
operation that has ``FO_SEARCH`` set with one record on ``m_lv``
(``KD_FL_``). Each operation writes one link's entry, then the search reads
the table as that operation left it. Only one operation touches the table
at a time, so a level never mixes two tables.

An operation passes through four parts:

* The key pipeline (4 clocks) computes the entry's key
  ``floor(D * 2^16 / w)`` as ``floor(D * R / 2^32)`` with
  ``R = ceil(2^48 / w)`` from a 256-entry constant table
  (``rtl/kd_fair_recip.v``, written by ``scripts/gen_fair_recip``). This is
  exact for every 24-bit ``D``. The product is split into six 16-bit
  products, two three-input sums and a final add. Weight 1, whose ``R``
  needs 49 bits, takes ``D * 2^16`` directly.
* The update slot compares for one clock and writes in the next clock in
  which no search still reads the table. The next operation loads in the
  clock of the write, so its compare sees the written table.
* The search (16 clocks) finds the last line under the budget.
* The divider (10 clocks) turns that line into the level while the next
  operation updates the table.

Table
~~~~~

The table has ``NLINK`` entries in flops, sorted by key with ties in any
order. Every link has exactly one entry, and a zero entry has key, demand and
weight zero. An entry holds its key (40 bits), link (8), and the inclusive
prefix sums ``PD`` (32) and ``PW`` (16) of demand and weight up to and
including it, so 24,576 flops at 256 links.

An operation removes the link's old entry and inserts the new one in one
write. In the compare clock every position compares its key with the new key
and its link with the operation's link. A log-depth prefix OR of the link
matches marks the positions at and above the old entry. From these each
position picks its new entry (its own, the one below, the one above or the
new one) and one addend per prefix sum (zero, the demand difference, less the
old demand, or plus the new demand). In the write clock each position does
one add per field. The new key and link and the addends are broadcast from
registers replicated once per 16 positions.

The base, demand and weight last written for every link are kept in a
``kd_ram_1r1w`` of 256 x 56 bits, read when the operation loads and written
in its compare clock. The RAM is not reset, so a live bit per link in flops
masks the old values of links not written since reset. The served bits, the
live base total and the unserved base total (the bases of live links whose
served bit is clear) are updated in the compare clock. The reserve of the
operation is the unserved total less the link's own base when the link is
unserved.

The table entries are kept in per-position registers and the reciprocal
table is split on the high nibble of the weight, because synthesis would
otherwise infer memories larger than the flow's memory limit.

Search
~~~~~~

With ``S = 2^16``, ``W = PW[n]`` and ``G_p = PD[p] * S + k_p * (W - PW[p])``
for the first ``p`` entries, ``G_p`` never falls with ``p`` because every key
is a floor. The level is set by the largest ``m`` with ``G_m <= X * S``.

* If the total demand is at most ``X``, the level is ``KD_LEVEL_INF``. This
  test is made on ``PD[n]`` in the first search clock.
* Otherwise the search runs four steps. Each step probes the last entry of
  three quarters of the block left by the step before and takes the quarter
  above the highest passing probe. A step takes four clocks: read (a mux over
  at most 64 positions), three 16x16 products of the key by ``W - PW``, the
  sum rounded up to whole quanta, and the compare with ``X``.
* The demand sum and remaining weight of the highest passing probe are kept
  through the steps, so ``m`` is never read back from the table.

The divider computes ``floor((X - PD[m]) * S / (W - PW[m]))`` by radix-16
restoring division, one quotient digit per clock from the 15 multiples of
the divisor. ``W - PW[m] = 0`` also gives ``KD_LEVEL_INF``. The result is
held on ``m_lv`` until it is taken.

A new operation waits at ``s_op`` while a search operation is queued ahead
of it, while the running search has more than seven clocks to go, while a
search result waits for the divider, or while three operations are queued.
Queueing inside the unit therefore adds at most two clocks to the latency.
With 16 links the search is shorter than the divide, and the divider sets
the rate.

The fullest clocks are the table compare (a 40-bit compare beside the prefix
OR), the table write (a three-way select and a 32-bit add), the compare
clock of the update slot (a three-input 32-bit add from the RAM output) and
the rounded sum of the search (a four-input 34-bit add).

Framed timeline
---------------

In the framed build kd_frame keeps the frame grid and kd_tl places each
window into it, one part at a time. kd_tl runs its usual placement up to the
commit step and then hands the window to kd_tl_part, which splits it, talks
to kd_map on ``m_mq`` and announces every part on ``pw``. kd_tl moves SEI to
each part's end plus its laser-off and guard as the part is handed to
kd_map, so that a time load carries the parts already handed over, and it
updates the tail when the last part has been announced.

Frame timer
~~~~~~~~~~~

kd_frame holds C, ``F_C``, the two lengths of the grid and the frame ``CHANGE``
from which the second length applies. The close time ``F_C - MAP_LEAD`` is
registered, and a start after an enable or a time load adds the registered sum
``MAP_LEAD + FRAME_LEN`` to ``now``. In the swap clock of a commit both are
formed from the shadow registers, which the new epoch's bank receives at the
same edge, so a close or a start in the first clock of the new epoch already
uses the new values. We offer ``close_valid`` only while ``close_hold`` is low,
and the frame closes when kd_map's ``close_ready`` is also high. A close or a
restart blocks the next close for one clock while the close time is recomputed,
so two closes are at least two clocks apart. A new ``FRAME_LEN`` is taken in a
clock without a close:

* frames after kd_tl's ``wr_frame`` get it when no change is pending, or
  when the pending change has not reached a frame holding a window,
* it waits otherwise, until C has passed ``CHANGE``,
* every frame from C on gets it at once when ``wr_frame`` is behind C,
  since no open frame holds a window then.

Parts
~~~~~

kd_tl_part keeps the write frame W (number, start and the number of parts in
it), which moves up to C when C has passed it. For each part it:

#. checks that the timer runs and that kd_map's store has room, and moves a
   start before ``F_C`` up to ``F_C`` (a follower keeps its tail's end),
#. checks W and then jumps over the frames between W and the part's frame
   in power-of-two steps, with the hold low,
#. raises ``close_hold`` and decides on that frame: the follower test, a
   full W, the fit, the split and the two no-data rules, and the discovery
   rule,
#. hands the part to kd_map and then announces it on ``pw``.

A move (full W, first part without data, discovery window) walks on to the
next frame and decides again with the hold kept up, so no close falls
between a move and the placement it leads to. A follower that fails the
frame test is started again as the leader it would have been, from step 1.
A follower moved to a SEI past the frame end also starts again from step 1
with the hold dropped, because SEI can lie several short frames ahead and a
walk there with the hold up would exceed ``KD_MAP_CLOSE_LAT``. One decision
with one move holds closes for 12 clocks.

A split part ends at ``X`` or, when its data runs out first, at
``P + h + d``. That sum is formed in the fit step beside the fit compare, and
the decision picks it or ``X`` with the same data compare that sets the
part's grant, so the end adds no adder to the decision stage.

A later part starts at the registered ``B`` when that lies past the frame end
``X``. The part before it was written to the ring when kd_map took it, and
the wait step that picks the start comes two clocks later, so ``B`` includes
that part. A part placed at ``B`` off a frame start goes through the same
no-data move as a first part, to the next frame start. Only a first part or
a full-frame move jumps to SEI.

kd_tl takes up a first part that must wait (timer stopped, store full) again
from its snapshot, as it does after a lookahead hold, so
``now + GATE_LEAD`` is taken anew. A later part waits in kd_tl_part and keeps
its start. A time load drops every part not yet announced as the last one.
The window is then placed again from scratch, and kd_map discards the parts
it already holds. A window whose last part was announced is complete, and
its link restarts through its START re-poll.

The parts go to kd_bmon and kd_disc on ``pw`` as windows of their own, with
``KD_PW_MORE`` on every part but the last. kd_ctx needs one window per link
for the REPORT check, so kd_tl drives ``lw`` with the last part, from the
first part's start to the last part's end. In the polling build ``lw`` is
the ``pw`` handshake.

Frame search
~~~~~~~~~~~~

A frame is tested in three clocks: its length is read (``LEN`` before
``CHANGE``, ``NEXT_LEN`` from it on), its end is summed and the part's start
is compared with the end. When the start lies past the frame, the search
jumps instead of stepping one frame at a time. With ``d`` the distance from
the next frame's start to the part's start and ``L`` that frame's length:

#. the jump step starts at ``L`` (one frame) and doubles while twice the
   step still fits in ``d`` and, before ``CHANGE``, in the frames left
   before it,
#. it then halves down to one frame, and each step that fits is taken, so
   ``d`` falls by the step and the frame number and start move on by the
   step's frames and length,
#. the frame reached is tested as above. When the search stopped at
   ``CHANGE`` with the start still further on, it jumps again with
   ``NEXT_LEN``.

Each jump clock has one subtract for the fit test and, in parallel, the adds
of the frame number and start, so it meets the clock of the other steps. The
step is a shifted copy of ``L``, so no multiple of a length is stored.

From the entry step to the decision, a start in W takes 8 clocks and one in
the frame after W takes 13. A start further on takes ``14 + 2g`` clocks,
where ``g`` is the number of doublings, and ``20 + 2(g0 + g1)`` when the
search jumps on from ``CHANGE`` (``g0`` and ``g1`` doublings before and
after it). With both lengths at least ``KD_FRAME_LEN_MIN`` and starts less
than ``2^31`` TQ ahead, ``g0 + g1`` is at most 39, so a search takes at most
98 clocks, within ``KD_TL_SEARCH_MAX`` (100).

The search runs with the hold low. ``wr_frame`` reports the furthest frame
that the window's tests have read, never less than W, so kd_frame cannot
change a length that the window depends on. The jumps read lengths further
on than that, so the first jump also records ``NEXT_LEN`` and ``CHANGE``, and
a test that finds them changed starts the search again from step 1 with
``wr_frame`` back at W. A frame that closes during the search has left the
grid, so the search also starts again from step 1. A committed ``FRAME_LEN``
reaches the grid at most once per commit and a frame closes at most once per
``FRAME_LEN``, so each restart happens at most once in a search.

A follower that fails the frame test or moves on to SEI is not tested again
when its search starts over. Every decision that starts the search again
therefore leaves ``wr_frame`` no lower than the frame it was made on, or C
once that frame has closed, until the part is handed over. A later part that
waits for store room picks its start again and falls back to W.

Map builder
-----------

kd_map takes the place of kd_gq in the framed build. kd_tl hands it window
parts and REGISTER and DEREGISTER records on ``s_mq``, kd_frame hands it
closes, and it sends one map per closed frame on ``m_map``.

.. list-table::
   :header-rows: 1
   :widths: 18 12 70

   * - signal
     - dir
     - use
   * - ``close_valid``, ``close_ready``, ``close_data``
     - in, out, in
     - valid/ready close of frame C (``KD_FT_NUMBER``, ``KD_FT_START``,
       ``KD_FT_LEN``), ready from registers only
   * - ``s_mq_valid``, ``s_mq_ready``, ``s_mq_data``
     - in, out, in
     - ``KD_MQ_`` records in frame order, ready low for a part while the
       store is full and for a message while the message queue is full
   * - ``msg_room``
     - out
     - the message queue has room, counting every message taken in an
       earlier clock
   * - ``flush``
     - in
     - kd_tl's ``tl_restart``
   * - ``pr_valid``, ``pr_data``
     - out
     - pulse with link, serial and data quanta of each GATE entry presented

Parts are written in arrival order into one circular store of 512 words
(``KD_MAP_STORE``), each holding the finished map entry and the part's data
quanta. Parts arrive in frame order, so the windows of the closed maps lie at
the head of the store in close order and the parts of the open frames follow
them. Writes only append and reads only take the head, so the intake and the
map being sent never wait for each other.

A header carries its map's length, and the parts of a few hundred frames can
be in the store at once. We therefore count the parts of each run of one
frame number. The run being written is kept in tail registers, a part of a
new frame pushes it into a 512-word run RAM, and the oldest run is read
ahead into head registers. A close of frame k takes the oldest run when its
number is k and no run otherwise, which gives an empty map for a frame
without parts. The read-ahead takes two clocks, and ``close_ready`` is low
meanwhile. No close can fall into the clock in which a part is taken,
because kd_tl holds ``close_hold`` high around every hand-over.

A close pushes the frame's number, start, length, window count and
``RTT_MAX + MAC_MARGIN`` of the bank active in the close clock into a queue
of four maps (``KD_MAP_CLOSE_Q``). The late deadline
``F_k - RTT_MAX - MAC_MARGIN`` is formed when the map starts, which keeps one
adder in each stage. ``close_ready`` is low while the queue is full.

When no map is in progress, the oldest waiting map starts. Its header goes
straight into the output register, and the messages taken up to that clock
are counted into it. The entries follow, first the windows read from the
store and then the messages from the 32-entry flop FIFO. The store read
takes one clock, so two skid slots sit behind the output register and a
read is issued only while the slots and the read in flight leave room. One
record leaves per clock while ``m_map_tready`` is high, and the next map
starts in the clock after the previous map's last record has left.

A record is presented when it enters the output register, and ``pr_valid``
is high in the first clock in which a GATE entry is presented. Lateness is
judged with ``now`` in the first clock in which the header is presented, and
``MAP_LATE`` and ``irq_deadline`` pulse in the clock after it. ``GATE_SENT``
and ``MAP_SENT`` pulse in the clock after the transfer.

``flush`` empties the close queue and the runs, and drops every part in the
store except the unread windows of the map in progress, which lie at the
head. The write pointer moves to just behind them. The message FIFO is kept.
A part offered in the flush clock is taken and dropped, a message is kept,
and a close is taken and dropped.

Side paths
----------

Ranging
~~~~~~~

A commit moves an enabled FREE link to RANGING in kd_ctx. kd_disc serves
RANGING links one at a time, lowest index first. It sends a REGISTER message
and then a ranging window on ``s_disc``, watches ``pw`` for the window's
placement, and checks the REGISTER_ACK that kd_rpt forwards. A valid answer
writes the RTT into the dynamic word, moves the link to ACTIVE and sets a
START re-poll. kd_ctx answers that write like a read, late when the main path
keeps the dynamic RAM busy, so kd_disc_range holds the ``dsc_aux`` port until
the answer has come and only then moves the link to ACTIVE. Neither its next
read nor a drain's read can then take the write's answer. Failed attempts
retry after an LFSR backoff. A QUARANTINED link joins the same queue once it
holds no token, no busy request and no pending re-poll. kd_disc then writes
it to RANGING, naming QUARANTINED as the old state, and ranges it like a new
link.

The ranging request carries the values of its attempt. In the clock in which
kd_tl takes the REGISTER record, kd_disc copies ``RTT_MIN``, ``RTT_MAX``,
``RTT_MAX - RTT_MIN``, ``RX_TOLERANCE`` and ``MISS_TIMEOUT`` into registers
of the attempt. The ranging request is built from these copies and from the
ONU word, so kd_tl needs no parameter of its own for the window size, and
the ACK check and the time-out use the same copies. We chose this over
keeping the request on the old bank, because the old bank would have to stay
intact for as long as the ranging GATE waits in kd_tl, which would hold back
table writes in kd_ctx.

The ONU word is read from the active bank before the REGISTER record is
offered. Any ``commit_swap`` from the grant of that read on marks the word
stale. A word found stale when it returns is read again at once, before the
record is offered. A word that goes stale while the record waits for kd_tl is
read again after kd_tl takes the record. From the first stale clock in that
wait until the second read returns, kd_disc raises ``swap_defer`` and kd_cfg
lands no commit, so the word always belongs to the epoch of the take. The
defer is driven from registers only. We kept the first read ahead of the
record so that a commit is held only when one has already landed during the
record's wait.

The REGISTER_ACK check takes two stages. kd_disc_rec passes the ACK's
timestamp beside its receive time and ``m``. When the window appears on
``pw``, kd_disc_range stores ``S - RTT_MIN``, ``E - RTT_MIN`` and
``E + RX_TOLERANCE``, one adder each. The first stage compares the timestamp
with the first two and the receive time with the third, by the sign of each
difference, and the second stage checks ``m`` and decides. An ACK stamped
outside ``[S - RTT_MIN, E - RTT_MIN]`` answers an earlier window and is
dropped without effect. With the timestamp inside and ``m`` at least
``RTT_MIN`` the receive time cannot lie before ``S``, so ``S`` is not
compared.

The attempts run in kd_disc_range. kd_disc keeps the discovery schedule, the
record intake, the deregistration of drained links, the LFSR and the sharing
of the ``dgrant`` and ``dsc_aux`` ports between them.

Discovery
~~~~~~~~~

kd_disc_win keeps the discovery schedule. The due time is the last request
time plus the period times a factor of 1, or of 2 to 5 after a collision,
and it is built in a three-stage pipeline, so every change to its inputs (a
request, a collision, a commit, a time load) masks the compare for four
clocks. A time load sets the last request time to the new ``now``, so no due
time is left on the old timeline. A due request takes the ``dgrant`` port
ahead of a DEREGISTER and of ranging, with its fields frozen until kd_tl
takes it. kd_tl gives a discovery window the placement ``now`` as its
deadline, and kd_gq never cancels it.

kd_disc_win also keeps a table of the ``KD_DISC_OPEN`` (8) discovery windows
whose REGISTER_REQs can still arrive. A discovery window on ``pw`` is written
one clock later into the lowest free entry with ``S``, ``E + RX_TOLERANCE`` and
``E + RX_TOLERANCE + RTT_MAX``, each sum in its own stage. Both are the values
kd_tl latched in the placement clock. The tolerance is the record's own
(``KD_PW_TOL``), and ``RTT_MAX`` comes beside the record on ``pw_rtt_max``,
because ``pw`` takes the record several clocks after the placement and a commit
can land in between. ``RTT_MAX`` is kept out of ``KD_PW_`` because only this
table reads it and kd_bmon stores every record in its list. Every entry
compares its expiry with ``now`` and leaves two clocks after ``now`` passes it.
A time load clears the table, and a window written in the same clock wins. A
request holds an entry from its start until its window is written
(``pending_reg``, at most two: one in kd_tl and one offered), and a request
starts only while the entries and the pending requests leave one free. A placed
window therefore always finds an entry.

kd_disc_rec sends the receive time of a REGISTER_REQ to the table in the
clock after its transfer. Each entry compares it with its two bounds, one
subtraction each, and registers the hit. kd_disc_rec ORs the eight hits in
the next clock and decides the push or the drop there, with the
negative-RTT check of the first clock taking precedence.

kd_disc and kd_rpt share the ``DROP_WINDOW`` and ``DROP_MALF`` counters.
kd_disc_rec keeps a small count of owed drops for each and emits one only in
a clock in which kd_rpt's strobe for that counter is low.

Commit and drain
~~~~~~~~~~~~~~~~

kd_cfg validates the shadow set through its own kd_ctx port, then asks kd_rpt
for a cycle boundary (``commit_req``). kd_rpt holds the first request that
would open a new cycle and raises ``commit_hold``. kd_cfg swaps when no
request of the previous epoch is left and kd_disc raises no ``swap_defer``,
then releases the held request, which is checked again against the new
state. The sequence is given under Epochs and banks.

A link disabled by a commit enters DRAINING. Its REPORT or re-poll closes the
token without a grant. kd_cfg looks for a DRAINING link with no token, no
busy request and no pending re-poll and offers it to kd_disc on ``drain``.
kd_disc takes it only while ``CTRL.ENABLE`` is 1 and its ``dgrant`` port is
free. In the clock of the take kd_cfg sets the link FREE and queues a
DRAIN_DONE event, and kd_disc then reads the link's ONU and LLID for the
DEREGISTER record. kd_disc raises ``swap_defer`` from the clock after the
take until that read returns, because a commit checked against the FREE
link may give it another ONU or LLID. A swap decided in the clock of the
take still lands in the next one, which is safe because that commit was
checked while the link was DRAINING. The request is checked against the
link's vectors in every clock it is offered and is withdrawn in a swap
clock, where the commit transitions own the state, and when the link no
longer drains, for instance while the START re-poll of a rise of
``CTRL.ENABLE`` waits for it. kd_disc latches nothing from a request it has
not taken.

Table commands
~~~~~~~~~~~~~~

kd_reg_tbl runs ``LINK_CMD`` and ``ONU_CMD`` on one engine through kd_reg's
own kd_ctx port, and takes a waiting link command first. A read command
loads the staging words and snapshots the link's state, serial, awaiting,
busy and bank bits from the kd_ctx vectors and its dynamic word from the RAM,
so the fields of one read come from clocks a few apart.

Re-polls
~~~~~~~~

kd_rpt_pend keeps two pending entries per link, a window entry (RETIRE or
CANCEL with its serial) and a START bit. A RETIRE or CANCEL is compared with
the link's awaiting bit and serial as it arrives and is stored only when it
names the outstanding window, because a stale one would overwrite the live
entry of a later window. CANCEL comes from kd_gq and RETIRE from kd_bmon.
START comes from kd_disc (link ranged), kd_cfg (ONU unblock, every link at
once), kd_tl (time load) and a 0 to 1 change of ``CTRL.ENABLE``. The
acceptance rule drops entries that no longer apply, which is why a broadcast
START is safe. The pick is round-robin over the links with an entry, and the
window entry of a link goes ahead of its START.

Time load
~~~~~~~~~

``mpcp_load`` makes kd_tl forget the tail and pulse ``tl_restart``. SEI keeps
its distance ahead of ``now``. The distance is taken in the load clock (zero
when SEI is behind) and added to the loaded time in the next, so the two
adds sit in separate stages. A second load in that next clock keeps the
distance already taken. The pulse clears every awaiting token in kd_ctx,
flushes kd_gq except the presented record, empties the kd_bmon list and sets
a START entry for every link in kd_rpt.

Burst monitoring
~~~~~~~~~~~~~~~~

kd_bmon keeps the expected windows in a FIFO of 512 entries in one
``kd_ram_1r1w``. It holds nine entries in flops: the head, which retires,
and a cache of the ``KD_BMON_JUDGE`` (8) windows from the cursor on, against
which segments are judged. Segments arrive in receive order, so the cursor
only moves forward. It passes every window whose ``E + T`` lies before the
segment start, and the segment is then judged in parallel against the first
two cache slots and every further slot whose span ``[S - T, E + T]`` holds
the segment start. ``T`` is the tolerance each entry carries from its
placement, so a commit that changes ``RX_TOLERANCE`` does not change how the
windows already in the list are judged. The first
own window on time wins, else the first own window. The rogue test looks for
an overlapped window of the segment's ONU, and a discovery window never
counts as one, because its ONU field of 0 names no ONU. No loop searches the
RAM. One read per clock refills the lowest cache slot that lost its entry,
then the head, and when the cursor advances the cache shifts down by one
slot instead of reading.

A judgement takes about eight clocks: a cursor compare and step for each
window passed (two more when the top slot must be read after a step), one
clock each for the differences against ``S`` and ``E``, the tolerance
compares and the outcome, and one for the actions. The head's age
``now - E`` is registered every clock and compared with ``MISS_TIMEOUT`` in
the next, and a due head retires between two segments. At 256 links with
one REPORT every 32 clocks a segment arrives every 16 clocks at most on
average, and the unit handles one every 10 clocks or so, including the
retirements.

The matched and cancelled flags live in two 512-bit flop vectors indexed by
list slot, and are cleared when the slot is written. A cancellation finds
its slot through a 256-entry tag RAM, written at every push with the link's
list position, serial and type. Discovery windows are not tagged, because
they share link 0 and are never cancelled. When kd_tl reclaims its last
window it pulses ``rc``, and kd_bmon drops the tail entry wherever it is
held, including a read still in flight.

The list entry keeps each window's grant and more flag. A matched GATE
window sends ``min(U, G)`` used and the rest wasted on ``us`` with the
action, both from one subtraction, and an unmatched GATE window that retires
sends its whole grant as wasted. A part with the more flag retires without a
RETIRE re-poll but still counts a miss when unmatched.

After a time load, kd_bmon keeps the start of the first window placed since
the load. A segment that would be judged rogue and starts before that
window, or arrives before any window was placed, is ignored, and the watch
ends with the first segment that starts at or after it.

Misses are counted in 256 8-bit flop counters, held at zero while the link
is not ACTIVE. A miss past ``MISS_LIMIT`` writes QUARANTINED through kd_ctx's
burst-monitor state port, and the count, event and interrupt follow only
when kd_ctx reports that the write was taken. A decoded rogue source is
mapped to its ONU through ``onu_vec``, which kd_ctx already keeps in flops
for the blocked copies, so the rare path needs no RAM read. Events go
through a four-entry queue, and a segment or retirement starts only while
the queue has room for every event the operations in flight can raise.

Statistics
~~~~~~~~~~

kd_stat keeps its counters in two banks split by writer, granted amounts
from ``pr`` in one and used and wasted amounts from ``us`` in the other.
Each clock forms one slot per bank from the update that arrives and the
snapshot or CNT_CLEAR that arrives, in that order, so nothing is queued. A
slot takes three clocks: the RAM reads, a register stage, then the
saturating add and the write. The update and the snapshot read different
copies of the bank RAM, which take the same writes. A slot behind takes the
sum of the slot ahead straight from the add stage when they share a link,
and the RAM wrapper's write bypass covers the slot two behind, so
back-to-back updates of one link need no stall. 256 flop valid bits sit
beside each bank. A word whose bit is clear reads as zero, so CNT_CLEAR
clears every link in one clock and no RAM word is read before it is
written.

An update is in its RAM word three clocks after the event that causes it,
and a snapshot is answered in the same slot, so BUSY stays high for four
clocks. The price is the second RAM copy in each bank. With one copy and the
snapshot queued behind the updates, a run of presentations at one per clock,
as kd_gq sends after a MAC stall, would push updates past ``KD_STAT_LAT``
whenever software reads snapshots during the run.

kd_rpt pulses ``cycle_open`` in the clock after it decides a request that
opens a cycle, including a held request that its re-check drains or drops,
and kd_stat takes the ``now`` of the decision clock from a register. The
difference to the previous opening is registered and then compared with the
minimum and maximum in the next clock. A time load, CNT_CLEAR or a rise of
``CTRL.ENABLE`` drops the previous opening time.

The utilization interval keeps its end time, not its start, and both of its
sums are taken from ``us`` (used plus wasted, and used). The record is
registered before the sums, so reaching the end is registered, acted on two
clocks later and masked meanwhile. The compare, the add of used and wasted
and the 32-bit saturating sums then sit in different stages, and an amount
still counts in the interval in which it arrived. kd_reg holds ``STAT_CMD``,
the snapshot words and ``UTIL_INTERVAL`` in kd_reg_stat, and reads the cycle
and utilization figures from kd_stat.

Inter-unit buses
----------------

Record buses carry one record per transfer, with fields named by the macro
prefix in ``rtl/kd_defs.vh``. "valid/ready" means the record is held stable
until the transfer, as on AXI4-Stream. A "pulse" has no ready and must be
taken in the clock it is valid.

.. list-table::
   :header-rows: 1
   :widths: 18 12 24 12 34

   * - bus
     - from
     - to
     - format
     - handshake
   * - ``s_rpt``
     - MAC
     - kd_rpt
     - ``KD_R_``
     - AXI4-Stream
   * - ``drec``
     - kd_rpt
     - kd_disc
     - ``KD_R_``
     - valid/ready
   * - ``req``
     - kd_rpt
     - kd_alloc
     - ``KD_RQ_``
     - valid/ready
   * - ``fair_op``
     - kd_alloc
     - kd_fair
     - ``KD_FO_``
     - valid/ready, one per request
   * - ``fair_lv``
     - kd_fair
     - kd_alloc
     - ``KD_FL_``
     - valid/ready, one per operation with ``FO_SEARCH``, in order
   * - ``grant``
     - kd_alloc
     - kd_tl
     - ``KD_GR_``
     - valid/ready
   * - ``dgrant``
     - kd_disc
     - kd_tl
     - ``KD_GR_``
     - valid/ready, served ahead of ``grant``
   * - ``qg``
     - kd_tl
     - kd_gq
     - ``KD_QG_``
     - valid/ready, ready low when kd_gq is full
   * - ``pw``
     - kd_tl
     - kd_ctx, kd_disc, kd_bmon
     - ``KD_PW_``, and ``pw_rtt_max`` to kd_disc
     - valid with ``pw_ready``, low while the kd_bmon list is full
   * - ``cx``
     - kd_gq
     - kd_tl, kd_alloc, kd_rpt, kd_bmon
     - ``KD_CX_``
     - pulse
   * - ``rc``
     - kd_tl
     - kd_bmon
     - ``KD_CX_``
     - pulse, one clock after the reclaim
   * - ``pr``
     - kd_gq
     - kd_tl, kd_stat
     - ``KD_PR_``
     - pulse
   * - ``m_gate``
     - kd_gq
     - MAC
     - ``KD_G_``
     - AXI4-Stream
   * - ``s_burst``
     - MAC
     - kd_bmon
     - ``KD_B_``
     - AXI4-Stream
   * - ``rp_retire``
     - kd_bmon
     - kd_rpt
     - link index and serial
     - pulse
   * - ``disc_coll``
     - kd_bmon
     - kd_disc
     - none
     - pulse
   * - ``us``
     - kd_bmon
     - kd_stat
     - ``KD_US_``
     - pulse, at most one per clock
   * - ``block``
     - kd_bmon
     - kd_ctx
     - ONU index
     - pulse
   * - ``rd_lc``, ``rd_op``, ``rd_ld``, ``rd_lw``
     - kd_rpt
     - kd_ctx
     - ``KD_LC_``, ``KD_OP_``, ``KD_LD_``, ``KD_LW_``
     - fixed latency ``KD_CTX_RD_LAT`` (2 clocks), never stalled
   * - ``wr_ld``, ``tk_accept``
     - kd_rpt
     - kd_ctx
     - ``KD_LD_``
     - pulse
   * - ``ld_aux``, ``ld_aux_wait``, ``ld_quiet``
     - kd_ctx, kd_rpt
     - kd_rpt, kd_ctx
     - link index and ``KD_LD_``
     - pulse when an auxiliary write of the dynamic word lands, level while
       one waits, and level back from kd_rpt, see Intake
   * - ``*_st_wr``
     - kd_rpt, kd_bmon, kd_disc, kd_cfg
     - kd_ctx
     - ``KD_ST_``
     - pulse with the expected old state, and ``bmn_st_taken`` back to
       kd_bmon
   * - ``*_aux``
     - kd_reg, kd_cfg, kd_disc
     - kd_ctx
     - ``KD_TGT_`` and the word formats
     - valid/ready request, one ``rvalid`` answer per request (writes
       included), in order
   * - ``evt``
     - kd_rpt, kd_disc, kd_cfg, kd_tl, kd_bmon
     - kd_reg
     - ``KD_EV_``
     - valid/ready, round-robin
   * - ``regf``
     - kd_disc
     - kd_reg
     - MAC 47:0, RTT 63:48, receive time 95:64
     - pulse, dropped and counted when the FIFO is full
   * - ``rp_start``, ``rp_start_all``
     - kd_disc, kd_cfg
     - kd_rpt
     - link index
     - pulse
   * - ``drain``
     - kd_cfg
     - kd_disc
     - link index
     - valid/ready, withdrawn without a transfer when the link no longer
       drains or in a swap clock
   * - ``commit_req``, ``commit_hold``, ``commit_release``, ``commit_swap``
     - kd_cfg, kd_rpt
     - kd_rpt, kd_cfg, kd_ctx, kd_reg, kd_disc
     - none
     - level and pulse, see Epochs and banks
   * - ``swap_defer``
     - kd_disc
     - kd_cfg
     - none
     - level, see Ranging and Commit and drain
   * - ``rq_start``, ``rq_end``, ``sync_end``
     - kd_rpt, kd_tl, kd_alloc
     - kd_cfg
     - epoch
     - pulse, one start per request, one end per grant placed or table
       request ended, both ends may come in one clock
   * - ``rederive_busy``
     - kd_rpt
     - kd_cfg
     - none
     - level, commit re-derivation in progress
   * - ``cnt_inc``, ``irq_set``
     - every unit
     - kd_reg
     - ``KD_C_``, ``KD_IRQ_``
     - one-clock strobe per event
   * - ``snap``
     - kd_reg
     - kd_stat
     - link index and clear bit, answered by ``snap_done`` with
       ``KD_STAT_W`` bits
     - pulse, one outstanding
   * - ``cnt_clear``, ``util_write``
     - kd_reg
     - kd_stat
     - ``util_interval`` level
     - pulse
   * - ``cycle_open``
     - kd_rpt
     - kd_stat
     - none
     - pulse, one clock after the opening decision

Global parameters reach every unit as three flat vectors (``gp_shadow``,
``gp_bank0``, ``gp_bank1``), one 32-bit slot per parameter, read with
``KD_GP``. The link vectors from kd_ctx (``st_vec``, ``active_vec``,
``await_vec``, ``busy_vec``, ``serial_vec``, ``blocked_vec``, ``onu_vec``
and the bank bits) are plain levels.

Memories
--------

Every array over ``KD_RAM_FLOP_BITS`` (4,096) bits maps to ASAP7 fakeram
macros when ``KD_ASAP7`` is defined. Those macros have one port and no write
mask, so every partial update is a read-modify-write in the unit that owns
the RAM. We split the RAMs by writer so that no two main-path stages share a
one-port RAM. The main path has fixed priority on every RAM it uses, and the
auxiliary clients (software table commands, commit validation, ranging) wait
a few clocks.

.. list-table::
   :header-rows: 1
   :widths: 20 10 20 18 32

   * - memory
     - owner
     - size (bits)
     - ports
     - written by
   * - link configuration
     - kd_ctx
     - 2 banks x 256 x 128
     - one port per bank
     - software through kd_reg, into the shadow bank
   * - ONU parameters
     - kd_ctx
     - 2 banks x 128 x 80
     - one port per bank
     - software through kd_reg, into the shadow bank
   * - link dynamic (RTT, last demand)
     - kd_ctx
     - 256 x 48
     - one port
     - kd_rpt on an accepted REPORT and on a RETIRE or START that goes to
       allocation, kd_disc after ranging
   * - link window (S, E)
     - kd_ctx
     - 256 x 64
     - one read, one write
     - kd_tl on placement (``pw``), read by kd_rpt
   * - GATE queue
     - kd_gq
     - 32 x 179 flops
     - register array
     - kd_tl
   * - share carries
     - kd_alloc
     - 256 x 24 flops
     - register array
     - kd_alloc, after the ledger for every share
   * - operation, wait and level queues
     - kd_alloc
     - 4 x 91, 8 x 274 and 8 x 72 flops
     - register arrays
     - kd_alloc, kd_fair
   * - event and registration FIFOs
     - kd_reg
     - 32 x 32 and 16 x 96 flops
     - register arrays
     - event sources, kd_disc
   * - level table
     - kd_fair
     - 256 x 96 flops
     - parallel compare
     - kd_fair
   * - level per-link store
     - kd_fair
     - 256 x 56
     - one read, one write
     - kd_fair
   * - expected windows
     - kd_bmon
     - 512 x 133
     - one read, one write
     - kd_tl placements (``pw``)
   * - window tags
     - kd_bmon
     - 256 x 22
     - one read, one write
     - kd_tl placements, read by cancellations
   * - granted counters
     - kd_stat
     - 2 copies x 256 x 48
     - one read, one write per copy
     - kd_stat, from ``pr``
   * - used and wasted counters
     - kd_stat
     - 2 copies x 256 x 96
     - one read, one write per copy
     - kd_stat, from ``us``
   * - window store
     - kd_map
     - 512 x 152
     - one read, one write
     - kd_tl parts (``s_mq``), read by the map being sent
   * - frame runs
     - kd_map
     - 512 x 42
     - one read, one write
     - kd_map, one word per run of parts of one frame

RAM contents are undefined after reset. Software writes a link's entry and
its ONU's entry before enabling the link, and the hardware writes every
dynamic and window word before it reads it.

Epochs and banks
----------------

Software writes shadow copies only. A commit must never produce a grant
computed from a mix of old and new values, and it must not drain the
pipeline, because a drain of about 46 clocks would break the latency target.
We therefore tag every request with the epoch in which kd_rpt accepted it and
let each stage pick its values by that tag.

* Global parameters have a shadow register set and two active banks. Bank
  ``epoch[0]`` is the active one, and a stage reads the bank named by bit 0
  of its request's epoch.
* Each link and ONU entry has two RAM copies, an active-bank bit, a dirty bit
  and a flipped bit in flops. A table write goes to the non-active copy and
  sets the dirty bit.
* At the swap every dirty entry flips its bank bit, ``flipped`` takes the
  old ``dirty`` and ``dirty`` clears. The shadow globals are copied into the
  bank of the new epoch, and the epoch increments, all in one clock.
* A request of the previous epoch reads through ``rd_lc_old`` and
  ``rd_op_old``, which select bank ``bank ^ flipped`` for the entry.

Because one bit of epoch selects the bank, at most two epochs may be alive.
kd_cfg counts requests per epoch between ``rq_start`` (kd_rpt) and
``rq_end`` (kd_tl placement) and raises ``old_inflight`` while any request
of the previous epoch remains. A swap waits for ``old_inflight`` to fall, and
table writes from software wait as well, because the old values share the
entry's memory. A GATE record already in kd_gq keeps its placement and is
sent as usual.

The commit sequence is:

#. Software writes ``COMMIT``. kd_cfg checks the shadow set in the order of
   the specification. A failure sets the error status and cause and changes
   nothing active.
#. kd_cfg raises ``commit_req``. kd_rpt holds the next request that would
   open a polling cycle, or reports an idle intake while no link is active
   or ``CTRL.ENABLE`` is 0, and raises ``commit_hold``.
#. With ``commit_hold`` high and ``old_inflight`` low, kd_cfg pulses
   ``commit_swap``. kd_ctx applies the commit's state changes in the same
   step (FREE and enabled goes to RANGING, not FREE and disabled goes to
   DRAINING).
#. In the swap clock kd_rpt marks every live link whose bit is set in
   ``rekey_vec``. kd_cfg_check fills that vector during validation. For every
   link that is not FREE it reads the shadow and the active entry, and it
   compares the weight, the enable bit, the effective ``F``, ``A`` and ``P``
   and the part of ``MIN_GRANT`` that can set the base, under the shadow and
   the active globals. kd_rpt sends a table request for each marked link
   and holds ``rederive_busy`` until the last one has left front stage 3.
   kd_cfg waits for ``rederive_busy`` to fall.
#. kd_cfg pulses ``commit_release`` and kd_rpt checks the held request again
   against the new state. After an idle hold kd_rpt sets ``cycle_due_reg`` if
   any served bit is set, so the next granted request opens a cycle and the
   ledger starts from the new ``B``.

In weighted and tiered mode (of the new epoch) the table requests go ahead
of every other source, and the held request waits for ``commit_release``.
In limited mode no request reads a level, so kd_rpt releases the held
request, or ends an idle hold, in the clock after the swap, when
``commit_req`` has fallen and the epoch has moved on. The table requests
then take their turn with REPORTs and re-polls and check their link against
every slot like any other request, so a table request and a REPORT for one
link reach kd_alloc in issue order and the level table stays right for a
later change of mode.

Outside limited mode a re-derivation request may pass a request of its own link
that waits behind the held request. That request has not been decided, has not
touched the token or the dynamic word, and is decided only after the release,
so it still reaches kd_alloc after the table request. The re-derivation
therefore checks its link only against the back-half stages and the other table
requests in the front stages. Every other request keeps the rule of one request
per link between the table reads and the dynamic word write.

The table requests cannot start before the swap, because requests of the old
epoch ahead of the held request may still be in the level table and the new
values can be read only after the swap. Only the choice of links, made during
validation, overlaps the wait for the cycle boundary, so the first table
request leaves in the second clock after the swap.

In normal traffic a commit lands at the first cycle boundary after
validation, well within the two polling cycles that the requirements allow.
The price is the hold of the commit-point request while kd_fair takes the
re-derivations, about 3.4 clocks per changed link, which misses the
REPORT-to-GATE target for commits that change more than about six links.

Latency budget
--------------

At 333 MHz a clock is 3.0 ns. At the slow corner a 32-bit add takes about
1.1 ns and a 16x16 multiply about 1.5 ns, so each stage holds at most one
32-bit add and compare, or one half of a 16x16 multiply. Wider multiplies are
split over two stages, and no loop searches a RAM. The budget below was set
for weighted mode and holds the REPORT-to-GATE target of 96 clocks.

=================================  ================  ======================
unit                               latency (clocks)  new operation at least
=================================  ================  ======================
kd_rpt, record to request          12                every 16 clocks
kd_alloc, besides kd_fair          12                every 16 clocks
kd_fair, update and level          36                every 18 clocks
kd_tl                              12                every 16 clocks
kd_gq to ``m_gate``                6                 every 16 clocks
margin                             18
total, REPORT to GATE              96
=================================  ================  ======================

The requirement is one REPORT every 32 clocks, so the units that take a new
operation every 16 clocks have a factor of 2 in hand. kd_fair takes a new
operation 16 to 18 clocks after a search operation, as measured by its
bench. The specification bounds the level table at one granting request
every 24 clocks (Latency and throughput), and that bound is what the bench
checks. kd_fair therefore has a factor of 1.33 (32/24) in hand at the
specified bound and of 1.78 (32/18) as built. It runs one operation at a
time (update, then a multiway search of about 16 clocks), and its one divide
per operation overlaps the next update. Fan-out from kd_fair to its 256
entries is registered and replicated. In limited mode the grant does not
wait for kd_fair, so the path is shorter than the table shows.

Physical design
---------------

The block goes through the ASAP7 OpenROAD flow from one configuration
(``syn/config.mk``) and one SDC (``syn/constraints.sdc``). The clock is
3.0 ns with 60 ps of setup and 15 ps of hold uncertainty. Every input and
output has a maximum delay of 30% of the clock and a separate minimum delay
(150 ps on inputs, -50 ps on outputs). The minimum input delay holds the
clock-to-output time and the clock insertion delay of the launching flop,
because with the clock-to-output time alone the hold repair of
input-to-register paths runs into the resizer's buffer limit. Before
placement ``rst_n`` reaches every flop on one unbuffered net, so reset paths
are left out of timing until the floorplan step has buffered them, and
synthesis figures time data pins only. Setup is timed at the slow corner
(WC) and hold at the fast corner (BC).

Synthesis
~~~~~~~~~

``make synth`` synthesizes one top at full size (256 links, 128 ONUs) and
times it at the slow corner before placement. The figures below are from RTL
before the frame-timer start sum, the placement-clock ``RTT_MAX`` of
discovery windows, the reclaim ageing and the write-frame floor of
kd_tl_part, which add a few registers and multiplexers to kd_frame and kd_tl. Cells are standard cells
without the RAM macros, and the area is that of cells and macros together.

.. list-table::
   :header-rows: 1

   * - figure (``make synth``, ``make synth SYN_TOP=kd_top_frame``)
     - kd_top_poll
     - kd_top_frame
   * - cells
     - 807,878
     - 761,993
   * - RAM macros
     - 44
     - 58
   * - area (um2)
     - 113,037.1 (macros 13,382.7)
     - 111,280.7 (macros 17,315.2)
   * - worst setup slack (ps)
     - 500.8, ``mpcp_load`` to kd_stat's utilization end register
     - 555.6, ``mpcp_load`` to kd_stat's utilization end register
   * - register to register (ps)
     - 961.6, kd_bmon's list tail to its collision register
     - 770.5, kd_fair's slot operation to its table source register
   * - to an output (ps)
     - 845.4, ``mpcp_load`` to ``s_burst_tready``
     - 895.7, ``mpcp_load`` to ``s_burst_tready``
   * - CPU time and peak memory
     - 2,825 s, 3.2 GB
     - 2,461 s, 3.0 GB

The flow flattens the design, so unit sizes come from
``make synth SYN_TOP=<unit>``, which synthesizes one unit alone at full size
with its default parameters. The kd_rpt, kd_tl, kd_ctx, kd_alloc, kd_gq, kd_disc
and kd_bmon rows are from the present RTL, and the other rows from RTL of their units before the last read-through, which
changed comments, names and a few dead signals. The kd_frame row also predates the start sum taken from the
shadow registers in the swap clock. kd_tl is synthesized with ``FRAMED`` at 0, and kd_fair with
its submodules kept (``SYN_HIER=1``).

==========  ========  ======  ==========  ========================
unit        cells     macros  area (um2)  worst setup slack (ns)
==========  ========  ======  ==========  ========================
kd_reg        43,503       0       5,523  +0.660
kd_ctx        83,495      16      16,964  +0.411
kd_rpt        76,273       0       9,026  +0.496
kd_fair      438,686       2      50,854  +1.031
kd_alloc      67,274       0       9,588  +0.851
kd_tl         19,231       0       2,523  +0.890
kd_gq         53,881       0       7,432  +0.969
kd_map        16,891      16       6,658  +0.867
kd_frame       2,793       0         356  +0.732
kd_disc       16,876       0       2,215  +0.376
kd_bmon       57,270      14      10,966  +0.750
kd_cfg        12,717       0       1,610  +0.514
kd_stat       12,498      12       4,988  +1.158
==========  ========  ======  ==========  ========================

No endpoint fails at 3.0 ns in either build or in any unit. The worst path of
every unit alone runs from an input, because the SDC gives each port 30% of
the clock. Inside the block most of these ports meet registers of the
neighbouring unit, so the unit figures are a lower bound. The epoch field of
kd_disc's own records comes from a register, so that ``epoch`` does not run
through kd_disc to its outputs. This is safe because kd_tl takes the bank of
``s_disc`` requests from its own ``epoch`` input. The register holds while a
record waits for kd_tl, so a commit that lands during the wait leaves the
offered record unchanged.

kd_fair is the largest unit. With its submodules kept
(``make synth SYN_TOP=kd_fair SYN_HIER=1``) the cells fall as follows:

.. list-table::
   :header-rows: 1

   * - module
     - cells
     - flops
     - area (um2)
   * - kd_fair_table
     - 352,330
     - 25,747
     - 41,501
   * - kd_fair_search
     - 65,510
     - 1,143
     - 6,181
   * - kd_fair, own logic
     - 14,568
     - 1,332
     - 1,878
   * - kd_fair_div
     - 3,352
     - 232
     - 429
   * - kd_fair_recip
     - 2,472
     - 0
     - 246
   * - level store (``kd_ram_1r1w``, two register-file macros)
     - 456
     - 58
     - 607

The table holds 80% of the cells, 1,376 per position, of which 100 are
flops. Mapping each operator of one position alone with the same liberty
files and ABC script gives these shares of a position:

* the four-way entry select (96 bits) and the three-way prefix-sum source
  select (48 bits), 736 and 261 cells, about two thirds,
* the 32-bit and the 16-bit prefix-sum adders, 222 and 116 cells, about a
  fifth,
* the 40-bit key compare and the 8-bit link compare, 159 and 10 cells,
  about a tenth.

The operators add up to 1,504 cells, 18% more than the 1,276 logic cells per
position, so we read them as shares. In kd_fair_search the probe
multiplexers (a 64-way, a 16-way and a 4-way select of 89-bit table words
per probe) map to 15,533 cells per probe, 46,600 for the three probes. Its
six 16 x 16 and three 8 x 16 products take about 1,500 cells per 16 x 16
product, and with the multiplexers they account for most of the module.

Layout
~~~~~~

``make pnr`` lays out each unit on its own, because the whole design is far
past 40,000 cells. The link-sized units run at the reduced parameters of
``syn/synth.mk``, where a unit can also add defines (``PNR_DEFINES_<unit>``)
and vertical pin layers (``PNR_PINS_VER_<unit>``). A unit passes when every
net is routed, the router reports no DRC violation, and setup and hold slack
are non-negative at both corners with the SDC's port delays.
``syn/report.tcl`` writes these figures with the cells and area of each run,
and fails when one of them cannot be read. ``make pnr`` fails when any unit
fails.

Many units are narrow in logic and wide in ports (kd_cfg at 128 links has
2,805 pins on 1,270 um2 of cells). The pre-floorplan step
(``syn/pre_floorplan.tcl``) enlarges the core of such a unit until its edges
give every pin four tracks and a quarter more to spare. At the placer's
default spacing of two tracks, wide buses gathered at the edge next to their
logic and did not route. Pins go on M4 at the left and right edges and on M5
and M7 at the top and bottom. M6 is not used, because its power stripes end
in pins at the core edge and the pin placer does not avoid them. kd_disc,
kd_tl and kd_rpt also take vertical pins on M3, which cuts the core side of
a pin-limited unit by a third. A unit whose logic sets the core keeps 40%
utilization.

Most detailed-route violations on ASAP7 sit on M2 (end-of-line keep-out,
spacing), where the global router first puts long horizontal runs while M4
to M7 stay under 12% used. ``syn/pre_global_route.tcl`` therefore offers the
global router a fifth of the M2 tracks (``KD_M2_ADJUSTMENT`` 0.8 against the
platform's 0.25), so long runs go to M4 and M2 is left to pin access. On the
same kd_map placement this cut the violations after the first iteration from
3,445 to 2,616 and the route then converged to zero. Hold is repaired with a
25 ps margin (``HOLD_SLACK_MARGIN``), because the clock pin of a RAM macro
arrives late and its hold time is 50 ps, and repair without margin on
estimated wiring left kd_map 12 ps short at BC after routing. kd_frame and
kd_cfg, first laid out without either setting, pass with both.

kd_ctx has its six RAM tiles placed by hand in two rows
(``syn/kd_ctx_macros.tcl``) and its clock pin fixed at the middle of the
right edge (``syn/kd_ctx_pins.tcl``). The macros set a core 168 um wide, in
which the macro placer left every macro clock pin on the die edge, where one
unbuffered net reached five of them, and the pin placer put ``clk`` in a
corner 145 um from the tree root. The clock then arrived up to 487 ps late at
WC against the SDC's 150 ps minimum input delay, and hold repair ran out of
buffers. With the tiles turned so that their pins face open core and their
clock pins face the middle, the latency is 256 to 384 ps at WC, and hold
closes at CTS with 3,118 buffers (+26.2 ps WC, +25.0 ps BC).

Detailed routing needs far more memory than placement. kd_reg at 32 links
peaked at 16.2 GB in its first iteration, so the large units are taken to
global routing together (``PNR_STOP=grt``) and routed one or two at a time
(``PNR_RESUME=1``).

These units have passed ``make pnr PNR_UNITS=<unit>``, with slack in ps and
0 DRC violations each. kd_bmon ran on RTL before discovery windows left
its same-ONU term (DR-51). The area includes the RAM macros (kd_map 4, kd_stat 6, kd_bmon
3, kd_ctx 6), and the cell count does not.

.. list-table::
   :header-rows: 1

   * - unit
     - parameters
     - cells
     - area (um2)
     - routed nets
     - setup WC
     - setup BC
     - hold WC
     - hold BC
   * - kd_map
     - ``STORE`` 128
     - 17,762
     - 3,484.6
     - 18,211
     - 676.6
     - 926.6
     - 69.7
     - 26.8
   * - kd_gq
     - ``DEPTH`` 16
     - 27,684
     - 3,995.7
     - 27,851
     - 585.7
     - 936.3
     - 66.1
     - 36.6
   * - kd_stat
     - ``NLINK`` 128
     - 11,256
     - 3,211.9
     - 11,627
     - 941.9
     - 1,570.5
     - 62.0
     - 16.6
   * - kd_tl
     - default
     - 20,390
     - 2,674.8
     - 21,119
     - 722.1
     - 956.8
     - 48.6
     - 32.7
   * - kd_disc
     - ``NLINK`` 128
     - 18,249
     - 2,322.2
     - 19,563
     - 280.4
     - 750.5
     - 43.9
     - 27.0
   * - kd_rpt
     - ``NLINK`` 32
     - 31,967
     - 4,201.7
     - 32,895
     - 516.1
     - 935.1
     - 64.6
     - 27.6
   * - kd_bmon
     - ``NLINK`` 32, ``DEPTH`` 64
     - 33,398
     - 5,144.6
     - 34,000
     - 570.1
     - 880.6
     - 76.0
     - 29.0
   * - kd_frame
     - default
     - 3,214
     - 395.5
     - 3,466
     - 490.8
     - 842.4
     - 78.2
     - 42.4
   * - kd_ctx
     - ``NLINK`` 64, ``NONU`` 32, ``KD_RAM_FLOP_BITS`` 1024
     - 30,512
     - 11,788.1
     - 31,558
     - 129.5
     - 661.6
     - 60.3
     - 12.9
   * - kd_alloc
     - ``NLINK`` 32
     - 39,793
     - 5,781.2
     - 39,976
     - 917.0
     - 1,555.8
     - 73.6
     - 29.9
   * - kd_cfg
     - ``NLINK`` 128, ``NONU`` 64
     - 12,024
     - 1,463.1
     - 13,270
     - 317.6
     - 748.6
     - 53.4
     - 30.5

Cells count standard cells after routing, without fill and tap cells.
The other units have not passed:

.. list-table::
   :header-rows: 1

   * - unit
     - parameters
     - result
   * - kd_reg
     - ``NLINK`` 32, ``NONU`` 16
     - detailed routing stopped in its second iteration to free memory:
       7,015 violations after the first (2,820 of them M2 end-of-line
       keep-out), peak 16.2 GB. Its 3,714 pins set a 160 um core at 18.8%
       utilization
   * - kd_fair
     - ``NLINK`` 16
     - global route done on a 139 um core. Not taken into detailed routing,
       which needs more memory than was free beside the other routes

kd_reg stays near 36,000 cells at 32 links, kd_alloc near 40,000 and kd_fair
near 60,000 at its smallest table of 16 entries, because most of their logic
does not follow the link count. Each of them needs a detailed route on its
own, with nothing else large beside it.
