Input buffer (gr_ibuf)
======================

The input buffer holds the cells of one input port until the scheduler takes
them. Cells are written into a single-port cell RAM as they arrive. A packet
is linked into its virtual output queue (VOQ) only when its record arrives
from the ingress without a drop, so a VOQ only ever holds whole packets. Each
linked packet is announced to the scheduler once, and the scheduler then
dequeues the head cell of a VOQ at the start of a slot. The buffer also owns
the credit policy towards the link partner.

The unit is split into four modules:

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``gr_ibuf``
     - cell arrival, packet assembly, packet records, linking, dequeue and
       crossbar output, the cell, head, tail, link and descriptor RAMs
   * - ``gr_ibuf_announce``
     - per-VOQ packet state, the announce pick and pipeline, the announce
       pointer RAM
   * - ``gr_ibuf_free``
     - bump allocator, free list FIFO RAM, arrival log and the release of
       dropped packets
   * - ``gr_ibuf_credit``
     - per arrival VC occupancy and outstanding credits, the grant policy

Every cell moves in a fixed slot phase. We call the first cycle of a slot
phase 0 (the cycle in which ``deq`` is valid) and the second phase 1. The
phase flop is reset to phase 0 like every other unit's.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Use
   * - ``port_index``
     - in
     - input port number, sent as ``sb.src``
   * - ``crd_enable``
     - in
     - credits are granted while high and voided while low
   * - ``crd_grant``
     - out
     - at most one grant per slot, in phase 1, with a count from 1 to 16
   * - ``ib_cell``
     - in
     - one cell per slot in either phase, each against one credit
   * - ``ib_pkt``
     - in
     - one record per packet, in packet order
   * - ``ann``
     - out
     - at most one announcement per cycle: a direct announcement in phase 0,
       one from the announce pipeline in phase 1
   * - ``deq``
     - in
     - phase 0 only, names a VOQ with an announced cell
   * - ``xb_out``
     - out
     - beat 0 five cycles after ``deq``, beat 1 one cycle later
   * - ``init_done``
     - out
     - high from the first cycle after reset

No RAM word is read before it is written, so there is no initialization
walk. ``init_done`` rises one cycle after reset.

Memories
--------

All RAMs use the shared wrappers. Sizes are given for the full build.

.. list-table::
   :header-rows: 1

   * - RAM
     - Words x bits
     - Word
   * - cell (single port)
     - 1,024 x 1,040
     - cell data, first, last, arrival VC, first cell address
   * - head
     - 768 x 11
     - head cell address, head cell ends its packet
   * - tail
     - 768 x 10
     - last cell address of the VOQ
   * - link
     - 1,024 x 26
     - next cell, next cell ends its packet, and where one packet meets the
       next, that packet's cell count and last cell
   * - descriptor
     - 1,024 x 26
     - cell count, byte count, non-minimal flag, intermediate group, indexed
       by the first cell address
   * - announce pointer
     - 768 x 15
     - cell count and last cell of the oldest unannounced packet
   * - free list
     - 1,024 x 10
     - free cell addresses (FIFO)
   * - arrival log
     - 128 x 10
     - cell addresses in arrival order (FIFO)

Per VOQ we keep two fields in flops, 2,304 in all at full size:
``pending`` (the VOQ has linked packets not yet announced) and ``announced``
(packets announced and not fully dequeued, 0 to 3). Both are reset, so the
state of every VOQ is defined without touching a RAM.

Port use per cycle
~~~~~~~~~~~~~~~~~~

Each RAM sees at most one read and one write in a cycle. Stage names are
those of the pipelines below (D for dequeue, K for link, A for announce).

.. list-table::
   :header-rows: 1

   * - RAM
     - Phase 0
     - Phase 1
   * - cell
     - write of the arriving cell
     - read for dequeue (D1)
   * - head
     - read for dequeue (D0), write by dequeue (D2)
     - write by a link into an empty VOQ (K1)
   * - tail
     - read for a link (K0)
     - read for announce (A1), write by a link (K1)
   * - link
     - read for announce (A2), write of the cell chain
     - read for dequeue (D1), write by a link into a non-empty VOQ (K1)
   * - descriptor
     - read for dequeue (D2)
     - write by a link (K1)
   * - announce pointer
     - write of the next packet (A4)
     - read (A1), write by a link into a VOQ with nothing pending that is at its
       announce depth (K1)
   * - free list
     - write of a dequeued cell (D2) or a dropped cell
     - write of a deferred first cell or a dropped cell
   * - arrival log
     - write of the arriving cell, read by the drop walk
     - read by the drop walk

The free list is also read in any cycle to refill its prefetched head. Head
reads in phase 1, tail writes in phase 0 and descriptor reads in phase 1 are
free for the pointer scrubber and queue flush, which are not built yet.

Enqueue
-------

An arriving cell is registered and written in the next phase 0. With one
cell per slot the holding register is always free again by then. The cell
address comes from the bump allocator until every cell has been used once,
and from the free list after that. Within a packet, each cell is linked
behind the previous one as it is written. Every written address is also
pushed into the arrival log.

The packet being assembled is held in registers (first and last cell, cell
count, arrival VC). It is closed by its last cell, or, for a packet dropped
part way, by the next first cell or by its own record. Closed packets wait in
an 8-entry queue for their records, and records wait in an 8-entry queue.

Records are taken in phase 0, one per slot:

- K0 (phase 0): the record is matched with the oldest closed packet and the
  tail of its VOQ is read. A record may arrive while the packet's last cell
  is still in the holding register, so the open packet is taken only when no
  cell is held.
- K1 (phase 1): if the VOQ is empty (nothing pending and nothing announced),
  the head is written. Otherwise the link of the old tail is written with the
  packet's first cell, cell count and last cell. The tail and descriptor are
  written. If nothing was pending, the packet is announced directly (see
  Announce) or, when the VOQ is at its announce depth, becomes the VOQ's announce
  pointer.

A dropped packet is not linked. Its log entries go to a drop job queue
(32 entries) and are walked back to the free list, one per cycle in which the
free list write port is idle. A linked packet skips its entries in the log.

Announce
--------

A packet linked into a VOQ with nothing pending is announced directly from the
link register when the VOQ has fewer than ``ann_depth`` announced packets. In
K1 (phase 1) ``ann`` is loaded with the link's cell count and the packet is
counted as announced, so ``ann`` is visible in the following phase 0. This is
the path of every packet on an idle switch. The VOQ index of the link is
decoded into port and VC against constants. A link into a VOQ that is at its
announce depth sets ``pending`` and writes the announce pointer instead.

Packets that find others pending go through the announce pipeline. One VOQ
is picked per slot by a flat round robin over (port, VC), built as two levels
so that it fits one cycle: the rest of the pointer's port first, then the next
port with any eligible VOQ. A VOQ is eligible while it has a pending
packet and fewer than ``ann_depth`` announced packets, counting one still in
the pipeline.

- A0 (phase 0): pick.
- A1 (phase 1): read the announce pointer and the VOQ's tail.
- A2 (phase 0): load ``ann`` with the cell count, count the packet as
  announced. The packet has a successor if the tail differs from its last
  cell. If so, the link of its last cell is read, otherwise ``pending`` is
  cleared.
- A3 (phase 1): ``ann`` is visible, the successor is captured.
- A4 (phase 0): the successor is written to the announce pointer.

The tail read in A1 shares its cycle with a link's tail write, and the RAM
returns the new tail, so a packet linked up to A1 is found as a successor. A
link after A1 sees ``pending`` already cleared and is announced directly, or
writes the pointer itself.

A VOQ can be picked again in the next slot, before its pointer is rewritten.
That pick takes the successor from A4 instead of the RAM, and it is cancelled
in A1 when the earlier pick found no successor.

A directly announced packet is visible on ``ann`` two cycles after its record
is taken (K0 to the phase 0 after K1). One that goes through the pipeline is
announced at the earliest five cycles after its record is taken (K0 to A3).
Direct announcements use phase 0 and the pipeline phase 1, so they never meet.
The scheduler grants an announcement made in phase 0 one cycle sooner than one
made in phase 1.

The loop from a dequeue that finishes a packet to the next announcement of
that VOQ is five cycles, which lets a single VOQ of one-cell packets run at one
cell per slot with an announce depth of 3 when the scheduler answers in the
next slot.

Dequeue
-------

- D0 (phase 0): the head RAM is read at the VOQ named by ``deq``.
- D1 (phase 1): the cell and its link are read. If the head cell ends its
  packet, the VOQ's ``announced`` count drops.
- D2 (phase 0): the new head (the link) is written unless the VOQ is now
  empty. The descriptor of the cell's packet is read and the cell is freed.
- D3 (phase 1): the cell, its tag and descriptor are staged.
- D4 (phase 0): beat 0 is loaded into the output register.
- D5 (phase 1): beat 0 at ``xb_out``.
- D6 (phase 0): beat 1 at ``xb_out``.

A dequeue of the same VOQ in the next slot reads the head in the cycle of
this write, and the RAM bypass returns the new head. A link into the VOQ in
D1 sees the VOQ as non-empty and appends behind the cell being dequeued, and
the link read in the same cycle returns the new link. A link in D3 sees the
VOQ empty and writes the head.

The descriptor is indexed by the packet's first cell. To keep it valid for
the later cells, the first cell of a multi-cell packet is not freed when it
leaves. It is freed in the phase 1 after the packet's last cell leaves, so a
packet holds one extra cell of buffer for that time.

Credits and accounting
----------------------

Each arrival VC has an occupancy (cells in assembly or queued) and an
outstanding credit count. The room of a VC is its reserve (``vc_reserve``)
less both, registered in phase 1. In phase 0, while ``crd_enable`` is high,
the round robin over VCs with room grants the smaller of the room, 16 and the
unreserved free cells. A credit is consumed when the cell is presented, and
every outstanding credit is voided in a cycle with ``crd_enable`` low. The
dynamic threshold on the shared pool will be added to the room computation.

The buffer keeps four explicit counters:

.. list-table::
   :header-rows: 1

   * - Counter
     - Rises on
     - Falls on
   * - free
     - a freed cell, voided credits
     - a grant
   * - outstanding credits
     - a grant
     - a presented cell, ``crd_enable`` low
   * - in assembly
     - a presented cell
     - a link (by the packet's cells), a dropped cell freed
   * - queued
     - a link
     - a dequeued cell freed, a deferred first cell freed

Invariants
----------

These hold in every cycle and are concurrent assertions in the RTL:

- Free + queued + in assembly + outstanding credits = ``ibuf_cells``.
- The cells in the bump region, the free list and its prefetched head equal
  free plus outstanding credits plus a cell in the holding register.
- The per-VC occupancies add up to queued plus in assembly.
- No VC holds more than its reserve in occupancy plus outstanding credits.
- A dequeue names a VOQ with an announced cell, and an announcement never
  takes a VOQ past ``ann_depth``.
- A direct announcement never falls in the cycle in which the pipeline loads
  ``ann``.
- No RAM sees two reads or two writes in one cycle.
- Beat 0 of a dequeued cell is at ``xb_out`` ``GR_DEQ_LAT`` cycles after the
  dequeue and beat 1 in the cycle after.

Decisions on the contract
-------------------------

- The first cell of a multi-cell packet is freed after the last one, as
  described under Dequeue.
- Credit grants are issued at most once per slot, within the contract's
  limit of once per cycle. Announcements can come in both cycles of a slot,
  a direct one in phase 0 and a pipelined one in phase 1.
- A record may overtake its packet's last cell while that cell waits for its
  write slot. The record then waits.
- A dropped cell returns to the free list after the record, so it stays in
  the occupancy of its VC until then.

Timing notes
------------

- The head RAM address in D0 is computed from ``deq`` in the same cycle
  (port x VCs + VC, a constant multiply). This saves the cycle that makes the
  single-VOQ loop fit one cell per slot. If it does not close, the
  scheduler can send the VOQ index a cycle early.
- The direct announce selects ``pending`` and ``announced`` at the link's VOQ,
  as ``link_empty`` already does in K1, and feeds ``ann`` and the announce
  counters. A synthesis estimate of ``gr_ibuf_announce`` alone at FULL, slow
  corner, with the RAM as a black box and a fifth of the period charged at
  every input, met the clock with 21 ps to spare.
- The announce pick reads 2,304 flops through a two-level round robin
  (12-input, then 64-input with lookahead) in one cycle.

Verification
------------

The testbench in ``dv/unit/ibuf`` drives the unit against a model written
from the interface contract. A link partner model sends cells only against
usable credits, with a random return trip, and drops its credits when
``crd_enable`` falls. Packets of 1 to 16 cells go to random VOQs, with
drops, drops part way and ``crd_enable`` falls in mid-traffic. A scheduler
model dequeues only announced cells, from a random VOQ each slot. The
testbench checks every grant against the reserve, the announce order, cell
counts and depth per VOQ, every dequeued cell's data and sideband in VOQ
order at ``GR_DEQ_LAT``, the outstanding credit total and the accounting
sum in every cycle, and an empty, fully returned buffer at the end of each
test. Eleven corner cases are counted from the RTL and each must occur
(among them a link and a dequeue of one VOQ in one cycle, a VOQ refilled
right after it empties, a repeated pick of one VOQ, drops part way and the
drop walk).

The tests are random traffic, a reset in mid-traffic followed by traffic
from the first cycle after reset, a stalled scheduler that holds one VOQ at
the announce depth, contention on three VOQs with long packets, and two rate
tests with one-cell packets offered every slot (one VOQ, and four
VOQs in rotation) that must deliver at least 0.99 cells per slot without a
credit stall. The rate tests need a reserve of 16 cells to cover the credit
return trip, so they are not run at the formal size.

.. list-table::
   :header-rows: 1

   * - Build
     - Simulator
     - Seeds
     - Passed checks per seed
     - Failed
   * - R8
     - the simulator
     - 1, 2, 5
     - about 807,000
     - 0
   * - R16
     - the simulator
     - 3
     - 810,193
     - 0
   * - LAYOUT
     - the simulator
     - 2, 7
     - about 805,000
     - 0
   * - FULL
     - the simulator
     - 1
     - 813,365
     - 0
   * - FORMAL (no rate tests)
     - the simulator
     - 4
     - 563,202
     - 0
   * - R8, LAYOUT, FORMAL (20,000 random cycles)
     - the simulator
     - 10 to 29
     - 60 runs
     - 0
   * - R8, LAYOUT, FULL
     - Verilator, random initial values
     - 1, 2, 3
     - about 810,000
     - 0

The single-VOQ and four-VOQ rate tests measured 1.000 cells per slot in every
run. Verilator line coverage of one R8 run reaches every statement of the
unit except three. The grant limits by 16 and by the free count cannot bind
while only the reserve is granted, and the free list never runs empty behind
a consumed prefetch because the reserves stay far below the buffer size.

Not built yet
-------------

- The dynamic shared threshold above the VC reserve.
- ECC on the RAMs, poisoned filler cells and VOQ fencing.
- Port flush and the pointer scrubber.
- Statistics outputs.
