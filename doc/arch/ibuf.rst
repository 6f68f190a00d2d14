Input buffer (gr_ibuf)
======================

The input buffer holds the cells of one input port until the scheduler takes
them. Cells are written into a single-port cell RAM as they arrive. A packet
is linked into its virtual output queue (VOQ) only when its record arrives
from the ingress without a drop, so a VOQ only ever holds whole packets. Each
linked packet is announced to the scheduler once, and the scheduler then
dequeues the head cell of a VOQ at the start of a slot. The buffer also owns
the credit policy towards the link partner, reports its drops and queued
packets for the statistics, flushes its VOQs when a port is disabled, and
turns memory errors into poisoned cells and fenced VOQs.

The unit is split into seven modules:

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``gr_ibuf``
     - the cell and link RAMs, the slot phase, memory error reports and the
       connections of the units below
   * - ``gr_ibuf_enq``
     - cell arrival, packet assembly, packet records, link-time drops, the link
       register, the tail RAM, link RAM writes, the cell RAM port, and the
       ``drop`` and ``rx_pkt`` records
   * - ``gr_ibuf_deq``
     - dequeue pipeline, the head and descriptor RAMs, link RAM reads, filler
       and crossbar output
   * - ``gr_ibuf_announce``
     - per-VOQ packet state, fence and filler flags, the announce pick and
       pipeline, the announce pointer RAM and the link RAM scrub gap
   * - ``gr_ibuf_free``
     - bump allocator, free list FIFO RAM, arrival log, the release of
       dropped packets, the flush command, mask and walk, and the own-port
       reinit
   * - ``gr_ibuf_account``
     - held cells per arrival VC and per VOQ, the scan of fenced VOQs, cells
       out of use, the reinit hand-back and the accounting counters, with the
       credit module inside
   * - ``gr_ibuf_credit``
     - per arrival VC occupancy and outstanding credits, the grant policy

The cell, link and free list RAMs keep the instance paths that the error
injection of the specification names.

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
     - grants from the credit module, a count from 1 to 16
   * - ``crd_release``
     - in
     - credits given back by the sender, to the credit module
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
     - high once every pointer RAM is initialized
   * - ``cfg``
     - in
     - ``scrub_enable`` and ``scrub_interval`` for the pointer RAMs,
       ``port_en`` for link-time drops, the alpha codes for the credit module
   * - ``ob_fence``
     - in
     - fenced output VCs, per output port and VC
   * - ``fl_cmd``, ``fl_busy``
     - in, out
     - flush command and busy, see Flush
   * - ``drop``
     - out
     - one record per packet dropped here (FENCED, FLUSH or DISABLED) with its
       class
   * - ``rx_pkt``
     - out
     - one record per packet linked into a VOQ, class and header length
   * - ``ecc``
     - out
     - corrected and uncorrectable errors per cycle, cell and pointer kind
   * - ``fenced``
     - out
     - high while any VOQ is fenced
   * - ``fence_raised``
     - out
     - high for one cycle after a VOQ fence flag is set that was clear, so a
       second fenced VOQ of the port raises it again

The pointer RAM wrappers and the VOQ cell count RAM write every word with
valid check bits after reset, so no unwritten word is ever read. The largest
of them has 1,024
words at full size, and ``init_done`` rises in the 1,024th cycle after reset.
The cell and descriptor RAMs are not initialized, because no word of them is
read before it is written.

Memories
--------

All RAMs use the shared wrappers with SECDED. Sizes are given for the full
build, as data bits plus the check bits the wrapper adds. The pointer RAMs are
scrubbed (see Memory errors).

.. list-table::
   :header-rows: 1

   * - RAM
     - Words x bits
     - Word
   * - cell (single port)
     - 1,024 x (1,024 + 12)
     - cell data
   * - head
     - 1,024 x (30 + 7)
     - head cell address, whether it ends its packet, its position in the
       packet, its arrival VC and the first cell of its packet, indexed by
       ``{port, vc}``
   * - tail
     - 768 x (10 + 5)
     - last cell address of the VOQ
   * - link
     - 1,024 x (30 + 7)
     - next cell in the low bits, whether it ends its packet, its arrival VC,
       and where one packet meets the next, that packet's cell count and last
       cell
   * - descriptor
     - 1,024 x (36 + 7)
     - cell count, byte count, non-minimal flag, intermediate group, last
       cell, indexed by the first cell address
   * - announce pointer
     - 768 x (15 + 6)
     - cell count and last cell of the oldest unannounced packet
   * - free list
     - 1,024 x (10 + 5)
     - free cell addresses (FIFO)
   * - VOQ cell count
     - 768 x (34 + 7)
     - a valid flag and the cells of the VOQ per arrival VC of its class
       (three counts of 11 bits), indexed by VOQ
   * - arrival log
     - 128 x (10 + 5)
     - cell addresses in arrival order (FIFO)

The first and last flags and the arrival VC of a dequeued cell come from the
head word, not from the cell RAM, so an error in a cell word can only spoil
its data. The head RAM has 16 words per port, of which 12 are used, so that a
dequeue addresses it with ``{port, vc}`` directly.

Per VOQ we keep four fields in flops, 3,840 in all at full size:
``pending`` (the VOQ has linked packets not yet announced), ``announced``
(packets announced and not fully dequeued, 0 to 3), ``fence`` and ``filler``
(see Memory errors). The accounting unit adds a handed-out flag per VOQ (see
Cells out of use). All are reset, so the state of every VOQ is defined
without touching a RAM.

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
     - write by a link into an empty VOQ (K1), read by the flush walk,
       scrub read
   * - tail
     - read for a link (K0) or by the flush walk
     - read for announce (A1), write by a link (K1)
   * - link
     - read for announce (A2), by the flush walk or by the filler tracker,
       write of the cell chain, scrub read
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
     - write of a deferred first cell, a dropped cell or a flushed cell
   * - arrival log
     - write of the arriving cell, read by the drop walk
     - read by the drop walk
   * - VOQ cell count
     - read for a link (K0) or by the scan, write by a link (K2) or clear by
       the scan
     - read for dequeue (D1), write by dequeue (D3)

The free list is also read in any cycle to refill its two ready entries. The
scan of fenced VOQs holds the record intake for the phase 0 of its read, so
that no link reads or updates the count word beside it.

Enqueue
-------

An arriving cell is registered and written in the next phase 0. With one
cell per slot the holding register is always free again by then. The cell
address comes from the bump allocator until every cell has been used once,
and from the free list after that. Within a packet, each cell is linked
behind the previous one as it is written. Every written address is also
pushed into the arrival log.

The free list keeps two entries ready in registers, so the cell RAM's enable
and address come from flops and not from the list RAM's SECDED decode:

- The list RAM wrapper has a register after its decoder (``READ_STAGE``), so
  a read entry and its error flags are in that stage two cycles after the
  read. A good entry stays there until it moves on.
- The head register takes the stage's entry when it is empty or taken.
- A cell takes the head, or the stage's entry while the head is empty.
- A read is issued in any cycle in which fewer than two entries would be
  ready or in flight after the cycle's take, and the RAM holds one.

An uncorrectable entry is dropped at the stage and a new read is issued in
the same cycle. At one cell per slot, each take starts a read that lands in
time for the next write slot. One lost entry is therefore replaced before
the head is needed again, and a cell is written from the stage while the
head refills. When the list was empty, a returned cell can be taken three
cycles after its push. A cell paid for by that free cell comes much later,
because its credit must first reach the sender.

A cell that finds no free address in its phase 0 (neither the head nor the
stage valid) is not written. Its credit was used, so it stays in the occupancy of
its arrival VC, and the packet is marked lost. No later cell of a lost packet
is written either, because it would be linked behind a cell that has no
address. This can happen in two ways:

- a free list entry was lost while every free cell was promised, and the
  sender then used every credit before a cell was freed (see Credits and
  accounting);
- two or more entries in a row were lost, so neither the head nor the stage
  is refilled by the next phase 0.

The assembly registers count the written and the skipped cells apart. The
skipped cells are not logged, so the arrival log still holds exactly the
written cells.

The packet being assembled is held in registers (first and last cell, cell
count, arrival VC). It is closed by its last cell, or, for a packet dropped
part way, by the next first cell or by its own record. Closed packets wait in
an 8-entry queue for their records, and records wait in an 8-entry queue.

Records are taken in phase 0, one per slot:

- K0 (phase 0): the record is matched with the oldest closed packet and the
  tail and cell count word of its VOQ are read. A record may arrive while the packet's last cell
  is still in the holding register, so the open packet is taken only when no
  cell is held.
- K1 (phase 1): if the VOQ is empty (nothing pending and nothing announced),
  the head is written. Otherwise the link of the old tail is written with the
  packet's first cell, cell count and last cell. The tail and descriptor
  are written, and the new cell count word is registered. If nothing was
  pending, the packet is announced directly (see Announce) or, when the VOQ
  is at its announce depth, becomes the VOQ's announce pointer.
- K2 (phase 0): the cell count word is written.

A dropped packet is not linked. Its log entries go to a drop job queue
(32 entries) one cycle after K0, and are walked back to the free list, one
per cycle in which the free list write port is idle. A linked packet skips
its entries in the log. The job also carries the packet's skipped cells.
After its log entries, the walk takes one idle push cycle for each of them
and hands it to the credit module as a freed cell of the arrival VC, with no
push. Until then the free list module counts it as unwritten.

K0 also drops a packet the ingress passed, when its output VC is fenced in
``ob_fence``, its own VOQ is fenced, it is lost, its output is being flushed,
or its output is disabled (``cfg.port_en`` low). Its cells are freed like
those of any dropped packet, and a ``drop`` record is sent in the next cycle
with the class of its arrival VC, which the ingress has checked against the
header class. The cause is the lowest-numbered one that applies, as for every
drop: DISABLED for a disabled output, then FENCED for a fence, then POISON for
a lost packet, then FLUSH while the output is being flushed. A lost packet
that the ingress drops is counted by the ingress alone. In the core an output is flushed only while it is
disabled, so FLUSH is seen here only in the unit testbench. Every
linked packet gives an ``rx_pkt`` record one cycle after K1, with its class
and the header length. K0 looks the fences up in flops indexed by the record's
port and VC, so a fence raised while a record waits takes effect for it. A
packet linked before its output VC is fenced stays in the VOQ. The scheduler
grants it without a room check and the obuf drops it.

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
is picked per slot by a flat round robin over (port, VC). The pointer names a
port and a VC, and the pick takes the pointer port's VCs from the pointer VC
up, then the ports above the pointer port, then the ports from 0 up, each at
its lowest eligible VC. The pointer moves to the VC after the pick, or to VC 0
of the next port after the last VC. A VOQ is eligible while it has a pending
packet, is not fenced and has fewer than ``ann_depth`` announced packets,
counting one still in the pipeline.

The pick is built around a single search over the ports in A0:

- The pick still in A2 is announced in the same cycle and is not yet in the
  ``announced`` count. Its port and VC are decoded one-hot in A1 from the
  stage register, so each VOQ checks its room with one AND of two flops
  instead of a VOQ compare.
- The pointer port is held one-hot, beside its index and the VOQ number of its
  VC 0. Its own VCs are selected by an AND-OR of the one-hot pointer.
- Every port finds its lowest eligible VC and that VOQ's number (a constant
  plus the VC) while the prefix search over the 64 ports runs. The one-hot
  grant then only selects them by an AND-OR, and no multiply follows the
  search.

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

The link decides in K1 whether the VOQ is empty, whether to announce directly
and whether to write the announce pointer. The VOQ's ``pending`` and
``announced`` are looked up by the record's port and VC in K0 and registered,
with the announce from A2 and a flush of that cycle applied to them. Links
and dequeues change VOQ state only in phase 1, so the registered copy is exact
in K1, and an assertion checks it against the VOQ state at every link. Each
VOQ's state update decides a direct announce from its own flags, so the
update does not wait for the lookup either.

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

- D0 (phase 0): the head RAM is read at ``{deq.port, deq.vc}``.
- D1 (phase 1): the cell, its link and the VOQ's cell count word are read.
  If the head cell ends its packet, the VOQ's ``announced`` count drops.
- D2 (phase 0): the new head (the link) is written unless the VOQ is now
  empty. The descriptor of the cell's packet is read at the first cell address
  from the head word, and the cell is freed. When any cell is freed, the
  cell count word with the freed cells taken off is registered.
- D3 (phase 1): the cell word is decoded from the register that the cell RAM
  keeps ahead of its decoder (``ARRAY_STAGE``). The cell, its flags from the
  head word and its descriptor are staged, and the cell count word is
  written.
- D4 (phase 0): beat 0 is loaded into the output register.
- D5 (phase 1): beat 0 at ``xb_out``.
- D6 (phase 0): beat 1 at ``xb_out``.

Whether the VOQ still holds cells after D2 is looked up in D1, with the
link, dequeue and flush of D1 applied to that one VOQ, and registered. The
head word's last flag arrives late in D1 and only picks one of the two
outcomes. The head write in D2 then reads it from a flop.

A dequeue of the same VOQ in the next slot reads the head in the cycle of
this write, and the RAM bypass returns the new head. A link into the VOQ in
D1 sees the VOQ as non-empty and appends behind the cell being dequeued, and
the link read in the same cycle returns the new link. A link in D3 sees the
VOQ empty and writes the head.

The descriptor is indexed by the packet's first cell. To keep it valid for
the later cells, the first cell of a multi-cell packet is not freed when it
leaves. It is freed in the phase 1 after the packet's last cell leaves, so a
packet holds one extra cell of buffer for that time.

A dequeue of a VOQ in filler mode (see Memory errors) reads no cell, link or
descriptor word and frees nothing. It sends a poisoned cell of the VOQ's
output VC at the same latency.

Flush
-----

``fl_cmd`` is taken in any cycle. ``fl_busy`` is high from the next cycle
until the flush is done.

For another output ``p`` we flush the 12 VOQs of ``p``:

#. From the cycle of the command, records for ``p`` are dropped at K0
   (FLUSH), and nothing for ``p`` is loaded into ``ann``, so the scheduler,
   which clears its state for ``p`` at the command, never hears of a packet
   of ``p`` again. The announce pick is held from the command's cycle to the
   end of the flush, which frees the first cycle of every slot on the link
   RAM. Direct announcements of other VOQs go on.
#. After 8 cycles, in which links and announce stages begun before the
   command finish, the VOQs are taken in VC order. The announce state and
   the fences of each are cleared. An empty VOQ is skipped. A fenced VOQ is
   not walked, because its links cannot be trusted. Its cells are first
   counted out of use (see Cells out of use), which holds the flush on that
   VOQ for two to four cycles, and it is then cleared.
#. Otherwise its tail is read in a phase 0 in which no record is taken, and
   its head in the next phase 1. If the head cell is not the first of its
   packet (the scheduler stopped part way), the packet's first cell, which
   holds the descriptor, is freed first.
#. The list is walked at one cell per slot: the link is read in phase 0 and
   the cell is freed in phase 1, in a cycle in which no other free list push
   is due. The link word is read once per cell and kept in registers while
   the push waits, and across the step that frees a started packet's first
   cell, so a lost word is reported once. A ``drop`` record (FLUSH) is sent
   at each cell that ends a packet.
   The walk stops at the tail. A walk that meets a lost head or link word
   stops there and goes back to the query of the same VOQ, which waits until
   the cells it did not reach are counted out of use.

A packet routed to ``p`` before it was disabled can come from a slow sender
and have its record taken after the flush has ended. K0 drops it as DISABLED
for as long as ``cfg.port_en`` of ``p`` is low, so nothing is queued for a
disabled output after its flush.

The flushed cells reach the credit module as freed cells, so their credits
are granted again. A flush of an output with nothing queued and nothing
fenced takes 21 cycles, and each queued cell adds one slot.

For the own port we reinitialize. A one-cycle reinit pulse resets the bump
allocator, the free list and arrival log pointers, the announce state and
pipeline, the fences and filler state, the packets in assembly and the
accounting counters. The record, closed-packet and drop job queues are then
popped empty. The credit module is not told of the discarded cells as freed
cells. Instead its per-VC occupancy is handed back one cell per cycle from a
copy of the occupancy per arrival VC kept here, which takes as many cycles as
cells were held. This happens while ``crd_enable`` is low (the port is
disabled), so no credit is granted for them. The same pulse restores the
credit module's cells out of use to its free count and its shared pool to
full size. RAM contents are left as they are, because the VOQ state in flops
says every VOQ is empty.

Memory errors
-------------

Every RAM wrapper corrects a single-bit error and reports it, and reports a
double-bit error as uncorrectable, in the cycle its read data arrives. We OR
the reports into ``ecc`` by kind. The cell and descriptor RAMs are of the cell
kind, the others (the VOQ cell count RAM included) of the pointer kind. A
dequeue's cell word and descriptor are both decoded in D3, so the
descriptor's report is counted a cycle later, and two errors of one dequeue
are counted twice. The effect of an uncorrectable word depends on where it
was read:

.. list-table::
   :header-rows: 1

   * - Word lost
     - Read by
     - Effect
   * - cell
     - dequeue (D1)
     - the cell is sent poisoned
   * - descriptor
     - dequeue (D2)
     - the cell is sent poisoned
   * - head
     - dequeue (D0)
     - fence and filler, this cell is already filler
   * - link
     - dequeue (D1), when the VOQ holds more cells
     - fence and filler from the next cell on, the head is not written
   * - link
     - announce (A2)
     - fence, the successor is not written to the announce pointer
   * - tail or announce pointer
     - announce (A1)
     - fence, the pick is dropped
   * - tail
     - link into a non-empty VOQ (K0)
     - fence and filler, the link word is not written
   * - free list
     - refill of the ready entries, at the read stage
     - the entry is dropped and the next one read, the cell goes out of use
   * - arrival log
     - drop walk
     - the cell is not freed and goes out of use
   * - head or link
     - flush walk
     - the walk of that VOQ stops there, and the cells it did not reach go out
       of use
   * - VOQ cell count
     - link (K0), dequeue (D1) or scan
     - the word is written back invalid, and the VOQ's cells are never
       counted out of use
   * - any pointer RAM
     - scrubber
     - counted only, the word is found again when traffic reads it

A link word read by the last cell of a VOQ is not used, so a lost word there
is counted and has no other effect. This matters because a freed cell's link
word is stale until the cell is linked again.

A fenced VOQ is masked in the announce pick and takes no new packets: K0
drops them (FENCED). Packets already announced stay with the scheduler, which
dequeues their cells. In filler mode these dequeues read no RAM and send a
poisoned cell each, which the obuf frees as POISON. A fence raised from the
announce side alone leaves the VOQ readable, so its announced packets still
leave from RAM.

Filler keeps packet boundaries, so the obuf frees and counts each packet once.
For a link lost in the middle of a packet, the head word gives the cell's
position in its packet and the descriptor the packet's cell count and last
cell. One tracker counts down the rest of that packet. For each packet
announced behind it (the tracker takes the count from the announce state), it
reads the link word of the previous packet's last cell, where the link wrote
the next packet's cell count and last cell. That read takes the first cycle of
a slot ahead of the announce pipeline, whose pick in A2 is then dropped and
made again. It comes at least one slot before that packet's first filler cell
is staged. Filler after a lost head or tail, filler of a second VOQ while the
tracker is busy, and filler whose lengths could not be read are sent as
one-cell packets.

The head RAM is read by the dequeue in every phase 0 and the link RAM in
every phase 1, at a fixed latency, so neither can wait for a scrub read. Their
scrubbers are enabled only in the other phase, where the scrubber takes the
cycles our reads leave free. That is every phase 1 on the head RAM except a
flush read. On the link RAM the announce pick is skipped once when phase-0
link reads have run for about ``scrub_interval`` cycles, which frees a phase 0
two cycles later. The tail, announce pointer, free list and arrival log RAMs
honour ``scrub_hold``: a record waits a slot, an announce pick in A1 is
dropped and picked again, and the free list refill and drop walk wait a cycle.

Credits and accounting
----------------------

The credit module (``gr_ibuf_credit``) keeps the occupancy and outstanding
credits of each arrival VC and decides the grants. Its policy is described in
the ingress note, section "Input buffer credit policy". It sees every
presented cell, every cell freed after a dequeue, and every dropped, deferred
or flushed cell freed.

The credit module sits inside ``gr_ibuf_account``. Cells out of use reach it
on its fence and lost-free inputs (see Cells out of use), and the reinit pulse
restores them.

A fence takes all its cells off the shared pool but only the VC's cells above
its reserve off the shared use. A fence near a full pool can therefore leave
the shared use above the pool, and the cells a VC below its reserve would be
granted are then held by other VCs. The credit module holds every grant below
the reserve (the top-up included) while the shared use is above the pool, and
for three cycles after any shrink, because the registered shared use follows
a shrink that late. Shared grants stop by themselves, since the free shared
space is then zero. Departures of the other VCs bring the shared use back
within the pool, and the held VC is topped up then.

Two exceptions keep the hold safe and the other VCs moving:

- A departure of a VC below its reserve still earns that VC one credit
  during the hold. The cell it frees pays for the credit, so the VCs that
  lost no cells keep sending at their reserve to every output.
- Once more cells are out of use than the pool holds, the reserves no longer
  fit in the buffer. Reserve grants are then held until the reinit restores
  the cells, and only departures below the reserve earn credits.

A free list entry can be lost while every free cell is already promised (the
credit module's free count at zero). The credit module then keeps the lost
cell as a debt, and its free count goes no lower than zero:

- Every cell that comes back to the free count (a freed cell, a credit given
  back, credits voided by ``crd_enable`` low, or a restore) pays the debt
  first.
- No credit is earned while a debt is open, in the cycle after it is paid,
  or in the cycle after any lost entry, because that entry may have taken the
  cell of an arrival or departure judged then. Top-ups wait as well.
- No grant is picked while a debt is open or in the cycle of a lost entry,
  so a grant already picked can still be shown in the next two cycles.
- Credits already at the sender are not taken back. Until the debt is paid,
  the sender holds one credit more than there are free cells for each lost
  entry. If it uses them all first, its last cell finds no free address and
  its packet is lost (see Enqueue). The walk of that packet hands the
  skipped cell back as a freed cell, which pays the debt, so neither a credit
  nor a cell out of use is left behind.

The free and outstanding credit counts come from the credit module. The
buffer keeps these counters itself:

.. list-table::
   :header-rows: 1

   * - Counter
     - Rises on
     - Falls on
   * - in assembly
     - a presented cell
     - a link (by the packet's cells), a dropped cell freed or lost
   * - queued
     - a link
     - a dequeued cell freed, a deferred first cell freed, a flushed cell
       freed, cells of a fenced VOQ counted out of use
   * - stranded
     - cells of a fenced VOQ counted out of use, a dropped cell lost with its
       arrival log entry
     - cells handed to the credit module
   * - out of use
     - cells handed to the credit module, a lost free list entry
     - reinit
   * - discarded
     - reinit, by the cells held
     - a cell handed back to the credit module after a reinit
   * - held, per arrival VC
     - a presented cell of the VC
     - a cell of the VC freed, handed out of use or handed back

Cells out of use
~~~~~~~~~~~~~~~~

A cell that can no longer be freed leaves the held count of its arrival VC and
shrinks the shared pool, so that the VC keeps its reserve for every other
output. There are four cases:

- the cells left in a fenced VOQ, including the first cell of a packet cut
  by the fence, which holds its descriptor, and packets linked behind a lost
  tail;
- the cells a flush walk could not reach after a lost head or link word;
- a dropped cell lost with its arrival log entry;
- a free cell lost with its free list entry, which leaves the free count
  instead of a held count, or becomes a debt when the free count is zero.

The cells of each VOQ are counted per arrival VC in the VOQ cell count RAM.
Only the three arrival VCs of the VOQ's class are counted, because the
ingress passes only packets whose arrival VC has the class of the output VC
(an assertion checks this at every link). A link adds its cells to the word,
a dequeue takes off each cell as it is freed, and a deferred first cell when
it is freed. Both updates read the word a cycle before they compute it (K0
and K1, D1 and D2). The new word is held in an update register and written
in the next cycle (K2, D3), as is the scanner's clear. We register the word
because the link record, the add, the SECDED encoder and the RAM bypass do
not fit in one cycle.

Because of the register, a read in the cycle in which an update is
registered returns the old word. The update register and the address of
that read are compared in the next cycle, and on a match the registered word
is used in place of the RAM data, with its error flags dropped. A read in the
cycle of the write gets the new word from the RAM bypass. Each update and
each scan read thus sees every update taken before it. A link into an empty
VOQ writes a fresh word, so the stale words a flush or reinit leaves are
never read.

A scanner in ``gr_ibuf_account`` walks the VOQs, one per cycle. A VOQ keeps
its cells for good once it is fenced, no dequeue or link is on its way, and
either it is in filler mode (its dequeues read nothing) or it has no packet
announced. The scanner then reads its word in the next phase 0, holding the
record intake for that slot, takes the counts in phase 1 and registers the
cleared word, which is written in the next phase 0. The counts are registered
too, and reach the per-VC hand-out and the queued and stranded counts in that
phase 0. A flag per VOQ (768 flops at full size) then marks the VOQ as handed
out. The scanner passes over a flagged VOQ without a read
until a link or a dequeue writes its word again, or a reinit clears every
flag. A fenced VOQ takes no link and a stuck one frees no cell (an assertion
checks this), so its word stays empty while the flag is set.

A flush that reaches a fenced VOQ waits in its query step until the scanner
has read and cleared that VOQ's word, because the flush clears the fence. The
query has the word read even when the flag is set, which costs one slot per
fenced VOQ of the flushed output. A fenced VOQ's cells go out of use within
one walk over the VOQs (768 cycles at full size) and four more cycles after
its last announced packet has gone.

The flush walk does not update the VOQ's word. While it walks a VOQ, the
cells it frees are counted per arrival VC instead. When it stops at a lost
word, the counts are kept, and the query of the same VOQ waits as for a
fenced VOQ. The scanner then hands out the word's counts less the cells the
walk freed.

Cells from the scanner and lost log entries are gathered per VC and handed to
the credit module one VC per cycle, lowest VC first, with all cells gathered
for it. A lost free list entry reaches the credit module one cycle after it
leaves the list. Nothing is handed out in the cycle of a reinit, which brings
every cell back.

Invariants
----------

These hold in every cycle and are concurrent assertions in the RTL:

- Free + queued + in assembly + stranded + out of use + outstanding credits +
  discarded = ``ibuf_cells`` + debt, and in the credit module free + held +
  owed + outstanding + out of use = ``ibuf_cells`` + debt.
- The cells in the bump region, the free list, its read in flight and its
  two ready entries, plus a free list entry lost in the last two cycles,
  plus the debt, equal free
  plus outstanding credits plus a cell in the holding register plus the
  unwritten cells plus discarded.
- The cell RAM is written only at a valid free address, a cell is linked
  only behind a written cell, and a lost packet is never linked.
- The credit module's occupancy equals queued + in assembly + stranded +
  discarded, and equals the sum of the held counts.
- Discarded cells are handed back only while ``crd_enable`` is low.
- Cells out of use are never more than their VC holds, and neither a VOQ's
  frees nor a flush walk take more cells of a VC than the VOQ's count holds.
- A VOQ flagged as handed out frees no cell.
- A packet is linked only into a VOQ of its arrival VC's class.
- Credits promised never exceed the free cells, no credit is earned while a
  debt is open or just paid, the debt never exceeds the cells out of use, and
  the restore meets no cell going out of use.
- At most one ``drop`` record per cycle, and no traffic while a reinit runs
  or before ``init_done``.
- The scrubbers of the head and link RAMs never hold their reads.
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
- Announcements can come in both cycles of a slot, a direct one in phase 0
  and a pipelined one in phase 1.
- A record may overtake its packet's last cell while that cell waits for its
  write slot. The record then waits.
- A dropped cell returns to the free list after the record, so it stays in
  the occupancy of its VC until then.
- An announcement already on ``ann`` in the cycle of a flush command for its
  output is taken by the scheduler, which clears its state for the output in
  the next cycle. Nothing for the output is loaded into ``ann`` from the
  command's cycle on.
- A flush of a fenced VOQ clears its fence and its state, but leaves its cells
  out of use until the own port is reinitialized.

Timing notes
------------

- The head RAM is indexed by ``{port, vc}``, so the D0 read address and
  enable are the scheduler's issue register, with one two-input multiplexer
  for the flush read and no arithmetic. Registering them in the ibuf would
  cost a cycle. The cell read must stay in phase 1, where no cell write is
  due, and the next dequeue of the same VOQ in the next slot needs the new head
  by its D0, so that cycle cannot be recovered and ``GR_DEQ_LAT`` would become
  6. If the wire from the scheduler alone does not close, the scheduler can
  send the VOQ a cycle early.
- The fence and filler flags are read through 768-to-1 multiplexers: at K0
  from the record queue's head, and in D1 from the registered dequeue, where
  the filler flag gates the cell and link read enables. The flag lookup was
  kept off the cycle in which ``deq`` arrives.
- The link's decisions in K1 (``link_empty``, the direct announce and the
  announce pointer write) read the VOQ's ``pending`` and ``announced`` from
  flops loaded in K0. The announce counters decide the direct announce per
  VOQ from their own flags.
- The announce pick reads the VOQ state through a prefix search over the 64
  ports (log depth) beside a 12-input search in every port, then one AND-OR
  by the grant. Nothing in A0 compares VOQ numbers or multiplies.
- Each RAM with two writers in different phases (head, link and announce
  pointer) steers its write address and data by the registered
  ``link_valid``. The late conditions (``link_empty``, the dequeue's remain
  flag, a lost tail) reach only the write enable, which the wrapper applies
  after the SECDED encoder.
- The link RAM scrub gap is formed from the next busy count and registered,
  so the scrub settings from the register file do not reach the pick's valid.
  A changed setting takes effect one cycle later.
- The drop job of a dropped record is registered before the job queue, and
  the scanner's counts are registered before they are summed, so neither sum
  follows a mux over every VOQ or the count RAM's decoder in one cycle.
- The credit module keeps each VC's used count less the reserve in a second
  register, so the shared room check compares it with the registered limit
  without a subtraction, and the cells that left are taken off each candidate
  used count before the select.
- The scan reads the fence, filler and announced state of the scanned VOQ
  through 768-to-1 multiplexers from its registered pointer. The VOQ cell
  count updates add or subtract one count of 11 bits between the RAM read and
  the update register. The SECDED encoder runs from that register in the
  cycle of the write.
- ``fl_cmd`` crosses the core from the statistics unit and arrives late at
  the input slice. It holds the announce pick as a whole in its cycle rather
  than masking its port, so it only gates the pick's valid. Only the link and
  announce stages compare its port.
- The cell RAM's enable and address, and the arrival log's write data, come
  from the free list's head and read stage registers and the bump pointer.
  With the list entry's decode in front of the enable, one net drove every
  cell RAM macro, and the input slice failed static timing before repair by
  233.5 ps there (``make synth``, ``750b140``). On ``e7747be`` no failing
  path starts at the free list RAM. The flush walk keeps its VOQ number in a
  register beside its VC, so the VOQ lookups that answer its query do not
  follow a multiply.
- ``make synth`` gave ``in_slice`` -197.7 ps before repair on 163 endpoints
  and +1.3 ps in the layout estimate on ``e7747be``, the same in two runs.
  The worst groups before repair are the credit module's used count into its
  free count and credits, the flush port into the announce fence flag, and
  the record queue head into the announce state. The worst path of the
  estimate runs from the link RAM's decode into the announce fence flag.
- On ``6cd4e8f`` (with the shared route RAMs) ``make synth`` gave
  ``in_slice`` -256.9 ps before repair on 59 endpoints and +4.6 ps in the
  estimate. The estimate's four worst paths were the credit module's used
  counts into its free count (+4.6 ps), the link RAM decode into
  ``fence_raised`` (+4.8 ps), the record queue head into the VOQ state of K0
  (+6.0 ps) and the cell RAM's row select through the decode into the
  dequeue's output stage (+12.4 ps). The four changes below take those
  paths out of the estimate's worst four.
- On ``f43e588`` ``make synth`` gave ``in_slice`` -423.5 ps before repair on
  620 endpoints and +4.2 ps in the estimate, the same in two runs. The
  estimate's worst paths are now in the announce unit: the announce pointer
  RAM decode into the link RAM scrub gap (+4.2 ps) and into ``pending``
  (+8.0 ps), and the pick from the in-flight VC into the pointer (+4.9 ps).
  Before repair, 10 of the 26 failing groups (down to -423.5 ps) start at the
  slot phase flop and run into the free list read, through one inverter
  that drives 26 loads (114 fF) and takes 758 ps. The cell RAM write data
  (-241.7 ps, a weak cell on 4 macro pins) and the RAM reads into the head
  RAM and the cell RAM address also hang on heavy nets, as do the flush
  walk's VOQ decode and the dequeue stage into the credit module. Repair
  buffers those. The credit module's used counts into ``earned_q``
  (-100.9 ps) and into the owed counts (-27.5 ps), and the arrival log's
  read word into the used counts (-117.1 ps), are logic depth of 36 to 38
  cells with no net over 16 loads, and the estimate closes them by sizing.
- The credit module adds the credits earned in a cycle to its free, credit
  and owed totals a cycle later, from a register (``earned_q``). Each total
  is read as its register plus or minus ``earned_q``, so the counts are
  those of plain counters. The grants take the debt hold from a flop
  (``debt_recent_q``), which covers the sign of the free count because
  credits never exceed the free cells, and an assertion checks that. Neither
  the sum over the 12 VCs nor the subtraction of ``earned_q`` then runs into
  the grant decisions and the free count in the same cycle.
- The record queue keeps its head entry in a register (``HEAD_REGISTER`` of
  ``gr_fifo``), so the K0 lookups by the record's port and VC start at a flop
  and not at the queue's pointer select.
- A new fence (``fence_raised``) is found per source. Each source looks its
  VOQ's fence flag up by its own index, which is known early, and the late
  error flags only select among the lookups. It used to be a reduction over
  every VOQ's next fence flag, behind the link RAM decode.
- The cell RAM registers its word ahead of the decoder (``ARRAY_STAGE``).
  The dequeue takes the word in D3, a cycle after it leaves the array, so the
  register costs no cycle, and it takes the place of the storage's read
  hold. The decode then starts at flops. Before, the timing ran from the
  macro row select through the hold's select and the decode into the output
  stage, although the word is only taken from the hold.
- Every read by a signal index whose range passes the end of its array (a VC
  index of 4 bits into 12 flags, a VOQ index of 10 bits into 768 entries) is
  written as a compare against each constant index, so an index past the end
  reads 0 in simulation and in the netlist alike.

Verification
------------

The testbench in ``dv/unit/ibuf`` drives the unit against a model written
from the interface contract. A link partner model sends cells only against
usable credits, with a random return trip, and drops its credits when
``crd_enable`` falls. Packets of 1 to 16 cells go to random VOQs, with
drops, drops part way and ``crd_enable`` falls in mid-traffic. A scheduler
model dequeues only announced cells, from a random VOQ each slot. The
testbench checks every grant against the reserve and the pool, the announce
order, cell counts and depth per VOQ, every announce pick against a flat round
robin that the testbench runs over the DUT's VOQ flags (pending, announced,
fence and the pick in A2), every dequeued cell's data and sideband
in VOQ order at ``GR_DEQ_LAT``, every ``drop`` and ``rx_pkt`` record against
the packets the model dropped or linked, the cell error counts on ``ecc``, the
outstanding credit total and the accounting sum in every cycle, and at the end
of each test an empty buffer, every cell on the free list, at least the
reserve granted to every VC, and nothing fenced or flushing. Every packet
has an arrival VC of its output VC's class, as the ingress guarantees. The
testbench also keeps every VOQ's cell counts from the link, dequeue and scan
events and checks the word each update reads and the word it writes in the
next cycle.

Twenty-three corner cases are counted from the RTL and each must occur (among
them a link and a dequeue of one VOQ in one cycle, a count word read in the
cycle its previous update is registered, a VOQ refilled right after it
empties, a repeated pick of one VOQ, drops part way, the drop walk, a flush
that meets a started packet, a record dropped because its output is being
flushed, one dropped because its output is disabled, a reinit with cells
queued and in assembly, a packet finished as filler, a link RAM scrub gap, a
scrub hold on the tail RAM and a flush held on a fenced VOQ).

The cells handed out of use are summed per VC from the RTL and compared with
the cells the model knows can no longer leave. When a test expects cells out
of use, it stops new packets, waits until every other packet has left, and
checks that each VC with cells out of use holds no cell in the credit module
and still has its reserve granted. The scanner must then read no VOQ count
word during a further walk over the VOQs.

The tests are:

- random traffic, a reset in mid-traffic followed by traffic after
  ``init_done``, a stalled scheduler that holds one VOQ at the announce depth,
  and contention on three VOQs with long packets;
- fenced outputs: six output VCs in use are fenced at a time, changed six
  times while no record is on its way, and every packet for them is expected
  as a FENCED drop;
- cell errors, with scrubbing at an interval of 2 cycles: 200 times a queued
  cell is found by its data in the cell RAM and one or two bits of its stored
  word are flipped, and
  every third time one bit of its link word. A single flip must leave the data
  intact, a double flip must poison that cell alone, the cell error counts must
  match exactly, and link flips must be corrected without a lost word;
- a pointer error, with the same scrubbing: a 16-cell packet with a 1-cell
  and a 3-cell packet announced behind it in its VOQ is dequeued part way, the
  link word of its next cell gets a double flip, and the rest of the packet and
  both packets behind it must come out as filler with their own boundaries
  (poisoned, first and last flags, cell counts). The VOQ must be fenced, three
  later packets for it dropped as FENCED, the first cell of the broken
  packet, the cells after the lost link and both packets behind (15 cells,
  6 at the formal size) must go out of use on their arrival VCs, and a
  reinit must clear the fence and return every cell;
- the same pointer error with the output flushed as soon as the VOQ is
  fenced: the flush must wait once for the fenced VOQ, clear the fence
  without a FLUSH record for its packets, and leave the same cells out of
  use;
- a lost tail: a VOQ is held at the announce depth with one more packet
  pending, and the tail word gets a double flip. The announced packets must
  still leave from the RAM intact, the pending packet's cells must go out of
  use on its arrival VC, and the error must be reported once;
- the same lost tail with the output flushed once the first packet has left
  and the VOQ is fenced. The two packets still announced keep the scan from
  the VOQ, so the flush must wait once and have their cells and the pending
  packet's counted out of use (9 cells);
- a flush walk stopped by a lost link: two packets of 3 and 4 cells are
  queued in a VOQ, the link word of the second cell gets a double flip, and
  the output is flushed. The walk must free the first two cells, give no
  FLUSH record for the VOQ, wait once, leave the other 5 cells out of use,
  and report the lost word once;
- a flush walk held at a lost link: the same two packets, queued in VC 0 of
  their output, with a double flip in the link word of the head cell. Records
  of four dropped packets of full length are held and let go when the flush
  query reaches the VOQ, so the drop walk takes the free list push slots
  while the flush walk stands on the head cell. The walk must wait at least
  one slot there, free the head cell alone, leave 6 cells out of use and
  report the lost word once;
- a lost arrival log entry: records are held until a dropped packet with all
  its cells written waits, and the log entry of its first cell gets a double
  flip. That one cell must go out of use on the packet's arrival VC, and the
  error must be reported once;
- a lost free list entry: once every cell has been used, the next list entry
  to be read gets a double flip. Exactly one cell must go out of use, the
  error must be reported once, traffic must go on, and the reinit must return
  the cell;
- a free list entry lost at a free count of zero (``ibuf_no_address`` at
  R8 and ``ibuf_no_address_layout``, each run alone): single-cell traffic at
  the largest alpha with no dequeues fills the buffer until the sender
  stalls. The testbench then double-flips as many list entries as the credit
  module has unpromised free cells, and one more, and one cell reads them
  all. The sender then spends every credit it holds in packets of up to 16
  cells. The model keeps the free cells from its own counts and expects the
  cell that finds none to lose its packet, which must come as one POISON
  drop. Every queued cell must then leave intact, the debt must be paid,
  only the flipped entries may stay out of use, and a reinit and random
  traffic must follow. This test kills mutant M011, which leaves the list
  head valid after the take that empties the list. It is not run at the
  formal size, where the stalled sender holds too few credits to read the
  lost entries;
- output flushes: four times an output is masked in the scheduler model while
  one of its packets is part way out, records for it are held back over the
  command, and every packet in its VOQs or arriving during the flush is
  expected as a FLUSH drop, with traffic to the other outputs going on. The
  output's ``port_en`` is cleared at the command, and after the flush one
  more packet is sent to it, whose record comes after the flush has ended and
  which is expected as a DISABLED drop;
- own reinit, three times, with the link down, cells queued, in assembly and
  in flight, after which every cell must be free and the traffic must resume;
- two rate tests with one-cell packets offered every slot (one VOQ, and four
  VOQs in rotation) and the scrubbers on at an interval of 40 cycles, which
  must deliver at least 0.99 cells per slot without a credit stall. The rate
  tests need a reserve of 16 cells to cover the credit return trip, so they
  are not run at the formal size.

The credit module's own test (``ingress_credit_full`` and
``ingress_credit_layout``) is described in the ingress note, section "Input
buffer credit policy". A third run of the same bench
(``ingress_credit_lost_zero``) fills the pool at the largest alpha, loses
free cells one at a time until the free count is zero, and then loses one
more. The bench keeps the debt from the ports (a loss while the cells held,
granted and out of use fill the buffer, paid by every freed cell and credit
given back). It requires the free count to stay at zero, no grant while the
debt is open, no more than the debt in excess cells in any cycle, and the
reserves and the full free count back after the pool drains and the port is
reinitialized.

.. list-table::
   :header-rows: 1

   * - Build
     - Simulator
     - Seeds
     - Passed checks per seed
     - Failed
   * - R8 (``ibuf_r8``)
     - the simulator
     - 1, 2, 5, 7
     - 2,696,000 to 2,716,000
     - 0
   * - LAYOUT
     - the simulator
     - 1, 2, 5, 7
     - 2,453,000 to 2,461,000
     - 0
   * - FULL, 20,000 random cycles (``ibuf_full``)
     - the simulator
     - 1
     - 1,830,500
     - 0
   * - FORMAL, no rate tests (``ibuf_formal``)
     - the simulator
     - 1, 2, 5, 7
     - 2,122,000 to 2,136,000
     - 0
   * - R8, LAYOUT, FORMAL, 20,000 random cycles
     - the simulator
     - 10 to 29
     - 60 runs
     - 0
   * - LAYOUT (``ibuf_layout_vl``)
     - Verilator
     - 1
     - 2,455,418
     - 0

The single-VOQ and four-VOQ rate tests measured 1.000 cells per slot in every
run. In the R8 run of seed 1 the cell error test flipped 153 cell words and
49 link words. The 74 corrected and 79 uncorrectable cell words were each
reported once, as expected. The link words gave 99 corrections, counting
scrub reads, and no lost word.

Limitations
-----------

- A fenced VOQ whose count word was lost keeps its cells held (not out of
  use) until the next reinit of the own port, and its VCs' credits are
  reduced by those cells until then.
- While a sender keeps shared credits it does not use, a fence can leave the
  shared use above the shrunk pool for as long as it keeps them. The fenced
  VC then gets no credit back, for any output, until that sender uses or
  gives back its credits, because the cells of its reserve are promised to
  the other sender. The same holds for every VC that lost cells once more
  cells are out of use than the pool holds, until the reinit.
- Filler lengths are tracked for one VOQ at a time and only after a lost
  link. The other cases send one-cell filler packets, which the obuf counts
  one drop each.
- No test reaches a cell that finds no free address because two list
  entries in a row were lost while free cells were left. The RTL takes the
  same path as in the debt case.
