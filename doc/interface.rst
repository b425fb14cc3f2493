Kaltern-DBA interface specification
===================================

Kaltern-DBA computes upstream grants for one 10G-EPON port. It takes REPORT
records from the MAC's MPCP parser, decides each link's grant, places the
grant on the receive timeline with round-trip compensation and sends a GATE
record to the MAC's framer. Software programs it through AXI4-Lite. This
document states what is seen at the ports and registers, exactly enough to
build a reference model and tests from it. Where the RTL and this document
disagree, the RTL is fixed.

The grant timeline and the limited service scheme follow the reference paper
"Dynamic Bandwidth Allocation Schemes to Improve Utilization under
Non-Uniform Traffic in Ethernet Passive Optical Networks" (section II,
Table I, and section III). The weighted max-min mode generalizes its scheme P2
(section III-B) to per-link weights.

All macro names below (``KD_...``) are defined in ``rtl/kd_defs.vh`` and
``sw/kd_regs.h``.

Clock and reset
---------------

The block has one clock, ``clk`` (333 MHz), and one synchronous active-low
reset, ``rst_n``. There is no other clock domain.

While ``rst_n`` is low, and in the first clock after it rises, no port
accepts a transfer: ``s_rpt_tready``, ``s_burst_tready``,
``s_axil_awready``, ``s_axil_wready`` and ``s_axil_arready`` are low, and
``m_gate_tvalid`` (polling build), ``m_map_tvalid`` (framed build),
``s_axil_bvalid``, ``s_axil_rvalid`` and ``irq`` are low.
From the second clock after reset every port works, and ``now`` stays 0
until the first rising edge of ``clk`` at which ``rst_n`` is sampled high.

After reset:

* every register holds its reset value, and ``CTRL.ENABLE`` and the epoch
  are 0,
* the local time ``now`` is 0,
* every link is FREE with no token, no pending re-poll and serial 0,
* no ONU is blocked, every counter is 0, both FIFOs are empty,
* the polling cycle number is 0 and no link is marked served.

Software must write a link's configuration and its ONU's parameters before
it enables the link, because table contents are undefined after reset.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - ``clk``
     - in
     - 1
     - clock
   * - ``rst_n``
     - in
     - 1
     - synchronous reset, active low
   * - ``mpcp_tick``
     - in
     - 1
     - advances ``now`` by one time quantum in the clock it is high, and is
       high in at most one of any 5 consecutive clocks (the MAC's 16 ns TQ
       gives one tick every 5 or 6 clocks)
   * - ``mpcp_load``
     - in
     - 1
     - loads ``now`` from ``mpcp_load_time`` (takes precedence over the tick)
   * - ``mpcp_load_time``
     - in
     - 32
     - new local time
   * - ``s_axil_*``
     - in/out
     - 32-bit data, 12-bit address
     - AXI4-Lite slave, ``awprot`` and ``arprot`` ignored
   * - ``s_rpt_tvalid``, ``s_rpt_tready``, ``s_rpt_tdata``
     - in, out, in
     - 1, 1, 128
     - REPORT, REGISTER_REQ and REGISTER_ACK records
   * - ``s_burst_tvalid``, ``s_burst_tready``, ``s_burst_tdata``
     - in, out, in
     - 1, 1, 128
     - burst events, one per received link segment
   * - ``m_gate_tvalid``, ``m_gate_tready``, ``m_gate_tdata``
     - out, in, out
     - 1, 1, 128
     - GATE, discovery GATE, ranging GATE, REGISTER and DEREGISTER records
       (polling build)
   * - ``m_map_tvalid``, ``m_map_tready``, ``m_map_tdata``, ``m_map_tlast``
     - out, in, out, out
     - 1, 1, 128, 1
     - per-frame bandwidth map (framed build)
   * - ``irq``
     - out
     - 1
     - level interrupt, registered: high in the clock after
       ``IRQ_STATUS & IRQ_ENABLE`` becomes nonzero and low in the clock after
       it becomes zero

The polling-build top ``kd_top_poll`` has the parameters ``NLINK`` (256),
``NONU`` (128) and ``GQ_DEPTH`` (32), and has no ``m_map`` port. The
framed-build top ``kd_top_frame`` has ``NLINK`` and ``NONU`` and has no
``m_gate`` port. The values in parentheses are the shipped ones. Smaller
values serve the layout runs only, and ``NLINK`` must then be a multiple of 16.

The streams follow AXI4-Stream. A record whose ``tvalid`` is high keeps its
data until ``tready`` is seen high, and ``tvalid`` never falls without a
transfer.

The MAC may hold ``m_gate_tready`` or ``m_map_tready`` low for at most
``KD_GATE_STALL_MAX`` (128) clocks in a row, which is at most 26 TQ.
``MAC_MARGIN`` must cover that time plus the MAC's own framing delay, because
a GATE record that is already presented is never withdrawn, even when its
transmit deadline passes.

Records
-------

Every record is 128 bits. Bits not listed are zero when sent and ignored when
received. Times are 32-bit local times in time quanta (TQ, 16 ns).

s_rpt records
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - bits
     - REPORT (type 1)
     - REGISTER_REQ (type 2)
     - REGISTER_ACK (type 3)
   * - 127:124
     - type
     - type
     - type
   * - 120
     -
     -
     - NACK, the ONU refuses the registration
   * - 119:112
     - link index
     -
     - link index
   * - 110:96
     - LLID
     -
     - LLID
   * - 111:64
     -
     - ONU MAC address
     -
   * - 95:64
     - queue length in bytes
     -
     -
   * - 63:32
     - ONU timestamp
     - ONU timestamp
     - ONU timestamp
   * - 31:0
     - receive time at the OLT
     - receive time
     - receive time

The link index is the MAC's decode of the LLID. The receive time is the local
time at which the MPCPDU arrived, so the measured round-trip time is
``receive time - timestamp``.

s_burst records
~~~~~~~~~~~~~~~

One record per received link segment, in receive order.

.. list-table::
   :header-rows: 1

   * - bits
     - field
   * - 127:124
     - type, 1 (BURST)
   * - 123
     - continuation: the segment follows a segment of the same ONU without a
       laser-off
   * - 122
     - unknown: the source could not be decoded, the link field is invalid
   * - 121:120
     - status: 0 good, 1 collision, 2 errored
   * - 119:112
     - link index
   * - 87:64
     - data quanta received in the segment
   * - 63:32
     - start time at the OLT
   * - 31:0
     - end time at the OLT

m_gate records
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - bits
     - field
   * - 127:124
     - type: 1 GATE, 2 discovery GATE, 3 ranging GATE, 4 REGISTER,
       5 DEREGISTER
   * - 123
     - bundle follower (GATE only): the window starts where the same ONU's
       previous window ends
   * - 119:112
     - link index (0 for a discovery GATE)
   * - 110:96
     - LLID (``KD_LLID_BCAST`` for a discovery GATE, the assigned LLID for
       REGISTER)
   * - 94:88
     - ONU index
   * - 87:80
     - window serial
   * - 63:32
     - transmit start in ONU time, ``S - RTT`` (0 for REGISTER and
       DEREGISTER)
   * - 31:0
     - length ``E - S`` in TQ (0 for REGISTER and DEREGISTER)

The ONU turns its laser on at the transmit start, sends its data and ends the
window with a REPORT. The whole window, overheads included, is the length.

m_map records (framed build)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A map is one header record followed by its entries, with ``m_map_tlast`` on
the last record, which is the header itself when the map has no entry.
Window entries come first, in start order, and the REGISTER and DEREGISTER
entries that waited for the map follow them. Every time in a map is a local
time at the OLT receiver, and the MAC turns each window into its ONU's
transmit time with that ONU's round-trip time.

.. list-table::
   :header-rows: 1

   * - bits
     - header (type 8)
     - entry (types 1 to 5)
   * - 127:124
     - type
     - type, as in m_gate records: 1 GATE, 2 discovery, 3 ranging,
       4 REGISTER, 5 DEREGISTER
   * - 123
     -
     - bundle follower: the window starts where the same ONU's previous
       window ends and has no laser-on and sync time
   * - 122
     -
     - more: the window continues in the next frame
   * - 121
     -
     - continued: the window was split before this part, which begins at
       the frame start or at the spacing bound after it (Grant timeline) with
       the ONU's laser-on and sync time
   * - 119:112
     -
     - link index (0 for a discovery window)
   * - 111:96
     - number of entries that follow
     - LLID in 110:96 (``KD_LLID_BCAST`` for a discovery window)
   * - 95:64
     - frame number
     - ONU index in 94:88, window serial in 87:80, round-trip time in
       79:64
   * - 63:32
     - frame start
     - window start ``S`` (0 for REGISTER and DEREGISTER)
   * - 31:0
     - frame length
     - window stop ``E`` (0 for REGISTER and DEREGISTER)

Time
----

``now`` is a 32-bit counter of TQ. It increments in every clock in which
``mpcp_tick`` is high and is loaded in a clock in which ``mpcp_load`` is high.
Every comparison of two times is made on their difference as a signed 32-bit
number (``a`` is later than ``b`` when ``a - b`` is positive), which is correct
while the two are less than 2^31 TQ apart. Every stored time is kept within
that distance of ``now``.

Link states
-----------

Each link is in one of five states.

.. list-table::
   :header-rows: 1

   * - state
     - code
     - meaning
   * - FREE
     - 0
     - no context in use
   * - RANGING
     - 1
     - added, registration and ranging in progress
   * - ACTIVE
     - 2
     - polled every cycle
   * - DRAINING
     - 3
     - removed, waiting for its outstanding window to close and for its
       DEREGISTER to be taken
   * - QUARANTINED
     - 4
     - taken out of polling after a timestamp drift or too many misses

An ONU can be BLOCKED after a rogue alarm. A link is *active* when it is
ACTIVE and its ONU is not blocked. Only active links are granted.

.. list-table::
   :header-rows: 1

   * - from
     - to
     - cause
   * - FREE
     - RANGING
     - a commit lands while the link is enabled in the new configuration
   * - any but FREE
     - DRAINING
     - a commit lands while the link is disabled in the new configuration
   * - RANGING
     - ACTIVE
     - a valid REGISTER_ACK completes ranging
   * - RANGING
     - FREE
     - ranging failed after ``RANGE_RETRIES`` retries
   * - ACTIVE
     - QUARANTINED
     - a REPORT's timestamp drift exceeds ``DRIFT_LIMIT``, or the miss count
       exceeds ``MISS_LIMIT``
   * - QUARANTINED
     - RANGING
     - reranging starts, once the link holds no token, no request and no
       pending re-poll
   * - DRAINING
     - FREE
     - the link holds no token, no request and no pending re-poll, and its
       DEREGISTER is taken, which waits while ``CTRL.ENABLE`` is 0

The commit transitions are applied to every link in the clock of the commit.
When two units change one link's state in one clock, the order of Requests
that meet applies. Every other state change names the state it expects and
is ignored if the link is no longer in it.

Grant token
-----------

A link holds at most one grant token. The token is one of two things:

* *busy*: a request for the link has been accepted at the intake and its
  window has not been placed yet,
* *awaiting*: the window ``[S, E)`` with serial ``n`` has been placed and its
  REPORT has not been accepted.

Each link has an 8-bit window serial. Placing a GATE window gives it the
serial carried by its request, which is the link's current serial plus one,
and the link's serial becomes that value. Ranging and discovery windows leave
the serial alone, and a link keeps its serial when it is removed and added
again. The first GATE after reset therefore carries serial 1.

The token closes when the intake accepts the REPORT that ends the window,
when it drops that REPORT for drift (Intake, check 6), or when it accepts a
re-poll for the window (retirement or cancellation). A time load also clears
every awaiting token. A token closes in no other way. A request that would
need a token the link does not have is dropped.

An active link can be left without a token after ranging, an unblock or a
time load. The START re-poll that each of these sets gives it a token again
(Re-polls). Grants are therefore neither lost nor duplicated.

Re-polls
--------

Internal requests reach the intake through a per-link pending re-poll entry
(reason and serial), never through a queue.

.. list-table::
   :header-rows: 1

   * - reason
     - set by
     - accepted when
     - demand used
   * - RETIRE
     - burst monitor, window retired without a REPORT
     - link awaiting with the same serial
     - zero
   * - CANCEL
     - GATE queue, grant cancelled
     - link awaiting with the same serial
     - the link's stored demand
   * - START
     - ranging done, ONU unblocked, time load, ``CTRL.ENABLE`` set
     - link active, neither busy nor awaiting
     - zero

Each link has two pending entries: a window entry (RETIRE or CANCEL, with a
serial) and a START bit. A RETIRE or CANCEL is stored only while the link is
awaiting the window it names, and then replaces the window entry. When both
are set in one clock, CANCEL wins. ONU unblock, time load and setting
``CTRL.ENABLE`` set the START bit of every link at once, and the acceptance
rule drops those that do not apply. When a link has both entries pending,
the window entry is served first. A re-poll never changes the stored RTT.

The intake issues pending re-polls only while ``CTRL.ENABLE`` is 1. A
re-poll issued before ``CTRL.ENABLE`` falls is decided as usual, and one left
pending is served after the next rise, its window entry ahead of the START
that the rise sets. A write of ``CTRL`` governs the intake from the first
clock in which its ``s_axil_bvalid`` is high, called the write's response
clock below. For a RETIRE or CANCEL entry set in clock ``s`` (the clock in
which the burst monitor retires the window or the GATE queue cancels the
grant) and a write of ``CTRL.ENABLE = 0`` with response clock ``b``:

* if ``b <= s + 2``, the entry is left pending,
* if ``b >= s + 3`` and the intake holds no other request in clocks ``s``
  to ``s + 2`` (no REPORT in its input register or on its way to allocation,
  no other pending re-poll, no table request and no commit in progress), the
  entry is issued in clock ``s + 2`` and decided, and an accepted RETIRE or
  CANCEL counts in ``REPOLL``,
* if ``b >= s + 3`` and the intake is busy, the entry is issued in turn
  (Intake) and can still be left pending.

The window serial must not wrap within the life of one window, so a link
must not be given 128 windows within ``MISS_TIMEOUT`` plus its longest
window.

Intake
------

The intake takes one request at a time, alternating between ``s_rpt`` and
the pending re-polls whenever both have one. Among pending re-polls it serves
links round-robin. A REPORT whose link is already served in the current
polling cycle, and which would therefore open a new one, waits in the input
register while ``CTRL.ENABLE`` is 1 and any active link that is not yet
served has a pending re-poll. A cycle therefore never opens ahead of a
re-poll that can be served, which matters when the rise of ``CTRL.ENABLE``
releases the re-polls of every link together. The wait ends when
``CTRL.ENABLE`` falls, because pending re-polls are not served then.

Records on ``s_rpt`` are handled by type. A REGISTER_REQ or REGISTER_ACK goes
to discovery and ranging. A record of any other type, or a REPORT whose link
index is not below the number of links, is dropped as malformed.

``CTRL.ENABLE`` is judged for a REPORT at its ``s_rpt`` transfer. A REPORT
transferred while it is 0 is dropped and counted as disabled. A REPORT
transferred while it is 1 is checked and decided as below, also when
``CTRL.ENABLE`` falls while the REPORT waits in the input register or in the
stages behind it. A transfer in the response clock of a write of ``CTRL``
(Re-polls) or later is judged with the written value, and a transfer before
that clock with the previous value. Every transfer from the B handshake on
therefore sees the written value.

A REPORT is checked in this order, and the first failing check drops it and
increments the named counter:

#. The link is ACTIVE with an unblocked ONU, or DRAINING. Otherwise
   ``DROP_STATE``.
#. The LLID equals the link's configured LLID. Otherwise ``DROP_LLID``.
#. The link is awaiting. Otherwise ``DROP_TOKEN``.
#. The receive time lies in ``[S - RX_TOLERANCE, E + RX_TOLERANCE]`` of the
   outstanding window. Otherwise ``DROP_WINDOW``.
#. If the link is DRAINING, the token closes, no grant follows, and the
   REPORT counts as accepted.
#. The measured round-trip time ``m = receive time - timestamp`` differs from
   the stored RTT by more than ``DRIFT_LIMIT``. Then the link becomes
   QUARANTINED, its token closes, a QUARANTINE event is queued (info: the low
   16 bits of ``m``), ``IRQ_STATUS.QUARANTINE`` is set and ``DROP_DRIFT``
   increments.
#. Otherwise the REPORT is accepted. The stored RTT becomes ``m`` (saturated
   to 16 bits), the demand becomes the converted queue length, the link
   becomes busy, and a request goes to allocation.

The state, token and window checks use the link's state in the clock in
which the intake decides the REPORT, not in the clock in which it read the
link's tables. The awaiting bit and the outstanding window are taken together
from that state. A link that is not awaiting gives ``DROP_TOKEN``, and an
awaiting link whose window does not contain the receive time gives
``DROP_WINDOW``. A window counts from the clock in which it is placed. A
REPORT whose link gets a window between the table read and the decision is
decided 4 clocks later than usual. Every REPORT whose ``s_rpt`` transfer
comes after the window's GATE record (or map entry) was first presented is
therefore judged against that window.

The window check uses the ``RX_TOLERANCE`` active in the clock in which the
intake decides the REPORT, not the window's tolerance ``T`` (Burst
monitoring), and it does not depend on the window spacing. After a commit
that lowers ``RX_TOLERANCE``, a REPORT near the edge of a window placed before
the commit can be dropped as ``DROP_WINDOW`` while the burst monitor judges
its burst on time with the old ``T``. The link then continues through the
RETIRE re-poll of that window.

A re-poll is checked the same way with the table of the previous section.
A RETIRE or CANCEL for a link that is not ACTIVE, DRAINING or QUARANTINED is
dropped as ``DROP_STATE``, and one whose token rule fails as ``DROP_STALE``.
A RETIRE or CANCEL for a DRAINING or QUARANTINED link, or for an ACTIVE link
whose ONU is blocked, closes its token without a grant, so the link restarts
cleanly with the START that follows its unblock or its reranging. A START for
a link that is not active, or whose token rule fails, is dropped without being
counted.

The queue length in bytes converts to quanta as
``R = ceil(bytes * QUANTA_SCALE / 2^16)``. A result above ``2^24 - 1`` is
saturated and counted as ``QUEUE_SAT``.

A second request for a link stalls at the intake until the request ahead of
it has updated the link's token, and is then checked against the new token.

Polling cycle
~~~~~~~~~~~~~

The intake keeps a served bit per link and a 16-bit cycle number. A request
that is accepted and goes to allocation opens a new cycle if its link's
served bit is set: the cycle number increments, every served bit clears and
the link's bit is set. Otherwise it sets its link's served bit. The request
released at a commit point always opens a new cycle, even when its re-check
drains or drops it, so no polling cycle spans two epochs. After a commit
that lands on an idle intake, the next request that is accepted and goes to
allocation opens a new cycle if any link's served bit is set. Each request
carries its cycle number, whether it opened the cycle, the epoch current when
it was accepted, and the number of active links other than its own whose
served bit is clear after its own update.

Allocation
----------

All demands, grants and budgets are unsigned 24-bit TQ. ``R_i`` is link i's
demand from its request. ``B`` is ``CYCLE_BUDGET``.

Base amount. Every active link j has a base ``base_j = max(F_j + a_j,
MIN_GRANT)`` with ``a_j = min(max(R_j - F_j, 0), A_j)``. Outside tiered mode
``F`` and ``A`` count as zero, so the base is ``MIN_GRANT``.

.. list-table::
   :header-rows: 1

   * - mode
     - code
     - grant before the ledger
   * - limited
     - 0
     - ``max(min(R_i, GMAX), MIN_GRANT)``
   * - weighted max-min
     - 1
     - ``base_i + share_i``
   * - tiered SLA
     - 2
     - ``base_i + share_i``

Weighted and tiered modes split the excess budget ``X = B - sum_j base_j``
(at least zero) over the excess demands
``D_j = max(min(R_j, P_j) - base_j, 0)``, where a peak ``P_j`` of zero means
no cap and outside tiered mode ``P`` counts as zero. Both sums run over the
live entries of the level table described below. The water level ``L`` is an
unsigned fixed-point number with 16 fraction bits, held in 40 bits, and it is
the largest such number for which ``sum_j w_j * min(D_j / w_j, L) <= X``,
that is ``sum_j min(D_j * 2^16, w_j * L) <= X * 2^16`` with ``L`` taken as
its integer code and the products exact. If every excess demand fits, ``L`` is
unbounded, coded as ``KD_LEVEL_INF`` (all ones), and each share equals its
demand. Link i keeps a carry ``c_i`` of 24 bits (8 integer and 16 fraction
bits), zero after reset and at link add. Its share is ``share_i = min(D_i,
floor((w_i * L + c_i) / 2^16))``. Let ``g_i = max(grant_i - base_i, 0)`` be
the part of the share left after the ledger, with ``grant_i`` the grant after
the ledger cap. The new carry is ``min(w_i * L + c_i - g_i * 2^16, 2^24 -
1)`` when the share is below ``D_i``, and zero otherwise. A quantum that the
ledger trims from a share is thus owed to the link and paid in its next
shares. A link's first granting request after it is added is its START, whose
demand is zero, so its share equals ``D_i = 0`` and its carry becomes zero.
In limited mode the carry is left alone.

Level table. The level is computed over a table with one entry per link. An
entry is live or zero. A live entry holds the link's base amount, weight and
excess demand, derived with the values of the epoch of the request that wrote
it. A zero entry counts nowhere. Entries are written only by requests that
pass allocation, in intake order, and each granting request sees the table
after its own entry has been written:

* A granting request (an accepted REPORT, or a RETIRE, CANCEL or START re-poll
  that goes to allocation) writes a live entry from its demand.
* The intake keeps a live bit per link, set when it sends a granting request.
  For every link whose live bit is set and that is no longer active (its state
  left ACTIVE or its ONU was blocked) and not busy, it sends a table request
  that writes a zero entry and clears the live bit.
* At every commit point the intake sends a table request for every live link
  whose key the commit changes, before it releases the held request. The
  request writes a live entry from the link's stored demand with the new
  values, or a zero entry if the link is no longer active.

A link's key is what its entry is derived from apart from the demand: its
weight, its enable bit, its effective ``F``, ``A`` and ``P`` (the link's
values in tiered mode, zero in the other modes) and ``MIN_GRANT``. A commit
changes a link's key when the weight, the enable bit or an effective ``F``,
``A`` or ``P`` differs between the active and the new values, or when
``MIN_GRANT`` changes and the old or the new ``MIN_GRANT`` is above the
link's effective ``F``. Otherwise every demand gives the same entry under
both sets of values, so the entry is left alone. A commit that changes only
``B``, ``GMAX``, timing, discovery or ONU parameters, or that moves ``MODE``
between limited and weighted, re-derives no entry. The set of links is taken
while the commit is validated, from the active and the shadow values, and a
link that is FREE at validation counts as changed.

A table request takes no token, opens no cycle, marks nothing served and
gives no grant. The intake serves table requests round-robin with ``s_rpt``
and the pending re-polls, and serves the commit-point table requests before
anything else. Whether a table request writes a live or a zero entry is
decided when the intake sends it: live if the link is active at that moment,
zero otherwise, and the link's live bit takes the same value. Table requests
are also sent while ``CTRL.ENABLE`` is 0, so a commit can land while the
block is disabled.

The stored demand of a link is the demand of its last granting request: the
converted queue length of a REPORT, the stored demand for a CANCEL, and zero
for RETIRE and START. It reads back in ``LINK_DYN``.

The table is kept in every mode. In limited mode the grant does not wait for
the level.

Ledger. Within one polling cycle the grants never sum above ``B``. The ledger
holds the sum ``U`` of the grants given in the current cycle and resets to
zero when a request opens a new cycle. Each grant is capped at
``max(B - U - reserve, 0)``. In tiered mode ``reserve`` is the sum of the
bases of the live entries, other than this link's, whose links are not yet
served in the cycle. Outside tiered mode it is ``unserved * MIN_GRANT``, with
``unserved`` the count of active links other than this one not yet served,
taken at the intake. When a GATE of the current cycle is cancelled, its grant
is subtracted from ``U``.

A grant of zero still opens a window for the REPORT, which is the minimum
report grant.

The commit checks keep the ledger from binding in steady state. In limited
mode the sum of ``max(GMAX, MIN_GRANT)`` over enabled links is at most ``B``,
and in the other modes the level is computed over ``B`` less every base. In
weighted and tiered modes the carries and the quanta owed to links can still
lift the shares of one cycle above ``X``, so the ledger may trim the last
grants of a cycle. The trimmed quanta stay owed to their links in the carries.
The reserve keeps every base whole.

Bundling. A grant is a bundle candidate when the previous grant that left
allocation went to the same ONU.

Grant timeline
--------------

The timeline places one window at a time. For a grant of ``G`` data quanta
to link i of ONU o, with ``RTT_i`` the link's stored RTT and the ONU's
registers ``laser_on``, ``sync``, ``report`` (r), ``laser_off`` and ``guard``
(g), and with ``t = now + GATE_LEAD`` at the clock of placement:

* ``S = max(SEI, t + RTT_i, B)``, compared wrap-safe, with ``B`` the
  spacing bound below,
* ``E = S + laser_on + sync + G + report``,
* ``SEI = E + laser_off + guard``.

``t`` stands for ``now`` in the rule of Table I of the reference paper, which
is the earliest time the GATE can leave the OLT. The placement clock is the
clock in which the timeline takes the request, or the clock in which it takes
it up again after a lookahead wait or a time load. A leader counts as presented
if its GATE entered the output register in or before that clock.

Spacing bound. Every window is judged by the burst monitor with the
``RX_TOLERANCE`` active in its placement clock, its tolerance ``T``, which
its expected-window list entry carries (Burst monitoring). In the framed
build every part of a split window takes the ``T`` of the window. The latest
receive time for which a window can be judged is its end plus its
tolerance, ``E + T``.

The timeline holds a reach ``R`` for each of the last eight windows it has
entered into the list since the last reset or time load. The reach of a
window is the later of its ``E + T`` and the reach of the window entered
just before it, compared wrap-safe, so ``R`` is the latest ``E + T`` of that
window and of every window entered before it. The first window entered after
a reset or time load, and a window entered while the reach before it is no
longer held, takes its ``E + T``. Every placed window of every type
counts, and in the framed build every part of a split window counts as a
window of its own, because each part is its own list entry. A window that is
later cancelled stays counted, and a reclaim does not remove the reclaimed
window's reach. With ``R_old`` the reach of the oldest of the eight,

* ``B = R_old + RX_TOLERANCE + 1``, compared wrap-safe,

where ``RX_TOLERANCE`` is the value active in the placement clock, for every
part of a split window too. While fewer than eight reaches are held there is
no bound, and the rules below read as if ``B`` were absent. Every window
(leader, follower, ranging, discovery) and every part of a split window
starts at or after ``B``.

With ``T_m`` the tolerance of window ``m``, every window ``m`` eight or more
places after window ``n`` of the list therefore has ``S_m - T_m`` later than
``E_n + T_n``, so no receive time up to ``E_n + T_n`` lies in the span
``[S_m - T_m, E_m + T_m]`` of window ``m``. The burst monitor relies on this
spacing rule (Burst monitoring). It holds for every mix of tolerances, so
windows placed before and after a commit that raises or lowers
``RX_TOLERANCE`` keep it without waiting for any window to retire. With one
value throughout, ``B`` is ``E_old + 2 * RX_TOLERANCE + 1``.

A reach that falls 2^30 TQ behind ``now`` is no longer held and gives no
bound. This changes no start, because such a bound lies before ``now``.

A placed window keeps its start while it waits for room in the burst
monitor's expected-window list (Burst monitoring), and its GATE record enters
the GATE queue only after the window has entered the list. A wait that
outlasts the record's deadline therefore ends in a cancellation at the
deadline, as for any late record (GATE issue).

Shared guard. A bundle candidate is placed as a follower when all of the
following hold: the last window placed belongs to ONU o, its end ``E_tail``
is still reachable (``E_tail >= t + RTT_i``), ``E_tail >= B`` when there is a
bound, and the window that leads the
bundle has either been presented on ``m_gate`` already or has a transmit
deadline at least ``KD_TL_OUT_LAT_TQ`` after ``now``. A follower starts at
``S = E_tail`` exactly and pays no laser-on and no sync time:
``E = S + G + report``, and ``SEI = E + laser_off + guard``. Otherwise the
grant is placed as a leader, with the start rule above. A bundle therefore
stays contiguous, and a candidate whose tail ends before ``B`` opens a new
burst. Only a GATE window can be a bundle tail: after a
ranging or discovery window the next grant is always a leader.

One ONU sends one burst for a bundle, so every window of the bundle uses the
round-trip time ``RTT_lead`` with which its leader was placed. A follower's
GATE carries the transmit start ``S - RTT_lead``, because its own ``RTT_i``,
which drift can make differ from the leader's, would leave a gap or an
overlap inside the ONU's burst. The reachability check uses ``RTT_i``.

Transmit deadline. A leader's deadline is ``S - RTT_i - MAC_MARGIN``. A
follower takes the deadline of its bundle's leader while that leader has not
been presented, so that the two leave or are cancelled together. Once the
leader has been presented, a follower takes its own deadline
``S - RTT_lead - MAC_MARGIN``, with the ``MAC_MARGIN`` its leader was placed
with. A follower still queued when its leader is presented is judged by that
own deadline too, so a stall that lets the leader leave at its deadline does
not cancel the follower alone.

Lookahead. When the timeline set the start (``S = SEI`` or ``S = B`` for a
leader or ``S = E_tail`` for a follower, rather than ``t + RTT_i``) and
``S - now`` exceeds ``LOOKAHEAD``, the grant waits until time has advanced far
enough. A start set by ``t + RTT_i`` never waits.

SEI follows ``now``. Whenever SEI is earlier than ``now`` it is set to
``now``. The tail (the last window's ONU, end and bundle leader) is forgotten
once ``E_tail < now + GATE_LEAD``.

Overlap guard. Before a window is emitted it is checked against the previous
window: a leader must start no earlier than the previous end plus its ONU's
laser-off and guard, and a follower no earlier than the previous end. A
violation is a design fault. It increments ``OVERLAP``, raises
``IRQ_STATUS.OVERLAP``, queues an OVERLAP event and moves the window, as a
leader, to the previous end plus its laser-off and guard.

Reclaim. The timeline saves SEI and the tail as they were before the last
window it placed. When the GATE queue cancels that window while it is still
the last one placed, they are restored. A cancellation names its window by
type, link and serial, so a ranging window and a GATE of one link never
match each other. Any other cancelled window stays idle
time. A cancellation that arrives in the clock in which the timeline takes a
new request is applied first. From the next clock on, that request counts as
the last window, so a later cancellation of the window before it leaves idle
time.

Time load. A clock with ``mpcp_load`` high sets ``now`` to
``mpcp_load_time`` and restarts polling. SEI becomes
``mpcp_load_time + max(0, SEI - now)``, with SEI and ``now`` from before the
load and the difference taken as a signed number, so SEI keeps its distance
ahead of ``now``. At the load:

* the tail, the saved state and the reaches held for the spacing bound are
  forgotten,
* every GATE record not yet presented is discarded without a cancellation,
  and a record already presented on ``m_gate`` still leaves,
* REGISTER and DEREGISTER records stay queued in their order, each taking the
  new ``now`` as its deadline,
* every link's awaiting token is cleared, and every link gets a START
  re-poll,
* the burst monitor forgets its expected windows without counting misses,
* ``TIME_LOAD`` increments and ``IRQ_STATUS.TIME_LOAD`` is set.

Requests already accepted (busy links) are placed on the new timeline,
including a window that the timeline had placed but not yet announced to the
burst monitor at the load, which is placed again. A window already announced
is dropped with the queue, and its link restarts through its START re-poll.

Because SEI is carried, every window placed before a load stays earlier in
physical time than every window placed after it, in both builds. This holds
for every type of window (GATE, ranging, discovery), whether it was presented,
discarded or placed again after the load, and for every part of a split
window. A load that moves time backwards by less than the old SEI's distance
ahead therefore causes no overlap with the bursts already on their way.

Ranging and discovery windows are placed by the same rule as leaders, with
the round-trip time and grant given in their sections below. REGISTER and
DEREGISTER records take no window.

GATE issue (polling build)
--------------------------

Placed windows enter a queue of 32 records ordered by transmit deadline,
records with equal deadlines in arrival order. ``m_gate`` always presents the
earliest deadline. When the head record would move to the output register and
its deadline is earlier than ``now``, it is cancelled instead: it is never
sent, ``GATE_CANCEL`` increments, ``IRQ_STATUS.DEADLINE`` is set, the timeline
is told to reclaim it, the ledger is credited with its grant if its cycle is
current, the burst monitor marks its window cancelled, and the link gets a
CANCEL re-poll with the window's serial. REGISTER and DEREGISTER records have a
deadline of the ``now`` at which the timeline took them and are never
cancelled. Deadlines of records that have left need not rise, because a record
placed later with a longer RTT can have an earlier deadline than one already
sent. A full queue stops the timeline. ``GATE_SENT`` counts records that leave.

Frames and maps (framed build)
------------------------------

The framed build replaces the GATE queue with a map builder. Local time is
divided into frames, and the windows of each frame are sent on ``m_map`` as
one map, ``MAP_LEAD`` TQ before the frame starts. Intake, allocation, the
timeline rule, burst monitoring, discovery, ranging, statistics and the
registers behave as in the polling build, except as stated here.

Frame timer
~~~~~~~~~~~

Frames follow each other without gaps, and each has a number, a start and a
length. The timer starts in the first clock in which ``CTRL.ENABLE`` is 1
after reset and then runs until the next reset, also while ``CTRL.ENABLE`` is
0 again. When it starts, frame 0 begins at ``now + MAP_LEAD + FRAME_LEN``.

A frame is open until it closes, and the timeline places windows only in open
frames. The earliest open frame C closes when ``now`` reaches
``F_C - MAP_LEAD`` (compared wrap-safe). A close waits while the timeline is
handing over a window, or while four closed maps are still waiting to be
sent, so it comes at most ``KD_MAP_CLOSE_LAT`` (16) clocks late when
``m_map`` keeps up. At most one frame closes per clock. ``FRAME_NUMBER`` and
``FRAME_START`` show C and ``F_C``, and read 0 until the timer starts.

Frame lengths are fixed ahead of time, because the timeline places windows
up to ``LOOKAHEAD`` ahead and splits them at frame ends. Every frame up to the
furthest one that holds a window keeps the length it had when that window
was placed. When a commit changes ``FRAME_LEN``, the new length applies from
the frame after the furthest frame holding a window at that time. A second
change that lands before any frame with the first new length holds a window
replaces the first. A second change that lands while frames with the first
new length already hold windows waits until the first change has reached
frame C. A committed ``MAP_LEAD`` applies from the first close after the
clock in which the commit lands.

A time load restarts the timer: the next frame keeps the number C and starts
at the new ``now + MAP_LEAD + FRAME_LEN``. Numbers of maps that the load
discarded are not reused, so the MAC sees a gap in the frame numbers. The new
frame C can begin before the end of the last frame whose map was sent before
the load (after a shortened ``FRAME_LEN``, or when a discovery or ranging
window ran past its frame end). Its windows still come after every earlier
window, because placement only moves a start later than the SEI carried
through the load.

Placement
~~~~~~~~~

After the rule of Grant timeline, spacing bound included, has given a start
``S``:

#. A start before ``F_C`` moves to ``F_C``.
#. The lookahead limit applies as in the polling build. The timeline also
   waits while the map builder's window store is full.
#. A window whose frame already holds ``KD_MAP_DEPTH`` (256) windows starts
   at the next frame start instead, as a leader, and ``MAP_FULL``
   increments once for each such move. Step 3 is then applied again.

A bundle follower is formed only when the tail ends inside an open frame,
after ``F_C`` and not on a frame start. The conditions on the leader's
presentation and deadline do not apply, because a map is sent whole.

Split windows. A GATE window that does not fit in its frame is split at the
frame end. With ``h = laser_on + sync`` (zero for the first part of a
follower) and ``d`` the data quanta not yet placed, a part that starts at
``P`` in a frame that ends at ``X`` is

* the last part ``[P, P + h + d + report)``, when that ends at or before
  ``X``,
* otherwise the part ``[P, min(X, P + h + d))``, which carries
  ``min(d, X - P - h)`` data quanta and is followed by a part that starts at
  ``max(X, B)`` with ``h = laser_on + sync``, where ``B`` is the spacing bound
  (Grant timeline) taken after the part has entered the list.

Every part thus ends where its data ends, and its data quanta are
``E - S - h``, less the report time on the last part. A part that carries the
last data quanta but has no room for the report ends before ``X``, and the
last part then carries only the report.

A first part that does not fit as the last part and would carry no data quantum
(``d`` is zero or ``X - S <= h``) starts at ``X`` instead, as a leader. A
follower moved this way starts at SEI when SEI is later. A later part that
starts at ``B``, not on a frame start, does not fit as the last part and would
carry no data quantum starts at ``X`` instead in the same way, with
``h = laser_on + sync``. A part that starts on a frame start and would still
carry no data quantum becomes the last part, however long it is, so that
placement always ends. Every part passes step 3 for its own frame, and a part
moved by step 3 starts at the next frame start with ``h = laser_on + sync``. A
follower moved by step 3 starts at SEI instead when SEI is later, so that its
tail keeps its laser-off and guard time. A later part whose start is before
``F_C`` (its frame closed before the part was placed and its map is on its way)
starts at ``F_C`` as a continued part. Every move in this section is to a later
start, so every part keeps the bound it was given. SEI becomes the last part's
end plus ``laser_off + guard``. Each split window counts one ``FRAME_SPLIT``
when its last part is placed, also when a time load discards its map later,
and its parts carry the more and continued flags. The link's window for the
REPORT check runs from the first part's start to the last part's end.

SEI moves up as each part is handed to the map builder, to that part's end
plus ``laser_off + guard``, so that a time load in the middle of a split
window carries the parts already handed over. The last part leaves SEI where
the rule of Grant timeline puts it.

A split window counts as placed when its last part is placed, and its link
stays busy until then. A time load before that places the window again from
scratch on the new timeline, as for any busy link, so the link gets no START
re-poll from the load. Such a window counts one ``FRAME_SPLIT`` only when it
is placed again, and only if that placement splits it. Parts of the window
that are already in a map whose header was presented are still sent with
that map.

Discovery and ranging windows are never split. One that does not fit in the
rest of its frame starts at the next frame start, unless it is longer than
its frame, in which case it keeps its start and runs past the frame end.

Every part is a window of its own to the burst monitor, with the link's
serial and its own ``S``, ``E`` and data quanta. Only the last part retires
with a RETIRE re-poll. The others retire silently, but an unmatched one still
counts ``BURST_MISS`` and one miss.

Frame search. The timeline finds the frame of a part's start from the frame
of the last part handed over, or from C when that frame has closed. From the
clock in which a part enters the search to the decision on its frame takes at
most ``KD_TL_SEARCH_MAX`` (100) clocks, whatever the distance in frames. The
search starts again, once for each, when the frame under test closes or a
committed ``FRAME_LEN`` change reaches the frame grid during the search.

Nothing is cancelled in this build and the timeline never reclaims a window,
because there is no deadline per window and every window placed is sent in
its map. GATE entries of an ONU that is blocked after they were placed are
still sent, and the intake grants the ONU nothing from the block on.

Map emission
~~~~~~~~~~~~

Maps are sent in frame order, each after the previous one has left. A map is
one header with the frame's number, start, length and number of entries,
followed by the entries: the frame's windows in placement order, which is
start order, then the REGISTER and DEREGISTER records waiting at the start of
the map, which are those taken before the clock in which its header is
presented. These records wait in a queue of ``KD_MAP_MSG_DEPTH`` (32) entries,
and the timeline takes one only while the queue has room, serving grants
meanwhile. A map is sent even when it holds no entry. ``MAP_SENT`` counts maps
whose last record has left, and ``GATE_SENT`` counts every entry that leaves.

Every entry carries the round-trip time with which its window was placed
(``RTT_lead`` for a bundle follower, ``RTT_MIN`` for ranging and discovery
windows), and the MAC transmits the window to the ONU at ``S - RTT``.

A record once presented is never withdrawn, so a map is always sent whole.
A map whose header is presented later than ``F_k - RTT_MAX - MAC_MARGIN`` is
late. It is still sent whole, ``MAP_LATE`` increments and
``IRQ_STATUS.DEADLINE`` is set. The rule is applied with ``now`` in the first
clock in which the header is presented and with the ``RTT_MAX`` and
``MAC_MARGIN`` of the close. An ONU leaves idle a window that it can no
longer reach, and the burst monitor retires that window as missed.

A time load discards every window not yet in a map of which a record has been
presented, and every closed map of which no record has been presented, without
counting anything. A map whose header was presented is still sent whole.
REGISTER and DEREGISTER records in the queue are kept and go with the next map,
and so are those a discarded map held, in their order, because a lost
DEREGISTER leaves its ONU holding the LLID. The burst monitor forgets the
discarded windows as in the polling build. Windows placed after the load start
at or after the SEI carried through it (Grant timeline), so they never meet a
window of a map sent before the load.

The framed build adds two causes to commit validation (Configuration and
commit).

Registration and ranging
------------------------

A link enters RANGING at a commit. The ranging unit serves RANGING links one
at a time, lowest index first among those waiting. For each attempt it sends
a REGISTER record (the link, its ONU and LLID), then places a ranging window
for the link as a leader with ``RTT = RTT_MIN`` and
``G = RTT_MAX - RTT_MIN``, and sends its ranging GATE. The ONU answers with a
REGISTER_ACK at the window's transmit start.

Every attempt (first ranging, retry and reranging) uses, from its start to
its end, the values of ``RTT_MIN``, ``RTT_MAX``, ``RX_TOLERANCE`` and
``MISS_TIMEOUT`` and its ONU's ``laser_on``, ``sync``, ``report``,
``laser_off`` and ``guard`` that were active in the clock in which the
timeline takes the attempt's REGISTER record. These frozen values size and
place the ranging window, judge its REGISTER_ACK and time the attempt out.
A commit that lands before that clock applies to the attempt. A commit that
lands in that clock or later applies from the next attempt. The other
parameters of the placement (``GATE_LEAD``, ``MAC_MARGIN``, ``LOOKAHEAD``,
and the ``RX_TOLERANCE`` of the spacing bound, which becomes the window's
tolerance ``T``) are those of the clock in which the timeline takes the
ranging window's request, as for a discovery window.

At most one commit lands while a REGISTER record waits for the timeline.
After such a commit, the next commit is held at its cycle boundary until the
timeline has taken the REGISTER record and the ranging unit has read the
ONU entry again, a few clocks after the take. Ranging holds a commit in no
other case, so a commit that lands before the REGISTER record is offered to
the timeline, or in the clock in which the timeline takes it, holds none.

A REGISTER_ACK for the link answers the ranging window only when its
timestamp lies in ``[S - RTT_MIN, E - RTT_MIN]``, the window's transmit
interval at the ONU, compared wrap-safe. Any other REGISTER_ACK for the link
is ignored and counts nowhere. An answer is valid when its LLID matches, its
NACK bit is clear, its receive time lies in ``[S, E + RX_TOLERANCE]`` of the
ranging window and ``m = receive time - timestamp`` lies in
``[RTT_MIN, RTT_MAX]``. On a valid answer the link's RTT becomes ``m``,
its last demand zero, it becomes ACTIVE, a RANGED event is queued (info:
``m``), ``RANGE_OK`` increments, and the link gets a START re-poll.

The REGISTER_ACK check uses the frozen ``RX_TOLERANCE`` of the attempt. The
burst monitor judges the ranging window's segment with the window's ``T``
(Burst monitoring), which differs from the frozen value when a commit lands
between the REGISTER record and the placement of the ranging window. A
ranging link is not ACTIVE, so that judgement changes no miss count.

An attempt fails on an invalid answer or when ``now`` passes
``E + MISS_TIMEOUT`` without a valid one. The next attempt starts after a random
backoff of ``0`` to ``2^BACKOFF - 1`` TQ from a 16-bit LFSR, at most
65,535 TQ for ``BACKOFF`` above 16. After
``1 + RANGE_RETRIES`` failed attempts the link becomes FREE, a RANGE_FAIL
event is queued and ``RANGE_FAIL`` increments. A REGISTER_ACK for a link
that is not being ranged is ignored.

A REGISTER_REQ that discovery takes (Discovery) is pushed into the
registration FIFO with its MAC address, the measured
``receive time - timestamp`` saturated to 16 bits, and its receive time.
When the FIFO is full the entry is lost, ``REGF_OVF`` increments and
``IRQ_STATUS.OVERFLOW`` is set.

When ranging gives up, a DEREGISTER record is sent for the link before it
becomes FREE, so an ONU that did register but whose REGISTER_ACK was lost
releases the LLID. A waiting DEREGISTER is sent before any new ranging
attempt starts, so a link's DEREGISTER always leaves before its next
REGISTER.

A REGISTER_ACK that arrives before the ranging window has been placed is
ignored. A time load fails the current attempt once the timeline has taken its
ranging window's request, also a load of the value ``now`` already holds. It
counts as a failed attempt, so the next attempt follows the usual backoff, and
a load during a backoff ends it. The backoff starts when the attempt fails, so
a load after an invalid answer, or in a clock in which ``now`` has passed
``E + MISS_TIMEOUT``, ends the backoff that follows. The retry then starts as
soon as ``CTRL.ENABLE`` is 1, however long it was 0. An attempt whose ranging
window's request has not been taken goes on, because its window will be placed
on the new time base. While ``CTRL.ENABLE`` is 0 no attempt, retry or
DEREGISTER starts, and records already on their way finish. Software must not
give an LLID to another ONU within the MPCP registration timeout of the ONU
that last held it, because a lost DEREGISTER leaves that ONU holding the LLID
until it times out.

Configuration and commit
------------------------

Software never writes active state. Global parameters have a shadow register
and an active copy. The link table and the ONU table have a shadow and an
active copy of every entry, written and read whole through the staging
registers. A commit makes every shadow value active at once, at one polling
cycle boundary.

A write of 1 to ``COMMIT`` starts a commit unless one is already in progress,
in which case it is ignored. The commit proceeds as follows.

#. Validation. The shadow set is checked in this order, and the first
   failure ends the commit with ``COMMIT_STATUS.ERROR`` and its cause,
   ``COMMIT_ERR`` increments and ``IRQ_STATUS.COMMIT_ERR`` is set. Nothing
   active changes.

   .. list-table::
      :header-rows: 1

      * - cause
        - code
        - the commit fails when
      * - MODE
        - 10
        - ``MODE`` is 3
      * - RTT_RANGE
        - 9
        - ``RTT_MIN > RTT_MAX``
      * - GMAX
        - 3
        - ``GMAX > B``
      * - MARGIN
        - 5
        - ``MAC_MARGIN + KD_TL_OUT_LAT_TQ > GATE_LEAD``
      * - WEIGHT
        - 4
        - an enabled link has weight 0
      * - FA_PEAK
        - 2
        - tiered mode and an enabled link has ``P != 0`` and ``F + A > P``
      * - REBIND
        - 8
        - a link that is not FREE has a different ONU or LLID in shadow than
          in active
      * - DRAINING
        - 13
        - a link that is enabled in shadow is DRAINING in the clock after the
          response clock of the ``COMMIT`` write
      * - BASE_SUM
        - 1
        - the sum over enabled links of ``max(F + A, MIN_GRANT)`` (``F`` and
          ``A`` as zero outside tiered mode) exceeds ``B``
      * - LIMITED_SUM
        - 7
        - limited mode and the sum over enabled links of
          ``max(GMAX, MIN_GRANT)`` exceeds ``B``
      * - LOOKAHEAD
        - 6
        - ``LOOKAHEAD < GATE_LEAD + RTT_MAX + span``, where ``span`` is ``B``
          plus, for every enabled link, its ONU's
          ``laser_on + sync + report + laser_off + guard``, plus, when
          ``DISC_PERIOD`` is not zero, ``RTT_MAX - RTT_MIN + DISC_OH +
          DISC_SPREAD``
      * - MAP_LEAD
        - 11
        - framed build and ``MAP_LEAD < RTT_MAX + MAC_MARGIN + 16``, the
          16 TQ covering a late close (``KD_CE_MAP_LEAD``)
      * - FRAME_LEN
        - 12
        - framed build and ``FRAME_LEN`` below ``KD_FRAME_LEN_MIN`` (1024)
          (``KD_CE_FRAME_LEN``)

   All sums are exact. The polling build never reports causes 11 and 12.

#. The commit is pending until the intake reaches a cycle boundary. The
   intake holds the next request that would open a new cycle, or it is idle
   while no link is active, or while ``CTRL.ENABLE`` is 0 and no REPORT
   transferred while it was 1 remains to be issued. The commit also waits
   until no request of an older epoch than the current one remains between
   the intake and the timeline, while ranging holds it back after a commit
   that landed during a REGISTER record's wait (Registration and ranging),
   and while the discovery unit reads the ONU and LLID of a drained link for
   its DEREGISTER (below). It lands at the first boundary after all of
   these.
#. The commit lands in one clock, the swap clock, in which the values from
   before the commit are still active. At its end every global shadow value
   and every dirty table entry becomes active and the epoch increments, so
   the new values are active from the next clock, the first of the new
   epoch. ``COMMITS`` increments and ``IRQ_STATUS.COMMIT`` is set.
#. The state transitions of the commit are applied: an enabled FREE link
   enters RANGING and a disabled link that is not FREE enters DRAINING.
#. The held request is released and is checked again against the new state,
   so a link disabled by this commit is drained, not granted. In weighted and
   tiered mode (the mode of the new values) the release waits until the
   commit's table requests have been sent. In limited mode a request reads no
   level, so the release comes in the clock after the commit lands and the
   table requests take turns with REPORTs and re-polls at the intake. A table
   request and a request for the same link then pass the intake and reach
   allocation in the order in which they were issued, so the level table is
   right for a later change into weighted or tiered mode. An idle intake
   resumes issuing at the same point.

Every request is computed entirely from the values of the epoch in which it
was accepted, except ``RX_TOLERANCE``, whose value in the placement clock gives
the window's tolerance ``T`` and the spacing bound (Grant timeline). Requests
still in flight from before the commit use the old values, and the held
request and every later one use the new values. A grant already in the GATE
queue is still sent.

While a commit is in progress, a write to a shadow register or a table write
command is performed only after the commit has landed or failed, and its
AXI4-Lite write response is returned then. A table write is also delayed while
a request of the previous epoch is still in flight, because its old values
share the entry's memory. In both cases ``LINK_CMD.BUSY`` or ``ONU_CMD.BUSY``
reads 1 until the write is done.

A removed link drains. A DRAINING link takes no new grant. Its REPORT or
re-poll closes its token. Once it holds no token, no request and no pending
re-poll, its drain has finished and a DEREGISTER record is sent for it. The
link becomes FREE, a DRAIN_DONE event is queued and ``DRAIN_DONE``
increments in the clock in which the discovery unit takes that DEREGISTER,
which it does only while ``CTRL.ENABLE`` is 1 and no discovery request,
other DEREGISTER or ranging step holds its port. While ``CTRL.ENABLE`` is 0,
a link whose drain has finished therefore stays DRAINING, and a commit that
gives it another ONU or LLID fails with REBIND. A DRAINING link always becomes
FREE, so software adds a removed link again by a commit after its DRAIN_DONE.
Until then every commit with the link enabled in shadow fails with DRAINING.
No commit lands from the second clock after the take until the discovery unit
has read the link's ONU and LLID, and a commit that lands in the clock after
the take was checked while the link was DRAINING, so the record carries the
values of the link that drained.

Burst monitoring
----------------

The burst monitor checks every received segment against the windows the
timeline placed, retires every window, counts misses and detects rogue ONUs.

Expected windows. Every window the timeline places (GATE, ranging and
discovery) enters the expected-window list in placement order, which is start
order, with its type, link, ONU, serial, bundle flag, ``S``, ``E`` and
tolerance ``T``, the ``RX_TOLERANCE`` active in its placement clock (Grant
timeline, Spacing bound). Every rule of this section that judges a window
against ``RX_TOLERANCE`` uses that window's ``T``, whatever value is active
when the segment is judged. The
list holds ``KD_BMON_DEPTH`` (512) windows. When it is full the timeline waits.
When the timeline reclaims its last window, that window's entry is removed
from the tail of the list before any later window is added. When the GATE
queue cancels any other window, its entry is marked cancelled. A time load
empties the list without counting anything. Any other window stays listed
until it retires, matched or not, so ``MISS_TIMEOUT`` must be short enough
that fewer than 512 windows lie, wholly or in part, within any span of
``MISS_TIMEOUT + LOOKAHEAD`` TQ, or placement waits for retirements (Grant
timeline). No commit check enforces this.

Segments. ``s_burst`` carries one record per received segment, in receive
order. A record whose type is not BURST is dropped and counted as
``BURST_DROP``. While ``CTRL.ENABLE`` is 0 every record is accepted and
dropped the same way. ``CTRL.ENABLE`` is judged at the ``s_burst`` transfer,
with the written value from the response clock of a ``CTRL`` write on, as for
REPORTs (Intake). Otherwise a segment ``[bs, be)`` from link ``l`` is
judged against a few windows of the list, starting from the cursor window. The
cursor window is the first window of the list whose ``E + T`` is not
before ``bs``. The windows judged are the cursor window, the window after it,
and every later window whose span ``[S - T, E + T]``
holds ``bs``, up to ``KD_BMON_JUDGE`` (8) windows from the cursor window on.
Among the windows judged, the own windows of the segment are those of link
``l`` that are not discovery windows, not cancelled and not yet matched. The
segment is judged against the first own window, in list order, for which it is
on time, and when it is on time for none of them, against the first own
window:

.. list-table::
   :header-rows: 1

   * - case
     - outcome
     - action
   * - the segment lies in a discovery window (``S <= bs < E``)
     - discovery
     - a segment with status collision or errored counts ``DISC_COLL`` and
       delays the next discovery window; nothing else
   * - the segment has an own window, and ``|bs - S| <= T`` for
       the window it is judged against
     - on time
     - ``BURST_OK``, the link's miss count clears
   * - as above with ``bs < S - T``
     - early
     - ``BURST_EARLY``, one miss
   * - as above with ``bs > S + T``
     - late
     - ``BURST_LATE``, one miss
   * - the source is undecoded (``unknown`` set) and the segment is in no
       discovery window
     - rogue, undecoded
     - ``ROGUE``, ROGUE event with ONU ``0xFF``, ``IRQ_STATUS.ROGUE``
   * - any other segment whose status is good: the segment has no own
       window, and its ONU differs from the ONU of every window judged that
       the segment overlaps, or the segment overlaps no window judged
     - rogue
     - ``ROGUE``, ROGUE event with the ONU of ``l``, ``IRQ_STATUS.ROGUE``,
       and that ONU is blocked
   * - any other segment
     - ignored
     - none

A segment with no own window that lies in a window of another link of its
ONU is ignored. The status of a segment matters only in a discovery window
and in the rogue row of the table. A segment with status collision or
errored is judged on time, early or late against its own window like a good
one, because it still shows that the ONU answered its GATE. With no own
window and outside a discovery window it is ignored, unless its source is
undecoded.

A window is matched by its first on-time, early or late segment. From then
on it is no longer an own window of any segment, but it still counts as a
window judged for the overlap rule. A later segment of its link is therefore
judged against another own window of the link when one is among the windows
judged. Otherwise it is ignored when it overlaps the matched window, even
when it overlaps a window of another ONU too, because it stays inside time
granted to its own ONU. With status good it is a rogue when it overlaps only
windows of other ONUs, or no window. A bundle follower is matched by its own
segment, which carries the continuation flag.

Some cases need a closer rule:

* A ranging window expects its segment anywhere in the window, because the
  ONU's RTT is not known yet. A segment from its link is on time when ``bs``
  lies in ``[S - T, E + T]``, early before that and late after it.
* A matched or cancelled window that ends at or before ``bs`` is passed over
  when the cursor window is chosen. Without this rule a bundle follower
  shorter than its ``T`` would fall behind its leader and the window
  before it, and its own segment would be judged rogue.
* A segment overlaps a window when ``bs < E`` and ``be > S``. Only the
  windows judged count, and a cancelled window counts as no window, because
  its GATE never left.
* A window whose span holds ``bs`` but that lies more than
  ``KD_BMON_JUDGE - 1`` windows after the cursor window is not judged, and
  the segment is judged as if it were not there. The cursor window and the
  window after it are judged whatever their spans, so a segment more than
  ``T`` early or late for one of them is still counted early or
  late.
* A window whose span holds ``bs`` is always among the windows judged,
  because of the spacing rule (Grant timeline, Spacing bound), also with
  windows of two tolerances in the list.
* Within that bound, windows closer together than their ``T`` do not disturb
  each other. When one of them is missing, a segment that is on time for
  another is judged against that window (``BURST_OK``, the miss count clears),
  and the missing window retires with ``BURST_MISS`` and one miss. Neither
  raises a rogue alarm.
* A link index that is not below the number of links counts as undecoded.
* After a time load, a segment that matches no window and begins before the
  start of the first window placed after the load is ignored, because it
  answers a GATE or map sent before the load. Until a window has been placed
  after the load, every such segment is ignored.
* A segment still being judged when a time load arrives is dropped without
  counting anything. ``s_burst_tready`` is low in the clock of the load and
  the clock after it.

Retirement. A window retires when ``now`` passes ``E + MISS_TIMEOUT``. Windows
retire in list order, one at a time between segments, so when many short
windows end together a retirement can come some tens of clocks late, and a
segment taken in that time is judged before it. A GATE window that was not
cancelled gives its link a RETIRE re-poll with the window's serial, whatever
its outcome. When the link no longer awaits that window (its REPORT was
accepted), the re-poll is not stored (Re-polls), so it is neither served nor
counted. A GATE window that no segment matched counts ``BURST_MISS`` and one
miss. Ranging and discovery windows retire without a re-poll or a miss, because
the ranging unit times out its own windows. A cancelled window retires
silently.

Misses. Each link has an 8-bit miss count, cleared when the link enters ACTIVE
and by every on-time segment. Each miss increments it, saturating. When a miss
makes it exceed ``MISS_LIMIT`` while the link is ACTIVE, the link becomes
QUARANTINED, ``MISS_QUAR`` increments, a MISS_QUAR event is queued (info: the
miss count) and ``IRQ_STATUS.QUARANTINE`` is set. The link's token then
closes through its RETIRE re-poll, and the ranging unit reranges it. With
``MISS_LIMIT`` at 255 the count stays at 255 and never exceeds it, so misses
never quarantine the link.

Blocking. A blocked ONU gets no grant. The intake treats its links as not
active, so their REPORTs are dropped as ``DROP_STATE`` and their windows
close without a grant. A GATE record of a blocked ONU that reaches the output
register stage of the GATE queue is cancelled there as if late, and counts
``GATE_CANCEL``, but does not set ``IRQ_STATUS.DEADLINE``. A record already
presented still leaves. Software clears the block by writing
``ONU_UNBLOCK``, and every link then gets a START re-poll. When a rogue alarm
blocks an ONU in the clock in which software unblocks it, the ONU stays
blocked.

Discovery
---------

While ``DISC_PERIOD`` is not zero and ``CTRL.ENABLE`` is 1, the ranging unit
opens a discovery window every ``DISC_PERIOD`` TQ. The first one is requested
when ``DISC_PERIOD`` becomes nonzero in the active set, and each next one
``DISC_PERIOD`` TQ after the previous request, or later by a random backoff
after a collision. A discovery window is placed as a leader with
``RTT = RTT_MIN`` and ``G = RTT_MAX - RTT_MIN + DISC_OH + DISC_SPREAD`` and
no ONU overheads, and its discovery GATE carries link 0, ONU 0, the broadcast
LLID and serial 0. ``DISC_OPEN`` counts the windows placed. A discovery window
is never cancelled for a late deadline: like REGISTER records it takes the
``now`` at which the timeline placed it as its deadline. Its ONU field names
no ONU, so a blocked ONU 0 does not cancel it either.

A request is made in the clock in which the timeline takes it, and the next
period is counted from ``now`` in that clock. A request that falls due while
``CTRL.ENABLE`` is 0 is made once ``CTRL.ENABLE`` is 1 again. A time load
counts as a request and makes the next discovery window due at once. A gap
between requests above 2^31 - 1 TQ is cut to 2^31 - 1 TQ, which keeps the
wrap-safe time compare valid.

Open windows. The ranging unit keeps every discovery window whose
REGISTER_REQs can still arrive in a table of ``KD_DISC_OPEN`` (8) entries. A
window enters the table within 2 clocks of the clock in which it enters the
burst monitor's expected-window list (Burst monitoring), which can come
several clocks after its placement clock (Grant timeline). The entry holds
``S``, ``E + RX_TOLERANCE`` and ``E + RX_TOLERANCE + RTT_MAX``, both
parameters being those active in the placement clock, so ``RX_TOLERANCE``
here is the window's tolerance ``T`` (Grant timeline, Spacing bound). The
entry leaves when ``now`` passes ``E + RX_TOLERANCE + RTT_MAX`` (wrap-safe
compare), at most 4 clocks after ``now`` has passed it, and a commit that
lands meanwhile does not change it. A time load empties the table, also a
load of the value ``now`` already holds.

A discovery request counts against the table from the clock in which it
starts until its window enters the table. A request that falls due while
the entries and the request in flight fill the table waits until an entry
leaves, and the next period is then counted from the clock in which the
timeline takes it, as for any request. A placed window therefore always
finds a free entry, and no commit check bounds ``DISC_PERIOD`` against the
table.

A REGISTER_REQ whose receive time is earlier than its timestamp is dropped as
``DROP_MALF``, because its round-trip time would be negative. This check comes
first. Otherwise the REGISTER_REQ is taken when its receive time lies in
``[S, E + RX_TOLERANCE]`` of any window in the table, and while ``DISC_PERIOD``
is zero it is always taken. A REGISTER_REQ that is not taken is dropped as
``DROP_WINDOW``, also when the table is empty. A window is seen by every
REGISTER_REQ whose ``s_rpt`` transfer comes while ``now`` is at least 4 TQ
before its ``E + RX_TOLERANCE + RTT_MAX``, and by none whose transfer comes 8
clocks or more after ``now`` has passed it. Every REGISTER_REQ counts
``REG_REQ``. A taken REGISTER_REQ is pushed into the registration FIFO as
stated under Registration and ranging.

Two ONUs that answer one discovery window can collide. The receiver then
reports a segment with status collision or errored, the burst monitor counts
``DISC_COLL`` and tells the ranging unit, and the next discovery window opens
``k * DISC_PERIOD`` TQ later than it would have, with ``k`` from 1 to 4 taken
from two bits of the 16-bit LFSR. Only the first collision reported after a
request counts. If the next request has already started when it is reported,
the request after it is delayed instead.

A commit that lands while a discovery window is placed neither moves nor
drops it, nor changes its entry in the table, and the window period
continues from the previous request. When the commit changes
``DISC_PERIOD``, the next window is requested the new period after the
previous request.

Reranging
---------

The ranging unit serves QUARANTINED links like RANGING links, lowest index
first, once the link holds no token and no request and has no pending
re-poll. It moves the link to RANGING and runs the ranging attempts of
Registration and ranging, REGISTER record first, so the ONU registers the
link again, each attempt with the values frozen at its REGISTER record. A
reranged link that succeeds becomes ACTIVE with its new RTT and
gets a START re-poll, and one that fails after its retries gets a DEREGISTER
and becomes FREE. Events and counters are those of a first ranging
(``RANGE_OK`` and RANGED, or ``RANGE_FAIL`` and RANGE_FAIL). While
``CTRL.ENABLE`` is 0 no reranging starts.

Statistics
----------

The statistics unit keeps three 48-bit counters per link, the polling cycle
time and a utilization figure. Amounts are data quanta, the TQ of payload
time without overheads and report time.

.. list-table::
   :header-rows: 1

   * - counter
     - adds
     - when
   * - granted
     - ``G`` of a GATE record, or the data quanta of a GATE map entry
     - the record is presented on ``m_gate`` or ``m_map``
   * - used
     - ``min(U, G)``, with ``U`` the used quanta of the segment (``s_burst``
       bits 87:64) and ``G`` the window's data quanta
     - the burst monitor matches the window with an on-time, early or late
       segment
   * - wasted
     - ``G - min(U, G)`` for a matched window, and ``G`` for a GATE window
       that retires unmatched and not cancelled
     - the window is matched, or it retires

Cancelled windows count in none of them, and each part of a split window
counts with its own data quanta. Once every window of a link has retired,
its granted amount equals used plus wasted, unless a time load made the burst
monitor forget windows whose records had already been presented. Counters
saturate at 2^48 - 1. An update reaches the unit at most ``KD_STAT_LAT`` (8)
clocks after the presentation, match or retirement that causes it.

Reading. A write to ``STAT_CMD`` with a link index in bits 7:0 copies the
link's three counters into ``STAT_DATA0`` to ``STAT_DATA5``, and with bit 8
set also clears them in the same step. ``BUSY`` (bit 31) reads 1 until the
data registers hold the snapshot, at most 16 clocks, and a write while
``BUSY`` returns ``SLVERR`` and is ignored. The snapshot takes its place in
the unit's order of updates. An update that reached the unit before it, or in
the same clock, is in the snapshot and cleared with it, and a later one
counts into the next snapshot, so reading with bit 8 set sees every amount
exactly once. ``CNT_CLEAR`` clears the counters of every link in one clock,
together with the four cycle registers, and takes its place in the order of
updates like a snapshot: an update that reached the unit before it or in the
same clock is cleared, and a snapshot after it sees only later updates. It
leaves ``STAT_DATA0`` to ``STAT_DATA5`` and the utilization registers as they
are.

Polling cycle time. At every opening of a polling cycle (see Polling cycle)
the time since the previous opening becomes ``CYCLE_LAST``, ``CYCLE_MIN`` and
``CYCLE_MAX`` follow it, and ``CYCLE_COUNT`` increments (wrapping). The time
of an opening is ``now`` in the clock in which the intake decides the
request that opens the cycle, also when that request is a held request whose
re-check drains or drops it. While allocation does not hold the intake, that
clock is at most 16 clocks after the ``s_rpt`` transfer of a REPORT. The
first opening after reset, ``CNT_CLEAR``, a time load or a rise of
``CTRL.ENABLE`` gives no time. After reset and ``CNT_CLEAR``,
``CYCLE_LAST`` and ``CYCLE_MAX`` read 0 and ``CYCLE_MIN`` reads 0xFFFFFFFF.

``CYCLE_COUNT`` counts every opening, also one that gives no time, and
``CNT_CLEAR`` sets it to 0. An opening in the clock of a time load, of
``CNT_CLEAR`` or of the rise of ``CTRL.ENABLE`` gives no time and is not the
reference for the next one, so the opening after it gives no time either. An
opening in the clock of ``CNT_CLEAR`` is not counted.

Utilization. ``UTIL_INTERVAL`` sets an interval ``I`` in TQ (bits 30:0).
Writing a nonzero value starts the first interval at the ``now`` of the
write, and writing 0 stops the measurement. The sums follow the receive
timeline, so they count windows as the burst monitor finishes them. When
``now`` reaches the interval's start plus ``I``, the used plus wasted quanta
of the window-use updates that reached the unit in the interval go to
``UTIL_GRANTED``, their used quanta go to ``UTIL_USED``, ``UTIL_SEQ``
increments and the next interval starts there. A time load drops
the interval in progress and starts the next at the new ``now``. Both sums
saturate at 2^32 - 1. An amount counts in the interval in which it reaches
the statistics unit, and one that arrives in the first clock in which
``now`` has reached the end still counts in the interval that ends. The
measurement runs on while ``CTRL.ENABLE`` is 0, and ``CNT_CLEAR`` leaves it
alone. ``UTIL_GRANTED / I`` is the port's granted utilization.

Registers
---------

Registers are 32 bits wide at word-aligned byte offsets. A write-only
register reads 0 with ``OKAY``, and an address that is not word aligned
returns ``SLVERR``. The slave takes one write and one read at a time: a new
write address or data is accepted only after the previous write response,
and read data follows the read address by two clocks. A write to ``COMMIT``
while a table command is still running completes, with its response, only
after that command, so validation never sees a half-written entry.
``LINK_CMD`` and ``ONU_CMD`` keep separate BUSY bits, and when both are
waiting the link command is served first. Reads and writes of
an address not listed return ``SLVERR``, with read data 0 and the write
ignored. A write to a read-only register is ignored with ``OKAY``. Write
strobes are honoured on read-write registers and ignored by command
registers.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - reset
     - contents
   * - 0x000
     - ID
     - RO
     - 0x4B444241
     - block identifier
   * - 0x004
     - VERSION
     - RO
     - 0x00020000
     - register map version
   * - 0x008
     - CTRL
     - RW
     - 0
     - bit 0 ENABLE; a 0 to 1 change gives every link a START re-poll
   * - 0x00C
     - BUILD
     - RO
     - build
     - bit 0 framed build, bits 15:8 number of ONUs less one, bits 24:16
       number of links
   * - 0x010
     - COMMIT
     - WO
     -
     - write 1 to bit 0 to start a commit
   * - 0x014
     - COMMIT_STATUS
     - RO
     - 0
     - bit 0 pending, bit 1 busy (commit in progress), bit 2 error (last
       commit failed), bits 7:4 cause, bits 15:8 epoch; error and cause
       clear when the next commit starts, so a landed commit reads cause 0
   * - 0x018
     - CNT_CLEAR
     - WO
     -
     - write 1 to bit 0 to clear every counter
   * - 0x020
     - IRQ_STATUS
     - RW1C
     - 0
     - sticky interrupt causes, see below
   * - 0x024
     - IRQ_ENABLE
     - RW
     - 0
     - one enable per cause
   * - 0x030
     - LINK_CMD
     - RW
     - 0
     - bits 7:0 index, bit 8 read the active copy, bit 9 write, bit 31 BUSY
       (RO); a write starts the command, and a write while BUSY returns
       ``SLVERR`` and is ignored
   * - 0x034 to 0x040
     - LINK_DATA0 to LINK_DATA3
     - RW
     - 0
     - staging words 0 to 3 of a link entry
   * - 0x044
     - LINK_STATUS
     - RO
     - 0
     - from the last read command: bits 2:0 state, bit 3 ONU blocked, bit 4
       awaiting, bit 5 busy, bit 6 dirty, bit 7 active bank, bits 15:8 serial,
       bits 31:16 RTT
   * - 0x048
     - LINK_DYN
     - RO
     - 0
     - from the last read command: bits 23:0 last demand, bit 31 RTT valid
   * - 0x050
     - ONU_CMD
     - RW
     - 0
     - as ``LINK_CMD``, index in bits 6:0
   * - 0x054 to 0x05C
     - ONU_DATA0 to ONU_DATA2
     - RW
     - 0
     - staging words of an ONU entry
   * - 0x060
     - ONU_UNBLOCK
     - WO
     -
     - write an ONU index to clear its block
   * - 0x064 to 0x070
     - ONU_BLOCKED0 to ONU_BLOCKED3
     - RO
     - 0
     - blocked bit of ONU ``32k + b`` in word k, bit b
   * - 0x080
     - REGF_STATUS
     - RO
     - 0
     - bits 4:0 number of entries
   * - 0x084 to 0x08C
     - REGF_DATA0 to REGF_DATA2
     - RO
     - 0
     - head entry: MAC bits 31:0; MAC bits 47:32 in 15:0 and RTT in 31:16;
       receive time. Reading REGF_DATA2 removes the entry
   * - 0x090
     - EVT_STATUS
     - RO
     - 0
     - bits 5:0 number of entries
   * - 0x094
     - EVT_DATA
     - RO
     - 0
     - head event, 0 when empty; reading it removes the entry
   * - 0x0A0
     - STAT_CMD
     - RW
     - 0
     - bits 7:0 link index, bit 8 clear with the read, bit 31 BUSY (RO); a
       write starts the snapshot, and a write while BUSY returns ``SLVERR``
       and is ignored
   * - 0x0A4 to 0x0B8
     - STAT_DATA0 to STAT_DATA5
     - RO
     - 0
     - snapshot: granted bits 31:0, granted bits 47:32 in 15:0, used bits
       31:0, used bits 47:32, wasted bits 31:0, wasted bits 47:32
   * - 0x0C0
     - CYCLE_LAST
     - RO
     - 0
     - last polling cycle time in TQ
   * - 0x0C4
     - CYCLE_MIN
     - RO
     - 0xFFFFFFFF
     - shortest polling cycle time
   * - 0x0C8
     - CYCLE_MAX
     - RO
     - 0
     - longest polling cycle time
   * - 0x0CC
     - CYCLE_COUNT
     - RO
     - 0
     - polling cycles opened
   * - 0x0D0
     - UTIL_INTERVAL
     - RW
     - 0
     - utilization interval in TQ in bits 30:0, 0 for none
   * - 0x0D4
     - UTIL_GRANTED
     - RO
     - 0
     - granted quanta of the windows finished in the last complete interval
   * - 0x0D8
     - UTIL_USED
     - RO
     - 0
     - used quanta of the last complete interval
   * - 0x0DC
     - UTIL_SEQ
     - RO
     - 0
     - complete intervals, wrapping
   * - 0x0E0
     - FRAME_NUMBER
     - RO
     - 0
     - earliest open frame (framed build, 0 in the polling build)
   * - 0x0E4
     - FRAME_START
     - RO
     - 0
     - its start time (framed build, 0 in the polling build)
   * - 0x100 + 4i
     - shadow parameter i
     - RW
     - see below
     - global parameter i, shadow copy
   * - 0x180 + 4i
     - active parameter i
     - RO
     - see below
     - global parameter i, active copy
   * - 0x200 + 4i
     - counter i
     - RO
     - 0
     - 32-bit saturating event counter i, i below 36

Link entry
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - word
     - bits
     - field
   * - 0
     - 14:0
     - LLID
   * - 0
     - 22:16
     - ONU index
   * - 0
     - 31:24
     - weight w, 1 to 255
   * - 1
     - 23:0
     - fixed bandwidth F per cycle
   * - 1
     - 31
     - enable
   * - 2
     - 23:0
     - assured bandwidth A per cycle
   * - 3
     - 23:0
     - peak bandwidth P per cycle, 0 for no cap

Bits 31:24 of words 2 and 3 are reserved for software. They read as written
and the hardware ignores them. Every other bit not listed reads 0 and is
ignored on write, in link and ONU entries alike.

ONU entry
~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - word
     - bits
     - field (TQ)
   * - 0
     - 15:0
     - guard g
   * - 0
     - 31:16
     - report time r
   * - 1
     - 15:0
     - laser on
   * - 1
     - 31:16
     - laser off
   * - 2
     - 15:0
     - sync

Table commands
~~~~~~~~~~~~~~

A write command copies the staging words into the shadow copy of the entry
and marks the entry dirty. A read command loads the staging words from the
shadow copy (the active copy for an entry that is not dirty) or, with bit 8
set, from the active copy, and snapshots the link's status and dynamic words.
``BUSY`` reads 1 from the command write until the staging words are valid or
the write is done.

Global parameters
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - i
     - name
     - bits
     - reset
     - meaning
   * - 0
     - MODE
     - 1:0
     - 0
     - 0 limited, 1 weighted max-min, 2 tiered SLA
   * - 1
     - GMAX
     - 23:0
     - 7812
     - limited-mode cap per grant
   * - 2
     - CYCLE_BUDGET
     - 23:0
     - 125000
     - budget B per polling cycle
   * - 3
     - MIN_GRANT
     - 23:0
     - 0
     - minimum grant per active link per cycle
   * - 4
     - QUANTA_SCALE
     - 16:0
     - 3277
     - TQ per byte times 2^16
   * - 5
     - GATE_LEAD
     - 15:0
     - 256
     - time from placement to the earliest GATE departure
   * - 6
     - MAC_MARGIN
     - 15:0
     - 64
     - deadline margin before the ONU transmit start
   * - 7
     - LOOKAHEAD
     - 31:0
     - 262144
     - furthest a timeline-set start may lie ahead of ``now``
   * - 8
     - RTT_MIN
     - 15:0
     - 0
     - shortest round-trip time
   * - 9
     - RTT_MAX
     - 15:0
     - 12500
     - longest round-trip time
   * - 10
     - RX_TOLERANCE
     - 15:0
     - 8
     - receive tolerance
   * - 11
     - DRIFT_LIMIT
     - 15:0
     - 16
     - largest RTT change accepted in one REPORT
   * - 12
     - MISS_TIMEOUT
     - 15:0
     - 1000
     - time after a window's end at which it retires
   * - 13
     - MISS_LIMIT
     - 7:0
     - 3
     - misses tolerated before quarantine
   * - 14
     - RANGE_RETRIES
     - 3:0
     - 3
     - ranging retries after the first attempt
   * - 15
     - DISC_PERIOD
     - 31:0
     - 0
     - discovery window period, 0 for none
   * - 16
     - DISC_OH
     - 15:0
     - 64
     - REGISTER_REQ time and ONU overheads of a discovery window
   * - 17
     - DISC_SPREAD
     - 15:0
     - 0
     - ONU random offset span
   * - 18
     - BACKOFF
     - 4:0
     - 6
     - log2 of the random backoff span in TQ
   * - 19
     - FRAME_LEN
     - 23:0
     - 7812
     - frame length (framed build)
   * - 20
     - MAP_LEAD
     - 15:0
     - 12800
     - map lead before the frame start (framed build)

Bits above a parameter's width read as 0 and are ignored on write.

Interrupts and events
~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - bit
     - cause
     - set when
   * - 0
     - COMMIT
     - a commit landed
   * - 1
     - COMMIT_ERR
     - a commit failed validation
   * - 2
     - EVENT
     - an event entered the event FIFO
   * - 3
     - REGFIFO
     - an entry entered the registration FIFO
   * - 4
     - OVERLAP
     - the overlap guard fired
   * - 5
     - DEADLINE
     - a GATE was cancelled at its deadline, or a map was late
   * - 6
     - OVERFLOW
     - an entry was lost because the event or registration FIFO was full
   * - 7
     - TIME_LOAD
     - a time load restarted polling
   * - 8
     - ROGUE
     - the burst monitor raised a rogue alarm
   * - 9
     - QUARANTINE
     - a link was quarantined, after a drift or after misses

Event FIFO entries (32 entries) carry a code in bits 31:28, information in
bits 23:8 and a link or ONU index in bits 7:0. Codes: 1 QUARANTINE (link),
2 ROGUE (ONU, or 0xFF when undecoded), 3 RANGE_FAIL (link), 4 DRAIN_DONE
(link), 5 RANGED (link, RTT), 6 OVERLAP (link), 7 MISS_QUAR (link, miss
count). An event whose information is not listed carries 0 in bits 23:8.
Events from one source enter the FIFO in the order they were raised.
An event that finds the FIFO full is lost, ``EVT_OVF`` increments and
``IRQ_STATUS.OVERFLOW`` is set. Every event raised is either queued or
counted in ``EVT_OVF``, also when several are raised close together.

Counters
~~~~~~~~

.. list-table::
   :header-rows: 1

   * - i
     - name
     - counts
   * - 0
     - RPT_ACCEPT
     - REPORTs accepted
   * - 1
     - DROP_MALF
     - malformed records
   * - 2
     - DROP_DISABLE
     - REPORTs dropped while disabled
   * - 3
     - DROP_STATE
     - requests for links in the wrong state
   * - 4
     - DROP_TOKEN
     - REPORTs without a token
   * - 5
     - DROP_WINDOW
     - REPORTs outside their window
   * - 6
     - DROP_LLID
     - REPORTs with the wrong LLID
   * - 7
     - DROP_STALE
     - stale re-polls
   * - 8
     - DROP_DRIFT
     - REPORTs past the drift limit
   * - 9
     - QUEUE_SAT
     - demands saturated to 24 bits
   * - 10
     - GATE_SENT
     - records sent on ``m_gate``, or entries sent on ``m_map`` (framed
       build)
   * - 11
     - GATE_CANCEL
     - records cancelled in the GATE queue, late or of a blocked ONU
   * - 12
     - OVERLAP
     - overlap guard faults
   * - 13
     - BURST_DROP
     - burst records dropped (not BURST, or while disabled)
   * - 14
     - REPOLL
     - re-polls accepted
   * - 15
     - COMMITS
     - commits landed
   * - 16
     - COMMIT_ERR
     - commits failed
   * - 17
     - RANGE_OK
     - rangings completed
   * - 18
     - RANGE_FAIL
     - rangings failed
   * - 19
     - DRAIN_DONE
     - drains completed
   * - 20
     - REG_REQ
     - REGISTER_REQs received
   * - 21
     - EVT_OVF
     - events lost
   * - 22
     - REGF_OVF
     - registrations lost
   * - 23
     - TIME_LOAD
     - time loads
   * - 24
     - BURST_OK
     - segments on time
   * - 25
     - BURST_EARLY
     - segments early
   * - 26
     - BURST_LATE
     - segments late
   * - 27
     - BURST_MISS
     - GATE windows retired without a segment
   * - 28
     - ROGUE
     - rogue alarms
   * - 29
     - MISS_QUAR
     - links quarantined after misses
   * - 30
     - DISC_OPEN
     - discovery windows placed
   * - 31
     - DISC_COLL
     - collisions in discovery windows
   * - 32
     - MAP_SENT
     - maps sent (framed build)
   * - 33
     - MAP_LATE
     - maps whose header was presented after its deadline (framed build)
   * - 34
     - MAP_FULL
     - windows moved to the next frame because a map was full (framed build)
   * - 35
     - FRAME_SPLIT
     - windows split at a frame end (framed build)

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - meeting
     - outcome
   * - shadow write against a commit
     - the write waits until the commit has landed or failed, so it belongs
       to the next commit
   * - table read command against a hardware update
     - the status fields of one read are taken within a few clocks of each
       other, and the order against an update in those clocks is free
   * - REPORT against a re-poll for one link
     - the intake takes one first; the other stalls until the token is
       updated and is then checked against it, so at most one is granted
   * - cancellation against sending
     - decided once, when the record would move to the output register; a
       presented record is always sent
   * - commit against an open discovery window
     - as stated under Discovery
   * - commit against a ranging attempt
     - the attempt keeps the values active when its REGISTER record was
       taken; the commit applies from the next attempt
   * - time load against a REGISTER_ACK for the link being ranged
     - a load from the clock of the record's ``s_rpt`` transfer to 3 clocks
       after it comes first, so the attempt fails, the answer is ignored and
       the usual backoff follows; a later load comes after the answer
   * - discovery request against a full open-window table
     - as stated under Discovery
   * - REGISTER_REQ against a discovery window leaving the table
     - as stated under Discovery
   * - time load against outstanding windows
     - as stated under Time load; nothing placed before the load is
       retired, missed or reclaimed afterwards
   * - two units changing one link's state
     - commit, then intake, then burst monitor, then ranging, then drain
       check
   * - AXI4-Lite read and write in the same clock
     - both served, and the read returns the value from before the write
   * - interrupt cause and its W1C clear in the same clock
     - the bit stays set
   * - counter increment and ``CNT_CLEAR`` in the same clock
     - the counter reads 0 afterwards
   * - staging-word write and the result of a table read command in the
       same clock
     - the read result is kept and the software write is lost
   * - statistics update and ``STAT_CMD`` or ``CNT_CLEAR``
     - as stated under Statistics
   * - frame close and a window being handed over
     - the close waits until the window is in its map, so no window enters
       a closed frame

Latency and throughput
----------------------

With 256 active links, each REPORT yields its GATE record within 96 clocks, and
the block sustains one REPORT every 32 clocks. The latency runs from the
REPORT's ``s_rpt`` transfer to the first clock in which its GATE record is
presented on ``m_gate``, in every mode, with REPORTs arriving at one every 32
clocks on average over every 64 clocks and at most two within any 16 clocks.
The intake accepts a record at least every 16 clocks, and the level table
accepts a granting request at least every 24 clocks.

A GATE delayed by either of these is outside the figure:

* backpressure on ``m_gate`` (``m_gate_tready`` low),
* a grant held by the lookahead limit.

Two cases miss the figure. After a restart (a rise of ``CTRL.ENABLE``, an
``ONU_UNBLOCK`` or a time load), a REPORT that waits in the intake for the
re-polls of unserved links (Intake), and every REPORT behind it, can take
longer than 96 clocks. In weighted or tiered mode, a commit that
changes more than a few keys holds the commit-point request and the REPORTs
behind it while the table requests are sent, as described below. In limited
mode the target holds for REPORTs that arrive during a commit, whatever the
number of keys the commit changes.

At a commit point in weighted or tiered mode, the held request waits while
the intake sends the commit's table requests, one for each of the ``n``
links whose key the commit changes (see Allocation). From the clock in which
the commit lands to the release of the held request takes at most
``8 + 4n`` clocks, while allocation takes each table request in the clock it
is offered, and 3 clocks when ``n`` is 0. The intake sends one table request
every 3.4 clocks on average. When allocation takes table requests more
slowly than that, its rate sets the hold. The held request is then released
into a pipeline that is otherwise idle, so its GATE follows its ``s_rpt``
transfer by the normal latency plus the wait for the cycle boundary and the
hold, which exceeds 96 clocks for ``n`` above about 6.

During a hold the intake goes on taking REPORTs and re-polls behind the held
request, in the usual order, until four requests (the held one included) wait
between its table reads and its decision. The next REPORT then stays in the
input register and ``s_rpt_tready`` is low until the held request has been
released and the request behind it decided. Records that the intake drops at
once (malformed records, and REPORTs transferred while ``CTRL.ENABLE`` is 0)
and REGISTER_REQ or REGISTER_ACK records are taken as usual while the input
register is free. When the commit lands on an idle intake (Configuration and
commit), no request is issued from the hold until the release, so a REPORT that
arrives then waits in the input register with ``s_rpt_tready`` low.

These figures are for the polling build. In the framed build a window leaves
with its frame's map, so the time from a REPORT to its map entry depends on
``FRAME_LEN`` and ``MAP_LEAD`` and has no fixed bound. The README gives the
figure the framed tests measure.
