Grimsby-RTR interface specification
===================================

The core (``gr_core``) switches cells between ``CFG.ports`` link-layer
streams. Each input port receives AXI4-Stream beats from its MAC and returns
credits upstream. Each output port sends AXI4-Stream beats to its MAC and
receives credits from the downstream partner. Software configures the core
through one AXI4-Lite slave. Everything is synchronous to ``clk``. This
document gives what is seen at the ports and registers, which is what the
testbench and the reference model are written from.

Sizes
-----

All sizes come from the configuration struct ``gr_cfg_t`` in ``gr_pkg``.

.. list-table::
   :header-rows: 1

   * - Item
     - Full build
     - Layout build
     - Test build (R8)
   * - Ports
     - 64
     - 8
     - 8
   * - Beat
     - 512 bits
     - 128 bits
     - 512 bits
   * - Cell
     - 2 beats
     - 2 beats
     - 2 beats
   * - Largest packet
     - 2,048 bytes
     - 512 bytes
     - 2,048 bytes
   * - Input buffer per port
     - 1,024 cells
     - 256 cells
     - 1,024 cells
   * - Output buffer per port
     - 512 cells
     - 256 cells
     - 512 cells
   * - Classes x VCs per class
     - 4 x 3
     - 4 x 3
     - 4 x 3

A VC number ``v`` belongs to class ``v / 3``. A cell is the unit of buffer and
of credit.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Signal
     - Direction
     - Width
     - Meaning
     - In reset
   * - ``clk``
     - in
     - 1
     - core clock, 480 MHz
     - running
   * - ``rst_n``
     - in
     - 1
     - asynchronous active-low reset, deassertion synchronized inside
     - low
   * - ``rx_tvalid``, ``rx_tready``
     - in, out
     - 1 per port
     - AXI4-Stream handshake of the input stream
     - ``rx_tready`` 0
   * - ``rx_tdata``
     - in
     - beat per port
     - byte ``k`` of a beat is ``tdata[8k+7:8k]``
     - ignored
   * - ``rx_tkeep``
     - in
     - beat bytes per port
     - valid bytes, contiguous from byte 0
     - ignored
   * - ``rx_tlast``
     - in
     - 1 per port
     - last beat of a packet
     - ignored
   * - ``rx_tuser``
     - in
     - 5 per port
     - ``{err, vc[3:0]}``
     - ignored
   * - ``rx_crd_valid``, ``rx_crd_vc``, ``rx_crd_count``
     - out
     - 1, 4, 5 per port
     - credit return upstream, ``count`` cells (1 to 16) for ``vc``
     - ``rx_crd_valid`` 0
   * - ``tx_tvalid``, ``tx_tready``, ``tx_tdata``, ``tx_tkeep``, ``tx_tlast``, ``tx_tuser``
     - out, in, out, out, out, out
     - as rx
     - AXI4-Stream output stream with the same fields
     - ``tx_tvalid`` 0
   * - ``tx_crd_valid``, ``tx_crd_vc``, ``tx_crd_count``
     - in
     - 1, 4, 5 per port
     - credits from the downstream partner
     - ignored
   * - ``rx_rls_valid``, ``rx_rls_vc``, ``rx_rls_count``
     - in
     - 1, 4, 5 per port
     - credit release from upstream, ``count`` unused credits (1 to 16) of
       ``vc`` given back by the sender
     - ignored
   * - ``tx_rls_valid``, ``tx_rls_vc``, ``tx_rls_count``
     - out
     - 1, 4, 5 per port
     - credit release downstream, ``count`` credits of ``vc`` that the core
       gives back to the downstream partner
     - ``tx_rls_valid`` 0
   * - ``link_up``
     - in
     - 1 per port
     - link state from the MAC
     - ignored
   * - ``port_ready``
     - out
     - 1 per port
     - the port is initialized and enabled
     - 0
   * - ``s_axil_*``
     - in/out
     - 16-bit address, 32-bit data
     - AXI4-Lite configuration slave (``awprot`` and ``arprot`` are ignored)
     - ready and valid outputs 0
   * - ``irq``
     - out
     - 1
     - interrupt, a level
     - 0

Packets
-------

A packet of ``L`` bytes (16 to the largest packet, header included) is sent
as ``ceil(L / beat_bytes)`` beats. ``tkeep`` is all ones except on the last
beat, which keeps the low ``((L - 1) mod beat_bytes) + 1`` bytes. ``tlast``
is set on the last beat only. ``tuser.vc`` is taken from beat 0 and must be
the VC of the credit the sender used. ``tuser.err`` on the last beat marks a
bad packet. Beats ``2k`` and ``2k + 1`` of a packet form its cell ``k``, so a
packet takes ``ceil(L / cell_bytes)`` cells and credits.

The core accepts at most one cell per slot (two cycles) on each input, so
``rx_tready`` can drop for a cycle after a one-beat cell. ``rx_tready`` is
low in every cycle in which ``port_ready`` of its port is low, so a port
that is not enabled, or whose initialization has not ended, takes no beat
and holds its MAC back. While ``port_ready`` is high, ``rx_tready`` is high
in at least one of every three consecutive cycles, whether or not
``link_up`` is high, and in at least one of every two while ``link_up``
stays high. ``tx_tvalid`` can be low between beats of a packet, and
``tx_tready`` can drop at any beat.

Routing header
--------------

Beat 0 starts with a 16-byte header. Reserved bits are carried through
unchanged.

.. list-table::
   :header-rows: 1

   * - Byte
     - Bits
     - Field
   * - 0
     - 7:0
     - destination group
   * - 1
     - 5:0
     - destination switch
   * - 1
     - 7:6
     - class
   * - 2
     - 5:0
     - destination endpoint
   * - 2
     - 7:6
     - hop phase (global hops completed)
   * - 3
     - 3:0
     - VC
   * - 3
     - 4
     - non-minimal flag
   * - 3
     - 5
     - ECT
   * - 3
     - 6
     - CE
   * - 3
     - 7
     - reserved
   * - 4
     - 7:0
     - intermediate group
   * - 5
     - 7:0
     - length in bytes, bits 7:0 (header included)
   * - 6
     - 3:0
     - length, bits 11:8
   * - 6
     - 7:4
     - reserved
   * - 7 to 13
     -
     - reserved
   * - 14, 15
     -
     - CRC-16, high byte first

The CRC is CRC-16 with polynomial 0x1021 and initial value 0xFFFF over bytes
0 to 13 in order, each byte most significant bit first, with no reflection and
no final inversion (the check value of the ASCII string "123456789" is
0x29B1).

Drops
-----

A packet is dropped whole. It is counted once, under the lowest-numbered
cause that applies, in ``DROP_COUNT`` and ``IRQ_STATUS``. Two exceptions
are at the output port. A packet that held a poisoned cell is counted as
POISON even when its link also fell, because its data was lost first. A
packet that a disable of the port ends is counted as FLUSH (or POISON) even
when the link falls before its last beat is taken (Port disable). Nothing is dropped
for congestion. Every cell of a dropped packet is freed and its credit is
granted again. The delay from a drop to its count and its ``IRQ_STATUS`` bit
is not specified. Both are exact once the core is idle.

.. list-table::
   :header-rows: 1

   * - Cause
     - Name
     - Condition
   * - 0
     - ERR
     - ``tuser.err`` set on the last beat
   * - 1
     - OVERRUN
     - a cell arrives for a VC with no outstanding credit
   * - 2
     - CRC
     - header CRC mismatch
   * - 3
     - VC
     - header VC differs from ``tuser.vc``
   * - 4
     - CLASS
     - header class differs from VC / 3
   * - 5
     - LENGTH
     - length below 16 or above the largest packet
   * - 6
     - FRAMING
     - ``tlast`` is not on the beat the length gives, the last beat's
       ``tkeep`` disagrees with the length, or an earlier beat's ``tkeep`` is
       not all ones
   * - 7
     - MISS
     - the route table entry used is invalid, or names a port that does not exist
   * - 8
     - PHASE
     - the packet would take a global hop at hop phase 2, or its hop phase
       is 3
   * - 9
     - DISABLED
     - the output port is disabled
   * - 10
     - LINK
     - ``link_up`` or the input port's ``port_ready`` fell while the packet
       was arriving
   * - 11
     - FENCED
     - the packet's queue is fenced after an uncorrectable pointer error
   * - 12
     - POISON
     - the packet met an uncorrectable cell or pointer error on its way
   * - 13
     - FLUSH
     - a port disable removed the packet from a queue

A packet whose ``tlast`` comes before or after the beat its length gives
ends at its ``tlast``. Causes 0 to 9 are decided at the input port. LINK
and FENCED can be decided at either end (a packet the egress ends with
``tuser.err`` because its output link fell is counted as LINK at the output),
POISON at the output port, or at the input port for a packet with a cell that
found no free cell there (see Errors), and FLUSH at the port whose queue was
flushed (see Port disable).

Routing
-------

Each input port looks up three tables written by software: a group table of
256 entries (valid, primary port, alternate port), a switch table of 64
entries and an endpoint table of 64 entries (valid, port). The target group is
the intermediate group while the non-minimal flag is set and the destination
group otherwise.

- If the target group is not the own group (``IDENTITY``), the group table
  entry of the target group gives the port.
- If the non-minimal flag is set and the intermediate group is the own group,
  the flag is cleared and the packet is routed on its destination group.
- If the destination group is the own group, the switch table entry of the
  destination switch gives the port, unless the destination switch is the own
  switch, in which case the endpoint table entry of the destination endpoint
  does.

The output VC is ``class * 3 + hop phase``. A packet whose header hop phase is
3 is dropped (PHASE). In deterministic mode the group table's primary port is
used. In adaptive minimal mode (a non-ordered class and an alternate that
names a port of the build other than the primary) the port with the lower
quantized output depth is used, ties to the primary. A class marked ordered always routes
deterministically, whatever its mode field says. The adaptive and UGAL
choices never pick a port whose ``PORT_CTRL.enable`` is clear while the other
candidate is enabled, so only a packet whose every candidate is disabled is
dropped (DISABLED).

UGAL
~~~~

In UGAL mode a packet that enters on an endpoint port (``PORT_CTRL.type`` 0),
does not carry the non-minimal flag when it arrives and whose destination
group is not the own group is routed either minimally or through an intermediate group. Every
other packet of a UGAL class is routed as in adaptive minimal mode.

- The intermediate group is drawn from the intermediate-group list
  (``UGAL_LIST``), a shadowed table of group numbers that software fills with
  the valid groups other than the own group, and whose length is
  ``UGAL_COUNT`` (1 to 256). Each input port draws with its own
  pseudo-random generator, so every listed entry can be drawn. The draw is
  not part of the specification.
- A packet whose minimal route is a miss is dropped (MISS) whatever the
  draw. The packet routes minimally (as in adaptive minimal mode) when the
  drawn group equals the own group or the destination group, or when the
  group table entry of the drawn group is invalid or names a port that does
  not exist.
- Otherwise ``q_min`` is the quantized depth of the minimal port (the port
  adaptive minimal mode would choose) and ``q_nonmin`` that of the group
  table's primary port for the drawn group. The packet takes the non-minimal
  port when ``q_min > 2 * q_nonmin + bias``, with ``bias`` from
  ``CLASS_PROFILE.bias`` of its class, and the minimal port otherwise.
- A non-minimal packet leaves with the non-minimal flag set and the drawn
  group as its intermediate group. Its output VC is computed as for any
  packet, so a global hop at hop phase 2 is dropped (PHASE).
- The quantized depths are the values broadcast by the output buffers, one
  to a few slots old. Because their age is not specified, a test may expect
  only that a packet takes the minimal port or the non-minimal port of a
  listed group, except when every depth has been steady for 64 cycles, in
  which case the rule above decides.
- The draw, the tables and the depths that decide one packet all come from
  the bank the packet latched (see Shadowed tables and the swap).

On the way out the egress rewrites the header: VC becomes the output VC, hop
phase is increased by one when the output is a global port, the non-minimal
flag and intermediate group take the values the route produced, CE is set
when the output buffer marked the packet and ECT is set, and the CRC is
recomputed.

Ordering
--------

Packets from one input to one output on one output VC leave in the order
they arrived. Packets on different VCs, or from different inputs, are not
ordered against each other.

Credits and link state
----------------------

A credit is one cell of buffer for one VC. The sender may send a cell on VC
``v`` only while it holds a credit for ``v``. Credit state on both directions
of a port is valid only while ``link_up`` is high.

- Input side. While ``link_up`` and ``port_ready`` are both high, the core
  grants credits on ``rx_crd_*``. Each time both become high (a rise of
  ``link_up``, or a rise of ``port_ready`` while ``link_up`` is already high),
  every VC is granted its reserve less the cells it still holds
  (``max(0, 16 - held)``). When either falls, every outstanding credit is void
  and a packet in progress is dropped (cause LINK). The sender drops its
  credits when ``port_ready`` of the core falls, also where ``link_up`` stays
  high. No credit record is sent while ``port_ready`` is low, nor after the
  cycle in which ``link_up`` falls.
  A record in that cycle is void with the other credits. Beats offered while
  ``port_ready`` is high and ``link_up`` is low are taken and discarded
  without a count, and the first beat taken after ``link_up`` rises is beat 0
  of a packet.
- Input buffer sharing. The input buffer has 16 reserved cells per VC and a
  shared pool of the rest (832 cells in the full build). For VC ``v`` let
  ``held`` be its cells in the buffer and ``out`` its outstanding credits.
  Its shared use is ``max(0, held + out - 16)`` and the free shared space is
  the pool less the shared use of all VCs. After each cell of ``v`` arrives,
  the core grants ``v`` one credit back if its shared use is below
  ``alpha * free shared space`` (alpha from ``THRESHOLD.input_alpha`` of its
  class). After each cell of ``v`` leaves the buffer (or is freed as a drop),
  the core grants ``v`` one credit if ``held + out < 16`` or if the shared
  use is below the same limit. A grant above the reserve is also held while
  fewer than 9 shared cells are free. Both limits are judged against the
  free shared space of up to three cycles before, so grants can stop up to
  two cells either side of them. Whenever ``held + out`` is below 16 for
  any other reason (a release, a link rise), the core grants the difference. A
  grant counts as outstanding from the cycle it is decided. Grants are
  merged per VC (count 1 to 16) and leave at most one per slot, taken in
  turn among the VCs that are owed credits, so a credit appears on
  ``rx_crd`` at most ``2 * V + 6`` cycles after its event, where ``V`` is
  the number of VCs of a port (30 cycles with 12 VCs), and the reserves
  after a link rise within the same time. A VC can therefore run at line rate
  over a long link while the others are idle, and an idle VC holds only its
  reserve once its sender has released the rest.
- Credits of cells dropped before the input buffer. A cell that used a
  credit but is not passed to the input buffer (a cell of a packet whose
  header failed its checks, a cell past the packet's length, or a later cell
  of a packet that overran) never reaches the rules above. Its credit is
  given back on ``rx_crd_*`` in a record of its own, merged per VC (count 1
  to 16) and sent in a cycle without a grant record, lowest-numbered VC
  first. Such records are not covered by the ``2 * V + 6`` figure, and with
  them ``rx_crd_valid`` can be high in consecutive cycles.
- Credit release from upstream. The sender may give back credits it holds
  and does not need on ``rx_rls_*``, one record per cycle, while ``link_up``
  is high. They stop being outstanding in the cycle after the record. A
  record that names more credits than are outstanding for that VC releases
  only those outstanding. Records while ``link_up`` is low are ignored. A
  release that takes ``held + out`` below the reserve is granted back (see
  above), so a sender gains nothing by releasing its reserve.
- Output side. The core keeps a credit count per VC from ``tx_crd_*``. A
  packet starts only when its VC holds credits for all its cells, and they are
  all taken at its start. A partner may let the count of one VC reach at
  most four times the input buffer less one (4,095 in the full build). When
  ``link_up`` falls, the counts are cleared. A packet in progress is still
  sent to its end with ``tuser.err`` set on its last beat, and the MAC discards every beat of it. A packet is in progress
  from its start until its last beat is taken, even when none of its beats
  has been offered yet. Its last beat keeps ``tuser.err`` clear only when it
  was already offered in the cycle ``link_up`` fell, because an offered beat
  must not change. A packet whose last beat is taken after a fall that found
  it in progress, or while ``link_up`` is low, is counted as LINK and not as
  sent. The first packet after ``link_up`` rises starts with a header beat.
- Credit release downstream. When a VC has had no packet waiting at the
  egress and has started none for ``RELEASE.idle`` cycles, and it holds more
  than ``RELEASE.keep`` credits, the core gives the excess back on
  ``tx_rls_*`` (at most 16 per record and one record per slot) and subtracts
  it from its count. ``RELEASE.keep`` values below 16 act as 16, so a VC always
  keeps credits for a largest packet. ``RELEASE.idle`` of 0 turns release
  off. Nothing is released while ``link_up`` is low.

``port_ready`` is high while the port is enabled and initialization has
ended. The MAC raises ``link_up`` only while ``port_ready`` is high on both
ends of the link.

Output buffer admission and ECN
-------------------------------

Each output buffer has 16 reserved cells per VC and a shared pool of the rest
(320 cells in the full build). A packet is admitted to output VC ``v`` when
its first cell is scheduled, and its whole cell count is reserved then. The
count of ``v`` is the cells held plus the cells reserved, its shared use is
the count above 16, and the free shared space is the pool less the shared use
of every VC. The scheduler keeps the free shared space as a count of its own,
changed by the same admissions, frees and flushes as the VC counts.

A packet whose first cell is accepted in cycle ``t`` is in the counts from
``t + 3``, because the input registers its accepts and the output registers
their merge before the counts take them. The output buffer reports the cells
it frees to the scheduler, one record per cycle. The scheduler registers each
record before it applies it, so a record reported in cycle ``t`` is in the
counts from ``t + 2``.

The reinitialization of output ``p`` at a flush clears its counts and its
free shared space, which hold their reset values from two cycles after the
flush command. A record of output ``p`` reported in the cycle of the command
or in the cycle after it is dropped, because the output buffer's own count is
cleared with it, and is never applied after the clear. Packets for output
``p`` accepted in the cycle before the command or in its cycle are dropped
from the counts in the same way. A disable masks and drains the port before
its flush, so none are expected there (see Port disable).

A packet is admitted to ``v`` only while ``v`` has room for ``r`` largest
packets: either they fit in what is left of ``v``'s reserve, or ``v``'s shared
use plus their part beyond the reserve is within ``alpha * free shared
space`` (alpha from ``THRESHOLD.output_alpha`` of its class) and the free
shared space itself covers that part. ``r`` counts one packet for the match
itself, one for each younger match in flight, and one for each grant the
output made in the slot before that may start a packet on any of its VCs.
The packets whose first cell the output accepted in the slot before that
are counted with their cells, as held by ``v`` and as taken from the free
shared space. The packets of those grants and accepts are not yet in the
counts when the room is judged, and a grant is charged whether or not it is
accepted. The output buffer therefore never overflows and never drops for
congestion. Continuation cells of an admitted packet need no room.

When a packet's last cell is written into the output buffer, the packet is
marked if the cells of its output VC held in the output buffer (this packet's
included) exceed ``ECN_THRESHOLD`` of its class and its ECT bit is set. The
egress then sets CE and recomputes the CRC. A packet with ECT clear is never
marked, and CE already set stays set. The occupancy at that moment depends on
egress timing, so a test may expect a mark only where the occupancy is
certain to be above the threshold and no mark where it is certain to be at or
below.

Class arbitration and pacing
----------------------------

Classes named in ``CLASS_STRICT`` are served first, lowest class number
first. The other classes share what is left by deficit round robin with a
quantum per class from ``CLASS_QUANTUM``.

- Scheduler. At each output, in each slot, the class of the grant is chosen
  among the classes with a request. Deficit round robin counts cells, with
  ``CLASS_QUANTUM.sched`` cells per round. The input is then chosen by that
  class's round-robin pointer. An input offered grants of several classes
  accepts one of a strict class first. Pointers move only on first-iteration
  accepts.
- Egress. Among the packets that head their VC queue and have credits for
  all their cells, the egress picks a class by strict priority and then by
  deficit round robin in bytes, with ``CLASS_QUANTUM.egress`` bytes per
  round, and within the class the VC by round robin. When no eligible class
  has a deficit that is not negative, every non-strict class in debt gets
  the same number of quanta at once, enough to bring at least one class to
  zero or above, a class not in debt is set to one quantum, and the deficit
  of a strict class is cleared. A packet starts in that slot unless every
  class brought back waits for credits or has just been made strict. Four
  saturated non-strict classes with quanta 8:4:2:1 therefore get byte
  shares of 8/15, 4/15, 2/15 and 1/15 of the port.
- Pacing. Each output port is paced by a token bucket at the rate in
  ``PORT_CTRL.pace`` (100, 50 or 25 Gb/s). The bucket gains the rate's bytes
  per cycle at 480 MHz, in units of 1/256 byte (6,667, 3,333 and 1,667
  units per cycle), and holds at most 4,096 bytes. A packet may start only
  while the bucket is not negative, and its length plus 20 bytes of line
  overhead are taken from it at its start. While a port has packets and
  credits and ``tx_tready`` stays high, its rate counted as length plus 20
  bytes per packet is within 0.5 % of the lower of the selected rate and the
  port's cell rate (one cell per slot, 240 M cells per second, so packets of
  31 bytes or less cannot reach 100 Gb/s) over any window of 100,000 cycles.
  On the layout build, whose crossbar carries no more than the cell rate,
  packets of several cells can run up to 1.5 % below it.
  A class's deficit is kept while it waits for credits or tokens and cleared
  when it has no packet.

Scheduling bound
~~~~~~~~~~~~~~~~

Take a VOQ of class ``c`` at input ``i`` for output ``o``, with ``P`` ports,
``K`` VCs per class, ``Q_k`` the scheduler quantum of class ``k`` (0 read as
1) and ``I`` the iterations (``CTRL``, 0 read as 1). ``S_c`` is the sum of the
quanta of the non-strict classes other than ``c``, and 0 when ``c`` is strict.
The bound applies while all of these hold:

- the VOQ holds a cell and both ports are enabled;
- its output VC, and every other VC of class ``c`` with a waiting packet from
  ``i`` to ``o``, has room for ``2 * I + 1`` largest packets under the
  admission rule (see Output buffer admission and ECN), with the cells that
  the output buffer freed in the last four cycles still counted as held;
- no cell of a strict class waits anywhere in the core, or, when ``c`` is
  strict, no cell of a lower-numbered strict class.

A swap changes the quanta at its slot boundary and the deficits carry over,
so the bound holds for the new quanta once every class has ended the turn it
was in at the swap. A new iteration count in ``CTRL`` is used for the matches
that start from the second slot boundary after it reaches the scheduler, and
the bound holds for the new ``I`` once the matches started with the old count
have been dequeued.

The VOQ then has a cell accepted within ``N = K * P * (1 + S_c)``
first-iteration accepts at output ``o``. With one iteration every match is a
first-iteration accept, so ``o`` sends at most ``N`` other cells before the
VOQ's cell. In slots, the VOQ's cell is dequeued within
``W = 2 * P * N + I + 2`` slots. For the R8 build with no strict class, every
quantum 1 and one iteration, ``N`` is 96 and ``W`` is 1,539. With the reset
value of ``CLASS_STRICT`` (class 0 strict) a class other than 0 has ``N`` of 72
and ``W`` of 1,155.

The admission charge for the grants of the slot before and for the packets
accepted in the slot before that is at most ``2 * I`` largest packets, so
under the room condition above the first-iteration match always has room.
The bound follows from the arbiters:

- An input accepts the first valid grant of a strict class at or after its
  accept pointer, and when it holds none, the first valid grant at or after
  the pointer. A first-iteration accept moves the pointer one past that
  output. Under the conditions above, an output that grants the input in the
  first iteration of every slot is therefore accepted within ``P`` slots.
- Between two first-iteration accepts at ``o``, the class in turn and the
  class input pointers of ``o`` do not move. A turn ends only on a
  first-iteration accept that leaves the class deficit at or below zero, and
  a turn of class ``k`` holds at most ``Q_k`` first-iteration accepts, so at
  most ``S_c`` first-iteration accepts of other classes come between two of
  class ``c``.
- Each first-iteration accept of class ``c`` at ``o`` goes to the first
  requesting input at or after the class input pointer and moves the pointer
  one past it. Input ``i`` is accepted in class ``c`` within ``P`` of them.
- The pair ``(i, o)`` offers one VC of class ``c``, the first with a cell and
  room at or after its VC pointer, and the pointer moves past every accepted
  VC. The VOQ's VC is taken within ``K`` accepts of the pair.
- Together this gives ``K * P`` accepts of class ``c``, each preceded by at
  most ``S_c`` others, which is ``N``.
- For the slot form, each of the ``N`` accepts comes within ``P`` slots of a
  grant held on one input, and a grant cycle can be lost after each accept
  that starts a packet, because room is then checked one rank lower. The
  accept reaches ``deq`` ``I`` slots later, and an announcement forms a
  request within 2 slots. The slot form assumes that no request appears at
  ``o`` ahead of the input being granted, as at a saturated output, while
  ``N`` needs no such assumption.

Errors
------

Every cell and pointer memory of the input and output buffers is protected by
SECDED. A single-bit error is corrected and counted, and traffic is not
affected. A double-bit error is detected and counted, with these effects:

- A cell with an uncorrectable error is poisoned. Its packet is freed at the
  output buffer and counted (POISON), or, when the error is found as the
  egress reads the cell, the packet in progress is ended with ``tuser.err``
  on its last beat and counted (POISON).
- An uncorrectable error in an input buffer pointer of a VOQ fences that VOQ.
  A packet that has started leaving is never cut off: its remaining cells and
  those of packets the scheduler has already been told of are sent as
  poisoned filler and freed at the output as POISON. An error found while
  the input buffer reads a word to announce the VOQ's next packet fences the
  VOQ but leaves the links of the packets already announced intact, so those
  packets leave from memory and are delivered. Packets that arrive for
  a fenced VOQ are dropped (FENCED, counted at the input). Other packets left
  in a fenced VOQ are neither delivered nor counted, because its broken links
  hide how many there are, and their cells stay out of use until
  the input port is disabled and enabled again. Cells out of use leave their
  VC's ``held`` count and shrink the shared pool instead, so the VC keeps its
  reserve and its credits for every other output. A reserve left short is
  topped up only from cells that no sender has been promised. While another
  sender holds unused shared credits above the shrunk pool, or once more
  cells are out of use than the pool holds, the top-up waits until those
  credits are used or released, or until the port is reinitialized. Every
  VC still earns one credit for each cell that leaves. Filler is not a
  departure and earns no credit.
- An uncorrectable error in an output buffer pointer fences that output VC
  queue. Its packets, and every later packet for it, are dropped (FENCED,
  counted at the output). The scheduler stops checking room for it but keeps
  counting what it admits, and the output buffer returns every cell it frees,
  so packets admitted before the fence and after it balance exactly. Packets
  waiting for it at every input therefore still leave their VOQs and the
  feeding VCs keep their credits flowing. New packets for a fenced output VC
  are dropped at the input (FENCED) when they would be queued. Cells that a
  broken pointer makes unreachable stay counted until the port is
  reinitialized.
- An uncorrectable error in a free-list entry takes that cell out of use and
  traffic continues. A cell taken or freed in the cycle after the error
  earns no credit. When every free cell was already promised as a credit,
  the lost cell is owed: the next cell freed at that input, or the next
  credit given back, pays for it and earns no credit, and no credit is
  granted until it is paid. Credits already granted are kept, so the sender
  can hold one credit more than there are free cells until then. A cell
  that finds no free cell, because the sender used them all, is not written,
  and neither is any later cell of its packet. The packet is dropped (POISON,
  counted at the input) and every cell it holds is freed. Its cells that
  found no free cell count as freed cells too, so the first of them pays the
  debt and none is left out of use. Two lost entries in a row can also leave
  the next cell without a free cell while others remain, with the same
  outcome.
- A flush that meets an uncorrectable pointer stops walking that list. The
  cells it could not reach stay out of use, counted as fenced, until their
  port is reinitialized. Only the cells actually freed, and the reserved
  cells of an open packet that never arrived, are returned.
- A reassembly context of an open packet that a flush finds uncorrectable
  fences its output VC. The packet is dropped (FENCED, counted at the
  output), its stored cells stay out of use until reinitialization, and the
  cells it had reserved but not received are returned.
- An uncorrectable word that holds no packet (an idle reassembly context, or
  a next-packet word that no queue follows) is only counted.
- A scrubber reads the pointer memories in cycles without a traffic read and
  corrects single-bit errors it finds. When no such cycle comes for
  ``ECC_CTRL.interval`` cycles it takes one (an interval of 0 or 1 acts as
  2). Scrubbing is on while
  ``ECC_CTRL.scrub`` is set. An uncorrectable word stays in memory until it
  is written again, so the scrubber counts it on every pass. The output
  buffer's reassembly context and cell count memories are not scrubbed,
  because every context in use is rewritten with each of its cells. An error
  there is found only when a cell or a flush reads the word.

Each error is counted in ``ECC_COUNT`` and raises ``IRQ_STATUS`` bit 16
(corrected) or 17 (uncorrectable). Errors of one ``ECC_COUNT`` kind that
several memories of one port report in the same cycle are counted once. The
input buffer's packet descriptor memory counts as a cell memory. A new fence
raises bit 18.
``PORT_STATUS`` shows which queues of a port are fenced. Disabling and
enabling a port clears its fences and returns its fenced cells. It leaves
``ECC_COUNT`` as it is, which only a reset or a write clears. The disable of
port ``p`` also clears the fences of the VOQs for output ``p`` at every other
input, whose flush empties them, but the cells those VOQs held stay out of
use until their own input port is reinitialized.

Port disable
------------

Clearing ``PORT_CTRL.enable`` of an enabled port ``p`` starts a disable
sequence. Clearing it on a port that is not enabled, or whose sequence has
already started, does nothing.

#. ``port_ready`` of ``p`` falls, so its MAC takes the link down.
   ``rx_tready`` of ``p`` falls in the same cycle and stays low until
   ``port_ready`` rises again, so no further beat is taken, whether or not
   ``link_up`` is still high. A packet whose beat 0 was taken and whose last
   beat was not is dropped (LINK, counted at input ``p``), and the MAC
   discards the rest of it when it takes the link down. A packet whose last
   beat was taken is handled as any other packet (see below). The ingress
   voids the outstanding credits and grants no more. The egress starts no
   further packet, and a beat it has already offered stays offered until it
   is taken. After that it ends a packet in progress with one beat that
   carries ``tlast`` and ``tuser.err``, and discards the beats of packets it
   has already started reading without offering them. Each packet ended or
   discarded this way is counted once at output ``p``, as POISON if it met a
   poisoned cell and as FLUSH otherwise. The flush of step 3 waits until the
   egress has ended or discarded every packet it started, so the sequence
   lasts at least as long as ``tx_tready`` of ``p`` stays low, also while
   ``link_up`` is low.
#. The scheduler stops matching ``p`` as input and as output, and the
   pipeline drains. From here on, a packet routed to ``p`` before the
   disable that reaches the point of being queued is dropped there
   (DISABLED, counted at its input), so none is queued for ``p`` after the
   flush.
#. The VOQs for output ``p`` at every input and the reassembly contexts of
   packets from input ``p`` at every other output are flushed. Each packet
   removed is counted once (FLUSH) at the port whose buffer held it. Input
   ``p``'s own buffer and output ``p``'s own buffer are reinitialized, and
   the packets they held are discarded without a count. A packet from ``p``
   with cells in both is counted once, as FLUSH at that output. Every cell
   returns to its free list and every output reservation is released. For a
   reassembly context the output buffer returns the cells of the packet not
   yet returned, so a cell is never returned twice.
#. ``PORT_STATUS.busy`` clears, ``PORT_STATUS.flushed`` is set and
   ``IRQ_STATUS`` bit 19 is raised.

Setting ``PORT_CTRL.enable`` again brings the port back clean: empty
buffers, no fences, ``rx_tready`` back with ``port_ready``, and credits
granted afresh when ``link_up`` rises. Every other port keeps forwarding
throughout, and its packets are delivered intact and in order. A packet to or from ``p`` is delivered, counted as dropped, or
lost without a count when it was in ``p``'s own input or output buffer at
the flush or in a fenced VOQ.

Statistics
----------

The core keeps 64-bit counters per port and class, in the ``STATS`` window.
They start at zero after reset and wrap at 2^64. The class of a packet is its
header class field.

.. list-table::
   :header-rows: 1

   * - Index ``k``
     - Counter
     - Counted at
   * - 0, 1
     - packets and bytes received (length field), for packets queued
     - input port
   * - 2, 3
     - packets and bytes sent without ``tuser.err`` and not lost to the link
     - output port
   * - 4
     - packets dropped at the input (any cause decided there)
     - input port
   * - 5
     - packets dropped at the output (LINK, FENCED, POISON or FLUSH), which
       includes every packet the egress ended with ``tuser.err``
     - output port
   * - 6
     - packets marked CE by the output buffer
     - output port
   * - 7
     - cycles in which a packet of the class heads one of its VC queues at
       the egress and that VC's credits do not cover it
     - output port

Software reads a counter as a pair, low word first. A low-word read takes
the whole 64-bit value of the counter in one cycle between its address
handshake and its response. It returns the low 32 bits and latches the high
32 bits. A high-word read returns the bits latched by the last low-word read,
whatever mapped counter its address names, and takes nothing from the
counter. Before the first low-word read after reset it returns 0. A
low-then-high pair therefore gives a value the counter held in one cycle and
never tears, even when the low word carries into the high word between the
two reads. A low-word read of another counter between the two reads of a
pair replaces the latched bits.

A counter includes every event that happened at least 256 cycles before the
cycle in which a read takes it, and no event after that cycle. A packet is an
event of counters 0 and 1 in the cycle in which its last beat is taken on
rx. Events reach a counter in groups, so a counter can step by more than one event between two
reads, but it never decreases except at the wrap. Port disable and enable
leave the counters as they are.

Reset and initialization
------------------------

``rst_n`` resets the whole core, and there is no reset of a part of it (a
port disable reinitializes one port's buffers, see Port disable). It is
asserted asynchronously, and its deassertion reaches the logic through one
two-flop synchronizer, so every unit leaves reset in the same cycle. While
``rst_n`` is low and until the synchronizer releases the logic, no port
accepts a transfer. The outputs hold the values
in the last column of the port table, and every input is ignored, so credit
and release records on ``tx_crd_*`` and ``rx_rls_*`` are lost. Data, keep,
last, user, VC, count, read data and response outputs have no defined value
while their valid is low.

After reset an initialization walk clears the RAM-held state. The walk takes
at most 1,024 cycles. With the synchronizer and the registers that collect
the end of every walk, ``STATUS.init_done`` is set at most 1,028 cycles after
``rst_n`` rises. The AXI4-Lite slave takes requests from the first cycle
after the synchronizer releases the logic. Accesses to the route tables and
the intermediate-group list, and writes of ``SWAP``, are held (the response
is delayed) until initialization ends. Low-word reads of ``STATS`` and
accesses to ``ECC_COUNT`` are held until those counters are cleared, which happens
before ``init_done`` is set. Every other register answers at once.

``port_ready`` rises once initialization has ended and the port is enabled.
``rx_tready`` stays low until then (see Packets), so a port that software
has not enabled takes no beat after reset, however long its MAC offers one.
Once ``port_ready`` is high, beats offered while ``link_up`` is low are
taken and discarded without a count (see Credits and link state). No
credits are granted until ``port_ready`` and ``link_up`` are both high.

Registers
---------

The register map is also given as C macros in ``sw/gr_regs.h``. Addresses
are byte addresses of 32-bit words. The low two address bits are ignored, so
every access reaches the whole word. Reserved bits read as 0 and writes to
them are ignored. Unmapped addresses and writes to read-only registers answer
SLVERR and have no effect, and such reads return 0. Every other access
answers OKAY, and no access answers DECERR or EXOKAY. Write strobes select
bytes of read-write registers, and a write with no strobe set changes
nothing. Table windows and ``SWAP`` write the whole word when any strobe is
set. ``SWAP`` reads as 0. The slave performs one write and one read at a
time.

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Fields
     - Reset
   * - 0x0000
     - ID
     - RO
     - 0x47525452
     - 0x47525452
   * - 0x0004
     - BUILD
     - RO
     - [7:0] ports, [11:8] classes, [15:12] VCs per class, [31:16] beat bits
     - build
   * - 0x0008
     - STATUS
     - RO
     - [0] init_done, [1] active bank, [2] swap busy
     - 0
   * - 0x000C
     - CTRL
     - RW
     - [1:0] scheduler iterations (0 acts as 1)
     - 1
   * - 0x0010
     - IDENTITY
     - RW
     - [7:0] own group, [13:8] own switch
     - 0
   * - 0x0014
     - SWAP
     - WO
     - [0] write 1 to swap the route tables and class profiles (a write of 0
       has no effect)
     - 0
   * - 0x0018
     - CLASS_STRICT
     - RW
     - [3:0] strict-priority classes
     - 0x1
   * - 0x001C
     - RELEASE
     - RW
     - [15:0] idle cycles before downstream credits are released (0 turns
       release off), [20:16] credits kept per VC
     - 0x0010_1000
   * - 0x0020
     - IRQ_STATUS
     - RW1C
     - bits 0 to 13 set when a packet is dropped for that cause, 16 corrected
       memory error, 17 uncorrectable memory error, 18 a queue fenced, 19 a
       port disable completed
     - 0
   * - 0x0024
     - IRQ_ENABLE
     - RW
     - bits as in ``IRQ_STATUS``, ``irq`` is high while any enabled
       ``IRQ_STATUS`` bit is set
     - 0
   * - 0x0028
     - ECC_CTRL
     - RW
     - [0] scrub enable, [31:16] scrub interval in cycles
     - 0x0100_0001
   * - 0x0040 + 4c
     - DROP_COUNT[c], c = 0 to 13
     - RO
     - packets dropped for cause ``c``, all ports, 32-bit wrapping
     - 0
   * - 0x0080 + 4c
     - CLASS_PROFILE[c], c = 0 to 3
     - RW, shadowed
     - [1:0] route mode (0 deterministic, 1 adaptive minimal, 2 UGAL, 3 acts
       as 0), [2] ordered, [7:4] UGAL bias
     - 0
   * - 0x0090 + 4c
     - CLASS_QUANTUM[c], c = 0 to 3
     - RW, shadowed
     - [7:0] scheduler quantum in cells, [31:16] egress quantum in bytes (0
       acts as 1 in both)
     - 0x0800_0010
   * - 0x00A0 + 4c
     - THRESHOLD[c], c = 0 to 3
     - RW
     - [2:0] input alpha code, [10:8] output alpha code, alpha = 2 ** (code - 3),
       so codes 0 to 7 give 1/8 to 16
     - 0x303
   * - 0x00B0 + 4c
     - ECN_THRESHOLD[c], c = 0 to 3
     - RW
     - [9:0] output VC occupancy in cells above which ECT packets are marked
     - 0x3FF
   * - 0x00C0
     - UGAL_COUNT
     - RW, shadowed
     - [8:0] entries in ``UGAL_LIST`` (0 acts as 1, values above 256 act as
       256)
     - 1
   * - 0x0100 + 4p
     - PORT_CTRL[p]
     - RW
     - [0] enable, [2:1] type (0 endpoint, 1 local, 2 global, 3 acts as 1),
       [5:4] pacing (0 100 Gb/s, 1 50 Gb/s, 2 and 3 25 Gb/s)
     - 0
   * - 0x0200 + 4p
     - PORT_STATUS[p]
     - RO
     - [0] ``port_ready``, [1] disable sequence busy, [2] flushed (set when a
       disable completes, cleared when the port is enabled), [3] one or more
       VOQs of input ``p`` fenced, [27:16] output VC queues of ``p`` fenced
     - 0
   * - 0x1000 + 4i
     - GROUP_TABLE[i], i = 0 to 255
     - RW, shadowed
     - [31] valid, [15:8] alternate port, [7:0] primary port
     - 0
   * - 0x1400 + 4i
     - SWITCH_TABLE[i], i = 0 to 63
     - RW, shadowed
     - [31] valid, [7:0] port
     - 0
   * - 0x1500 + 4i
     - ENDPOINT_TABLE[i], i = 0 to 63
     - RW, shadowed
     - [31] valid, [7:0] port
     - 0
   * - 0x1600 + 4i
     - UGAL_LIST[i], i = 0 to 255
     - RW, shadowed
     - [7:0] intermediate group
     - 0
   * - 0x2000 + 32p + 4k
     - ECC_COUNT[p][k], k = 0 to 7
     - RW (a write clears)
     - errors of port ``p``, saturating at 2^32 - 1: ``k`` = 0 input cell
       corrected, 1 input cell uncorrectable, 2 input pointer corrected, 3
       input pointer uncorrectable, 4 to 7 the same for the output buffer
     - 0
   * - 0x8000 + 8(16(4p + c) + k)
     - STATS[p][c][k], k = 0 to 7
     - RO, 64-bit
     - low word at the address, high word at the address + 4 (see
       Statistics)
     - 0

``PORT_CTRL``, ``PORT_STATUS``, ``ECC_COUNT`` and ``STATS`` entries above the
last port are unmapped, as are ``STATS`` indexes 8 to 15. Per-class entries
above the last class of the build are unmapped. ``UGAL_LIST`` entries read back
the group in [7:0] and 0 above it. A write to ``ECC_COUNT`` clears the counter
when any strobe is set, and a write with no strobe set has no effect.

Shadowed tables and the swap
----------------------------

The route tables, the intermediate-group list and the shadowed registers
(``CLASS_PROFILE``, ``CLASS_QUANTUM``, ``UGAL_COUNT``) exist in two banks.
Reads and writes of the table windows and the shadowed registers reach the
shadow bank. The packets
use the active bank. Writing ``SWAP`` exchanges the banks at the next slot
boundary, at the same cycle for every port and profile. Every packet uses
exactly one bank for all its lookups, the one that was active when its header
entered the route pipeline. After a swap the core copies the new active bank
into the new shadow bank, so software edits a copy of the tables in force.
While the copy runs and until every packet that latched the old bank has been
routed, ``STATUS.swap_busy`` is set. Accesses to the table windows and writes
of the shadowed registers and of ``SWAP`` are then held. Reads of the
shadowed registers are answered at once.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - Meeting
     - Outcome
   * - A read and a write are ready on the AXI4-Lite slave in the same cycle
     - The write is performed first and the read returns the written value.
   * - A read while an earlier write is held (a table, shadowed register or
       ``SWAP`` write while ``STATUS.swap_busy`` is set, or a table or
       ``SWAP`` write before ``init_done``)
     - A read that is not held itself, a read of a shadowed register
       included, is answered first and returns the value before the write. A
       held table read waits behind the write and returns the written value.
   * - Two writes to one table entry before a swap
     - The later write wins. Only the value present at the swap is used.
   * - A table write followed by a ``SWAP`` write
     - Writes are performed in the order they are accepted, so the table
       write is in the bank that the swap makes active.
   * - A table write or read while ``STATUS.swap_busy`` is set or before ``init_done``
     - The access is held until both clear, then performed. Nothing is lost.
   * - A table read and a table write both held
     - The write is performed first, and the read returns the written value.
   * - A write of a shadowed register while ``STATUS.swap_busy`` is set
     - The write is held until busy clears, then it reaches the new shadow
       bank. A read of a shadowed register is not held, and it returns the
       values of the bank that the swap makes active.
   * - A second ``SWAP`` write while ``STATUS.swap_busy`` is set
     - The write is held until busy clears, then it performs a further swap.
   * - A packet's lookups and a swap in the same cycle
     - The packet uses the bank that was active before the swap if its header
       entered the route pipeline before the swap cycle, and the new bank
       otherwise.
   * - A drop and a write of 1 to the same ``IRQ_STATUS`` bit in the same cycle
     - The bit stays set.
   * - Cells of several inputs for one output in one slot
     - The scheduler admits at most one cell per output per slot. Which input
       goes first is free within the round-robin and class rules.
   * - A credit return and a packet start on one VC in the same cycle
     - Both take effect: the count becomes old + returned - packet cells.
   * - A credit release on ``rx_rls`` and a cell arrival on one VC in the same cycle
     - Both take effect. The release is applied to the credits outstanding
       after the arrival.
   * - A credit release on ``tx_rls`` and a credit return on ``tx_crd`` for one VC
     - Both take effect: the count becomes old + returned - released.
   * - A write to ``ECC_COUNT`` and an error counted in the same cycle
     - The counter becomes 1.
   * - A read of ``ECC_COUNT`` while an error of that counter is counted
     - The read returns the count before or after the error. The error is
       counted either way.
   * - A read of ``DROP_COUNT`` while a drop of that cause is counted
     - The read returns the count before or after the drop. The drop is
       counted either way.
   * - A read of a ``STATS`` low word while the counter is updated
     - The read takes the value in one cycle. When the update is written in
       that cycle, the read returns the value with the update. The latched
       high word belongs to the same value.
   * - A write of ``PORT_CTRL.enable`` = 1 while a disable sequence of that port runs
     - The write completes at once. The port is enabled when the sequence
       ends.
   * - Enables of several ports cleared together or while a disable sequence runs
     - One sequence runs at a time, and the lowest-numbered waiting port goes
       next. Each port's ``PORT_STATUS.busy`` is set from its enable's clear
       to the end of its own sequence, and each sequence raises
       ``IRQ_STATUS`` bit 19 when it ends.
   * - A swap while the egress or scheduler is in the middle of a deficit round
     - The new quanta apply from the slot boundary of the swap. Deficits
       carry over.
   * - An uncorrectable error and a flush of the same queue
     - The flush empties what it can reach and stops at the error. Cells
       beyond it stay out of use until their port is reinitialized.

Memories for error injection
----------------------------

The testbench injects memory errors by flipping bits of a stored word in the
simulation model of a RAM, never through the core's ports. Each RAM stores
its data in the low bits of a word and its SECDED check bits above them, in
the array ``mem`` of the storage module ``u_mem`` inside each RAM wrapper.
The array exists in the build without RAM macros (``GR_ASAP7_MACROS`` not
defined), which the testbench uses. These are the instances, under the
``gr_core`` instance:

.. list-table::
   :header-rows: 1

   * - Memory
     - Instance
     - Word ``a`` holds
   * - input cell RAM of port ``p``
     - ``g_in[p].u_in_slice.u_ibuf.u_cell_ram.u_mem.mem``
     - the cell at buffer address ``a``, beat 0 in the low half
   * - input link RAM of port ``p``
     - ``g_in[p].u_in_slice.u_ibuf.u_link_ram.u_mem.mem``
     - the buffer address of the cell after the cell at ``a`` in its VOQ,
       in the low bits
   * - output cell RAM of port ``p``
     - ``g_out[p].u_out_slice.u_obuf.u_cell_ram.u_mem.mem``
     - the cell at buffer address ``a``, beat 0 in the low half
   * - output link RAM of port ``p``
     - ``g_out[p].u_out_slice.u_obuf.u_link_ram.u_mem.mem``
     - the buffer address of the cell after the cell at ``a`` in its
       reassembly chain or VC queue, in the low bits
   * - input free list of port ``p``
     - ``g_in[p].u_in_slice.u_ibuf.u_free.u_list_ram.u_mem.mem``
     - a free buffer address, in the low bits, for the entries the list holds
   * - output free list of port ``p``
     - ``g_out[p].u_out_slice.u_obuf.u_free.u_fifo_ram.u_mem.mem``
     - a free buffer address, in the low bits, for the entries the list holds
