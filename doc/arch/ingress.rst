Ingress unit (gr_ingress)
=========================

``gr_ingress`` terminates the rx AXI4-Stream of one port. It checks the routing
header in beat 0, cuts the packet into two-beat cells for the input buffer,
asks the route unit for the output, and sends one packet record per packet to
the input buffer once both the last cell and the route answer are known. It
also forwards the input buffer's credit grants to the link partner, passes the
partner's credit releases back to the input buffer, and keeps its own count of
outstanding credits per VC to catch overruns. The input buffer's credit policy
(``gr_ibuf_credit``) is described at the end of this note.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Signal
     - Direction
     - Use
   * - ``rx_valid``, ``rx_ready``, ``rx_beat``
     - in, out, in
     - AXI4-Stream beats with data, keep, last, err and VC
   * - ``rx_crd``
     - out
     - credits to the link partner
   * - ``crd_grant``, ``crd_enable``
     - in, out
     - grants from the input buffer, and whether it may grant
   * - ``rt_req``, ``rt_rsp``
     - out, in
     - header to the route unit and its answer
   * - ``ib_cell``, ``ib_pkt``
     - out
     - cells and packet records to the input buffer
   * - ``rx_rls``
     - in
     - credits the partner gives back, count 1 to 16
   * - ``crd_release``
     - out
     - the same releases, clipped to what is outstanding, to the input buffer
   * - ``drop``
     - out
     - one record per dropped packet with its cause and the header class
   * - ``link_up``, ``port_ready``
     - in, out
     - link state from the MAC, and port enabled and initialized

Beat acceptance and cells
-------------------------

The unit keeps a slot phase flop, reset to 0 (the first cycle of a slot). The
first beat of a cell is accepted only in phase 1 and the second beat only in
phase 0. ``rx_ready`` is a register that follows this rule, and it is low in
reset and whenever ``cfg.port_en[port_index]`` or ``init_done`` was low in the
cycle before, so it is never high while ``port_ready`` is low. A stream that sends back to back therefore runs
at a beat per cycle, and a packet with an odd number of beats costs one idle
cycle before the next packet starts.

Beats of a cell are written into two capture registers (``lo_q`` for the first
beat, ``hi_q`` for the second), and ``ib_cell.data`` is read straight from them.
The presentation decision is made in phase 0, either when the second beat is
accepted or, for a one-beat last cell, in the cycle after its beat. So every
cell is shown in phase 1, which is at most one cell per slot. The capture
registers are not written again until after that cycle, so they need no copy.
The upper half of a one-beat cell is stale data.

Timing for a packet whose beat 0 is accepted in cycle t:

.. list-table::
   :header-rows: 1

   * - Cycle
     - Two-beat first cell
     - One-beat packet
   * - t (phase 1)
     - beat 0 into ``lo_q``, header checks, both into the header registers
     - beat 0 into ``lo_q``, header checks, both into the header registers
   * - t+1 (phase 0)
     - ``rt_req``, beat 1 accepted, cell decision
     - ``rt_req``, cell decision, packet end
   * - t+2 (phase 1)
     - ``ib_cell`` valid
     - ``ib_cell`` valid
   * - t+5
     - ``rt_rsp``
     - ``rt_rsp``
   * - t+6
     - ``ib_pkt`` and ``drop`` if beat 1 was the last beat
     - ``ib_pkt`` and ``drop``

Beat information (last, err, keep and beat index) is also registered for a
check stage one cycle after each accepted beat, which runs the framing check and
ends the packet when it holds the last beat.

Header checks and drops
-----------------------

The CRC over bytes 0 to 13 and the VC, class and length checks run on beat 0 as
it is accepted, in cycle t. Their results are registered with the header, which
holds them until the next packet starts: the difference between the computed and
the received CRC, the VC, class and length flags, the expected cell count, the
last beat index and the last byte lane. In cycle t+1 the difference is reduced
to one flag, the cause is picked and the last beat's keep is decoded from the
lane, so the first cell decision and a one-beat packet's end record read only
registers and a few gates. Each CRC bit is one XOR over a constant mask of the
112 header bits, with the masks computed at elaboration from the bit-serial
definition. The bit-serial form (``gr_crc16``) synthesizes to a chain of about
28 XOR gates, which does not fit behind the port. The class check compares the
header VC against the range ``cls * vcs_per_class`` to
``cls * vcs_per_class + vcs_per_class - 1``, which needs no divider.

A packet is dropped whole. Each cause is folded in when it becomes known, and
the lowest-numbered one is kept:

.. list-table::
   :header-rows: 1

   * - Cause
     - Decided
     - Cells presented
   * - ``GR_DROP_ERR``
     - check stage of the last beat (err on other beats is ignored)
     - as normal
   * - ``GR_DROP_OVERRUN``
     - cell decision, no outstanding credit for the arrival VC (or a VC
       outside the build)
     - none from that cell on
   * - ``GR_DROP_CRC``, ``GR_DROP_VC``, ``GR_DROP_CLASS``, ``GR_DROP_LENGTH``
     - cycle t+1
     - none
   * - ``GR_DROP_FRAMING``
     - check stage of each beat
     - as normal, up to the header's cell count
   * - ``GR_DROP_MISS``, ``GR_DROP_PHASE``, ``GR_DROP_DISABLED``
     - route response
     - as normal
   * - ``GR_DROP_LINK``
     - ``crd_enable`` low while the packet is open
     - none from then on

Framing means that tlast is not on beat ``(length - 1) / beat_bytes``, that a
non-last beat has a keep other than all ones, or that the last beat's keep is not
the low ``((length - 1) mod beat_bytes) + 1`` lanes. A late tlast ends the packet
at the tlast, and cells past the header's cell count are not presented. An early
tlast ends it there. Both are dropped as framing.

The final cause is the lower of the unit's own cause and the route cause. It is
reported once on ``drop``, and on ``ib_pkt.drop`` when the packet presented any
cell.

Packet records
--------------

When a packet ends (its last beat in the check stage, or the link cut), the unit
pushes an end record (cells presented, arrival VC, bytes, header class and its
cause) into a
four-entry queue. Route responses arrive in request order into another
four-entry queue, which the head response bypasses when it is empty. When both
heads are present they are merged into ``ib_pkt`` (only if a cell was presented)
and ``drop`` (only if dropped), both registered. The end record is pushed no
earlier than the cycle its last cell is decided, so the record always follows
the last cell by at least one cycle. With a slot between packets and a route
latency of four, at most three end records wait at once.

Every live packet sends exactly one ``rt_req``, even one that fails its header
checks, so that end records and responses pair one to one. Packets that start
while the port is closed send none.

Credits
-------

Grants from the input buffer are registered onto ``rx_crd`` one cycle later.
The register also takes ``link_up`` as it arrives and the next value of
``port_ready``, so no record leaves once ``port_ready`` is low or after the
cycle in which ``link_up`` fell. ``crd_enable`` alone would let a record
through in each of those cycles, because it is registered a cycle after
``port_ready``. A record launched at the edge that drops ``link_up`` cannot be
withdrawn, because the output is a flop, and the partner voids it with the
rest of its credits.
The unit counts, per VC, the credits it has sent upstream minus the cells that
arrived against them. A cell with no credit is an overrun. Every cell that had
a credit but was not presented (a header failure, a framing overflow, or the rest
of a packet after an overrun) returns its credit to the partner on ``rx_crd`` in
a cycle with no grant to forward. The input buffer never sees such cells, so
without the return the credit would be lost for good. Such a cell is added to
the pending returns a cycle after its decision, which keeps the header checks
off the return counters. Returns for one VC are sent together, up to 16 at a
time, and count as sent credits.

A credited cell lowers its VC's count one cycle after its decision, which
keeps ``rx_valid`` and ``link_up`` off the counters. Cells are decided only in
phase 0, so the next decision always sees the lowered count.

A release on ``rx_rls`` is registered while ``link_up`` is high, with its VC
also registered one-hot, and applied in the next cycle. The specification only
asks that released credits stop being outstanding in the cycle after the record.
The release is cut to the credits that no cell has started to use, which is the
count less a cell decided in the cycle before (not yet taken off) and less one
for a cell whose first beat is in or whose decision is in this cycle (the room
stops at zero). A partner that keeps to the rules never releases those credits,
so only a faulty release is cut. One that finds nothing left is dropped. Every
counter cuts its own release for no, one and two credits in use from registers,
and the cell state only picks one. The result lowers the count and is registered
onto ``crd_release`` on the same edge, two cycles after the record, so the input
buffer never sees more given back than it granted. Releases are ignored while
``crd_enable`` or ``link_up`` is low.

``port_ready`` is registered from ``cfg.port_en[port_index] && init_done``,
and ``crd_enable`` from ``link_up && port_ready``, which the unit uses as its
own enable. While it is low the counters and pending returns are cleared. Taking
the enable from ``port_ready`` puts it a cycle behind ``rx_ready``, so a beat
taken in the last cycle before a disable is still checked and routed as a live
one, and no packet can start silently.

Link and port state
-------------------

When ``crd_enable`` falls in the middle of a packet, the packet is ended at once
with ``GR_DROP_LINK`` (or a lower cause that already applies) and none of its
later cells are presented.

The MAC abandons a packet when ``link_up`` falls and starts the next one with a
header beat after ``link_up`` rises. In every cycle in which ``link_up`` is low
the beat index and the cell half are cleared, and an offered beat is taken off
the stream (``rx_ready`` keeps its slot rule) but not captured or checked. The
first beat after the rise is therefore always beat 0 of a new packet. A MAC that
still sends the rest of a cut packet while the link is down is handled the same
way. ``link_up`` is used as it arrives, like ``rx_valid``, because a registered
copy would disagree with the MAC in the cycle the link changes.

A port disable closes the port in the same way. ``rx_ready`` falls with
``port_ready``, so no beat is taken between the disable and the fall of
``link_up``, and the MAC abandons the rest of an open packet when it takes the
link down. The open packet is dropped as ``GR_DROP_LINK`` when ``crd_enable``
falls a cycle later. A port that is not enabled takes no beat at all, with the
link up or down.

Decisions beyond the interface contract
---------------------------------------

- Cells are shown only in the second cycle of a slot, which is stricter than one
  per slot.
- Credits of cells that were not presented go back to the partner from the
  ingress, as described above.
- A port disable with ``link_up`` still high is treated as a link cut, so a
  partial packet is dropped as ``GR_DROP_LINK``, the cause that the
  specification gives for it.
- The contract does not say what the MAC does with the rest of a packet when
  ``link_up`` falls. We assume that it abandons the packet, as the output side
  requires of the core, so beats are framed only while ``link_up`` is high.
- ``ib_pkt.bytes`` is the header length, also for dropped packets.

Assertions
----------

- Cells only in phase 1 and never in two consecutive cycles. Route requests at
  least two cycles apart, and no response without an outstanding request.
- ``rx_ready`` only after ``init_done`` and only while ``port_ready`` is high,
  and low in the cycle after the port enable is seen low. A beat taken is
  always seen by the check stage with ``crd_enable`` high. ``rx_valid`` known,
  and last, err and VC known with it.
- Grants only while ``crd_enable``, with a VC inside the build and a count from
  1 to 16. A presented cell always has a credit.
- Records carry 1 to ``max_pkt_cells`` cells. Neither queue overflows, and no
  outstanding counter wraps.
- Releases name a VC inside the build and 1 to 16 credits, and a forwarded
  release is never larger than the one received. The credits a release may
  take never go below zero.
- Credited cells are never decided in consecutive cycles, so a delayed
  arrival is always taken off before the next decision.

Verification
------------

The testbench in ``dv/unit/ingress`` plays the link partner (credits spent per
cell, random idle beats, link drops), the route unit (random answers, 10 % drops,
fixed latency) and the input buffer's credit side (random grants, per-VC
occupancy). A model written from the rules above gives each packet's presented
cells and cause, and every cell, record, drop and route request is checked
against it in order. Every cause of the unit is injected (CRC, VC, class, short
and long length, early and late tlast, bad keep on the last and on a middle beat,
err on the last and on a middle beat, CRC with err), as are overruns with no
credit, with partial credit and with credit arriving after the overrun, link
drops in mid-packet, a packet on a down link, a port disable, a port disable in
mid-packet with the next beat held offered, beats offered to a port that is not
enabled, and a reset in mid-traffic with a beat offered from the first cycle
after it. At a link drop
the partner either abandons the packet or sends its rest while the link is
down. The partner also gives credits back: 60 single releases in a quiet link,
a third of them asking for up to 16 so that many are clipped, each checked for
the exact forwarded count (or none when nothing is outstanding), then 300
releases within what the partner holds while 150 packets run, and ten releases
while the link is down, none of which may pass. Every drop record is checked
for the header class. A directed case cuts a longest packet on VC 0 after three or four beats,
holds the link down for 100 cycles and then sends a two-cell packet on each of
VC 0 and VC 1, both of which must arrive whole. After each phase the test waits
for quiet and checks that the partner and the buffer agree on every VC's
outstanding credits, and that no output is left over.

The check of forwarded grants expects a grant a cycle later only while
``port_ready`` is still high in that cycle. A second testbench
(``tb_ingress_crd_fall``, test ``ingress_crd_fall``) offers a grant in every
cycle that ``crd_enable`` allows and drops ``port_ready``, ``link_up``, both
together, and ``link_up`` one cycle after the port enable. It fails on any
record while ``port_ready`` is low or in a cycle after one with ``link_up``
low, and on a run with no record at all while the port was live. On the RTL
that gated the records with ``crd_enable`` only, it fails 8 of its checks.

.. list-table::
   :header-rows: 1

   * - Configuration
     - Seed
     - Tool
     - Checks passed
     - Failed
   * - FULL
     - 1
     - simulator
     - 42,124
     - 0
   * - LAYOUT
     - 1
     - simulator
     - 42,411
     - 0
   * - FULL
     - 1
     - Verilator
     - 43,609
     - 0

The counts from earlier seeds and the FORMAL build were measured before the
credit release was added and are not repeated here.

Ten single-line faults (keep check, cause order, credit return, tail cell
flag, CRC check, sticky overrun, route drop in the record, length limit, length
cut-off of cells, link abort) were each caught by seed 1. With the beat count
kept across a link drop, the directed case fails at FULL seed 1 (766 failed
checks), because the first packet after the rise is discarded as the rest of
the cut one.

Input buffer credit policy
--------------------------

``gr_ibuf_credit`` sits inside the input buffer and decides every credit the
ingress forwards. It sees each presented cell (``take``), each cell freed
after its dequeue (``release``) or as a drop or deferred cell (``recycle``),
and the clipped releases from the ingress. Per arrival VC it keeps the cells
held, the credits outstanding at the sender and the credits owed (decided
but not yet sent).

We call ``used`` the sum of the three and ``shared use`` its excess over the
reserve of 16. The shared pool is the buffer less the reserves (832 cells in
the full build, 64 in the layout build).

- At each rise of ``crd_enable`` every VC is owed ``16 - used`` credits, which
  is its whole reserve unless cells are still held from before.
- Each arrival and each departure of a VC earns it one credit when ``used``
  after the event is below the reserve, or when its shared use is below alpha
  times the free shared space (alpha from ``cfg.ibuf_alpha`` of its class,
  ``2 ** (code - 3)``). A VC with an arrival and a departure in one cycle is
  judged twice, the second time with the first credit counted. The events are
  registered and judged in the next cycle against the counts they have
  already changed, which keeps the late event inputs off the owed counters.
  The sum of held, outstanding and owed is kept as a register of its own,
  and both grants of a cycle are judged in parallel.
- A release from the sender lowers its outstanding count and is not an event.
- Whenever ``used`` is below the reserve after the event grants of a cycle,
  the VC is owed the difference. This covers the rise of ``crd_enable``, a
  release below the reserve and a fence. Without it, a sender that gave back
  its reserve could never start a 16-cell packet, and nothing would arrive to
  earn the credits back. The compare against the reserve is made for no
  grant, one grant and two grants beside the event logic, so the top-up adds
  only a mux.
- While ``crd_enable`` is low nothing is earned, and outstanding and owed
  credits are voided.

Cells can leave use, and two inputs report them:

- ``fence_valid`` with ``fence_vc`` and ``fence_cells`` takes that many held
  cells of the VC out of use (cells left in a fenced VOQ, or lost behind a
  broken pointer). They leave the VC's held and used counts, so the top-up
  above grants the VC back up to its reserve.
- ``lost_free`` takes one free cell out of use (a lost free-list entry).

A cell out of use is neither free nor held. It is counted in
``out_of_use_q``, and the shared pool shrinks by one for it (``pool_q``,
saturating at zero), so the VC keeps its reserve and every other VC keeps its
credits. Only ``release`` and ``recycle`` count as departures, so the input
buffer must report neither for filler, which then earns nothing.

A fence shrinks the pool by all its cells but the shared use only by the
VC's part above the reserve. When the pool is nearly full, a fence can
therefore leave the shared use above the smaller pool, and the cells a VC
below its reserve would be granted are then held by other VCs. While the
registered shared use is above the pool, and for three cycles after any
shrink (the shared use follows a shrink that late), every grant below the
reserve is held, the top-up included. Shared grants stop by themselves,
because the free shared space is then zero. Departures of the other VCs bring
the shared use back within the pool, and the held VC is topped up then.

During the hold a departure of a VC below its reserve still earns that VC
one credit, because the cell it frees pays for it. VCs that lost no cells
therefore keep their reserves flowing to every output. Once more cells are
out of use than the pool holds (``out_of_use_q`` above the pool), the
reserves no longer fit in the buffer, and reserve grants are held until the
restore. A sender that keeps unused shared credits can hold the shared use
above a shrunk pool for as long as it keeps them, and the VC that lost cells
waits for its reserve until then.

The ``restore`` input comes with the reinit of the own port. It returns every
cell out of use to the free count and the pool to full size in one cycle. No
cell may leave use in that cycle, which an assertion checks.

Owed credits go out merged. In the second cycle of each slot a round robin over
the VCs that are owed credits picks one and registers the smaller of what it
is owed and 16, and in the first cycle of the next slot that count goes out as
one grant, registered. Picking a cycle ahead keeps the arbiter off the counter
updates. Owed counts only grow between the pick and the grant while
``crd_enable`` stays high, so a grant follows a pick only when ``crd_enable``
was high in both cycles. A grant that meets the fall of ``crd_enable`` is not shown,
since it is voided with the rest.

The shared use of each VC is registered, and the free shared space is summed
from those registers and registered again, so it is two cycles old. Up to
three grants can be decided per cycle (one arrival and two departures), so
shared grants stop while fewer than nine shared cells are free. This keeps the
pool from ever going below zero, which an assertion checks.

The free count reported to the input buffer includes the owed credits, and
the credit count is what the sender holds, so the buffer's own accounting
(free + queued + assembly + credits = capacity) holds unchanged. The module
asserts its own form of it: free + held + owed + outstanding + out of use =
capacity.

.. list-table::
   :header-rows: 1

   * - Assertion
     - Property
   * - ``a_capacity``
     - free + held + owed + outstanding + out of use equals the buffer
   * - ``a_pool``
     - the shared use of all VCs never exceeds the full pool
   * - ``a_restore_alone``
     - no cell leaves use in the cycle of a restore
   * - ``a_free_cover``
     - no credit is promised and no free cell is lost beyond the free cells
   * - ``a_fence_held``
     - a fence names a VC of the build and no more cells than it holds
   * - ``a_grant_owed``
     - a grant never sends more than the VC is still owed
   * - ``a_credit_total``, ``a_owed_total``, ``a_occupied_sum``
     - the totals agree with the per-VC counts
   * - ``a_given_back_outstanding``
     - a release never exceeds what is outstanding after the arrival
   * - ``a_take_has_credit``, ``a_release_held``, ``a_recycle_held``
     - every cell uses a credit and every freed cell was held

A synthesis run of ``in_slice`` (full build, slow corner, 480 MHz, inputs
arriving after a fifth of the period) on these sources left no failing
endpoint in the ingress or in ``gr_ibuf_credit``. Runs in between showed
how the ingress paths move:

- With the header checks on ``hdr_raw_q``, they were 35 to 97 ps short into
  the packet end queue and the cell count.
- With the checks at the port and the CRC in its bit-serial form, the CRC
  was 28 to 74 ps short, and the keep decoded at the port was 183 ps short
  behind the fanout of the accept.
- With the arrival still applied in its own cycle, ``rx_valid`` reached the
  outstanding counters 113 to 195 ps short, because synthesis folded the
  arrival into the adders.
- With the release cut through one muxed count, ``rls_q`` reached them 111
  ps short, and with the cell state in the compare, 41 ps.

In the runs before the last, ``used_q`` of the credit module missed by up to
6 ps into itself, through the fence term of its update. After the input
buffer's own paths were shortened, it missed by up to 171 ps in later runs,
so the module was changed. Each VC now keeps its used
count less the reserve in a second register (``over_q``), which the shared
room check compares with the limit without a subtraction, and the cells that
left are taken off each candidate count before the grant selects one. The
run on ``4d240b6`` still has these counts 68 to 195 ps short before repair,
with 275 to 354 ps of slack on pin loads only (``doc/results.rst``).

With the credit record cut by ``link_up`` and the next ``port_ready``,
``make synth ONLY='^in_slice'`` on ``8ad541b`` gave -494.0 ps before repair
with 448 failing endpoints, and +3.1 ps in the layout estimate. The same
command on ``d2ec781`` gave -256.9 ps with 59 failing endpoints, and +4.6 ps
in the estimate. In both runs the worst path is in the input buffer, from
its record FIFO head into the announce registers, RTL that did not change.
The later run also has 56 failing endpoints in the ingress, the outstanding
counters from ``rls_q`` at up to 43.9 ps short, which the earlier one does
not have. That path does not pass through the changed record register, and
we have not traced why it moved.

The unit test (``dv/unit/ingress/tb_ibuf_credit.sv``) plays a sender 128
cycles from the buffer in each direction, so the credit round trip is 256
cycles, and a buffer that holds each cell for 40 cycles. Its own accounting of
held and outstanding cells, written from the ports, checks in every cycle that
the shared use stays within the pool and that no VC's shared use exceeds
alpha times the free shared space by more than one merged grant and the
margin. The pool in these checks is reduced by the cells out of use. The
shared use may exceed that pool only after a shrink, and from 12 cycles after
the last shrink on it must never grow while it is above the pool.

The phases are the reserves at link-up, VC 4 at line rate with the other
eleven idle (each must hold exactly its reserve), the sender giving back
everything above the reserve once traffic stops (after which no grant may
follow), and a link drop in the middle of traffic, after which every VC must
be granted its reserve less the cells still held and VC 4 must reach line
rate again. Seven phases follow on the idle buffer.

- Releases below the reserve: the sender gives back all 16 credits of VC 2
  and 5 of VC 3, and within 10 cycles each must be granted exactly as many
  back.
- Fence: VC 11 sends 10 cells that stay in the buffer, gives back the shared
  credits they earned, and then all 10 cells are fenced in one cycle. VC 11
  must be granted exactly 10 credits back, and the free count must drop by
  the 10 cells out of use.
- Lost free cells: three single ``lost_free`` pulses must lower the free
  count by three and earn no grant.
- Traffic on VC 4 again over the smaller pool, at line rate in the full
  build. At the end free + held + outstanding + out of use must equal the
  buffer.
- Fence at a full pool: VC 11 holds a whole reserve of 16 cells while the
  nine VCs of classes 0 to 2 fill the pool at the largest alpha with no cell
  leaving, until no grant comes for a round trip (813 of 819 shared cells in
  the full build, 45 of 51 in the layout build). The 16 cells are then
  fenced. VC 11 must be granted nothing while the shared use is above the
  pool, and exactly 16 credits once the other cells have left. Before they
  leave, VC 10 sends 40 cells, whose departures alone may pay for its
  credits. It must send them all and end with exactly its reserve, while the
  shared use stays above the pool.
- Restore: with credits off, a ``restore`` pulse must bring the free count
  back to the whole buffer. After the link rises every VC must be granted its
  reserve, and the fill VCs must take the pool to within 16 cells of its full
  size.
- Out of use beyond the pool: the fill VCs fill the pool again and all their
  cells are fenced (970 cells in the full build, 202 in the layout build).
  No credit may be promised beyond the buffer, VC 10 must again send 40
  cells and end with its reserve, and a second restore must bring every
  reserve back.

With the top-up limited to the rise of ``crd_enable``, the first of these
phases fails (VC 2 and VC 3 are granted nothing back). Without the reserve
hold, the fence at a full pool promises cells that are not free, and
``a_free_cover`` and ``a_capacity`` fire. Without the credit paid by a
departure, VC 10 sends only its 16 reserve cells in both probes. Without the
hold beyond the pool, the fill VCs are topped up to 1,162 cells held,
granted or out of use in the full build.

.. list-table::
   :header-rows: 1

   * - Build
     - Result (seed 1)
   * - FULL, simulator
     - 1.000 cells per slot before and after the link drop and with 13 cells
       out of use, pool filled to 813 of 819 shared cells at the fence and to
       826 of 832 after the restore, 1,579,592 checks passed, 0 failed
   * - FULL, Verilator
     - 1,579,592 checks passed, 0 failed
   * - LAYOUT, simulator
     - line rate not checked, because a 64-cell pool cannot cover the round
       trip, pool filled to 45 of 51 and to 58 of 64, 1,022,659 checks
       passed, 0 failed
