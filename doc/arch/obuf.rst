Output buffer (gr_obuf)
=======================

``gr_obuf`` holds the cells of one output port. Cells from the crossbar are
written to free cells of a single-port cell RAM and chained per (input, VC)
in a reassembly context. When a packet's last cell arrives, its chain is
spliced whole onto the packet queue of its output VC, where the egress finds it
through ``head[v]`` and reads it cell by cell with ``rd``. A packet with a
poisoned cell goes to a drop queue instead, and a walker returns its cells to
the free list. Every cell the scheduler admitted is reported back to it on
``ob_free`` once it is read, dropped or flushed, or once the packet it was
reserved for is dropped without it. Only cells that an error takes out of use
are never reported.

The unit also decides ECN marks, keeps the fences of its VC queues after
uncorrectable pointer errors, flushes the contexts of a disabled input,
reinitializes itself when its own port is disabled, and reports drops, marks
and memory errors.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Signal
     - Direction
     - Use
   * - ``xb_in``
     - in
     - cell beats from the crossbar, at most one cell per slot
   * - ``ob_free``
     - out
     - cells returned for one VC, at most one record per cycle
   * - ``depth``
     - out
     - occupancy quantized to 4 bits, registered
   * - ``head[VCS]``
     - out
     - cells and bytes of the first unstarted packet of each VC queue
   * - ``rd``, ``rd_beat``
     - in, out
     - egress read of the next cell of a VC, and the two beats it returns
   * - ``init_done``
     - out
     - every RAM wrapper has cleared its words, cells may arrive
   * - ``port_index``
     - in
     - tells a flush of the own port from a flush of another input
   * - ``cfg``
     - in
     - ``ecn_threshold``, ``scrub_enable`` and ``scrub_interval`` are read
   * - ``fl_cmd``, ``fl_busy``
     - in, out
     - flush command and its busy flag
   * - ``fence[VCS]``
     - out
     - VC queue fenced after an uncorrectable pointer error
   * - ``drop``
     - out
     - one record per dropped packet (POISON, FENCED, FLUSH), registered
   * - ``mark``
     - out
     - one record per marked packet (class, bytes), registered
   * - ``ecc``
     - out
     - corrected and uncorrectable errors per kind (cell, pointer), registered

Structures
----------

.. list-table::
   :header-rows: 1

   * - Structure
     - Where
     - Contents
   * - cell RAM
     - ``u_cell_ram``, ``gr_ram_sp``, ``obuf_cells`` words
     - both beats and the cell sideband (1,064 bits at full size)
   * - link RAM
     - ``u_link_ram``, ``gr_ram_1r1w``, ``obuf_cells`` words
     - word ``a`` holds the address of the cell after the cell at ``a``
   * - context RAM
     - ``u_context.u_context_ram``, ``gr_ram_1r1w``, ``ports x VCS`` words
     - poison, ECT, packet cell count, cells arrived, head and tail
   * - cell count RAM
     - ``u_context.u_cells_ram``, ``gr_ram_1r1w``, ``ports x VCS`` words
     - a copy of the packet cell count of each context, zero when idle
   * - free FIFO RAM
     - ``gr_ram_1r1w`` in ``gr_obuf_free``
     - returned cells, behind a bump pointer over cells never used
   * - packet info RAM
     - ``gr_ram_1r1w`` in ``gr_obuf_queues``
     - cells, bytes, VC and ECN mark of a queued packet, by its first cell
   * - next packet RAM
     - ``gr_ram_1r1w`` in ``gr_obuf_queues``
     - first cell of the packet behind it in the same queue
   * - queue fronts
     - flops, 13 queues (12 VCs and the drop queue)
     - the first two packets of each queue, fetch pointer, tail, count

Every RAM is protected by SECDED in its wrapper. The four pointer RAMs other
than the context and cell count RAMs are scrubbed. A packet is named by its
first cell, so the packet RAMs need no allocator of their own. The first two
packets of every queue sit in flops, which lets ``head[v]`` move to the second
packet in the cycle after the first ``rd`` of a packet. Packets behind the
front are linked in the next packet RAM, and a round-robin arbiter refills one
front per cycle from the packet RAMs. A splice goes straight into the front
when nothing is linked behind it and the front has room before this cycle's
pop, which keeps the egress ``rd`` off the packet RAM write enable.

Modules
-------

The unit is split so that no file holds much more than 600 lines of logic.
The cell and link RAMs stay in ``gr_obuf``, where the top-level testbench
reaches them. ``gr_obuf.sv`` is the longest file at about 610 lines of code
before its assertions, and 210 of these connect the ports of its eight
instances, so it is not split further.

.. list-table::
   :header-rows: 1

   * - Module
     - Instance
     - Contents
   * - ``gr_obuf``
     -
     - arrival capture, fences, link and cell RAMs, cell release, memory error
       events, flush busy, the cell invariant
   * - ``gr_obuf_context``
     - ``u_context``
     - context RAM, context update, clear walk, flush walk, splice stage
   * - ``gr_obuf_queues``
     - ``u_queues``
     - VC and drop queues with their packet RAMs
   * - ``gr_obuf_read``
     - ``u_read``
     - egress read state, filler, read data pipeline to ``rd_beat``
   * - ``gr_obuf_walk``
     - ``u_walk``
     - drop walker
   * - ``gr_obuf_free``
     - ``u_free``
     - free list and ``depth``
   * - ``gr_obuf_account``
     - ``u_account``
     - cell counts per VC, ECN decision, ``held_count``, ``ob_free``, drop
       and mark reports

Arrival pipeline
----------------

Cycle numbers are for a cell whose beat 0 is on ``xb_in`` in cycle a. The unit
has no slot phase of its own, so a can be either phase.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Step
   * - a
     - beat 0 is captured and its context (``src * VCS + vc``) is read
   * - a+1
     - beat 1 arrives, a free cell is taken, the context is written back (cleared
       on the last cell), the cell is linked behind the old tail, the whole cell
       is placed in ``pend_q``, and a last cell's ECN mark is decided
   * - a+2
     - the context and link words are written, ``pend_q`` is written to the cell
       RAM (a+3 if a read holds the port), and a last cell's packet is spliced
       onto its queue. A packet spliced onto an empty queue is shown on
       ``head[v]`` from the splice register
   * - a+3
     - ``head[v]`` shows the packet from the front if it is first in its queue

The context and link words are written a cycle after they are computed, so
that the SECDED decode of the context word and the encode of the new words fall
in different cycles. The next cell of the same context is read no earlier than
a+2, and the first read of a new link word comes no earlier than its write, so
both meet the wrappers' write-first bypass. A cell for a fenced VC is not
stored: it takes no cell and no link, and only its context count moves on. A
cell other than its packet's first whose context word is uncorrectable takes a
cell without waiting for the decode, and that cell leaves use. A first cell
needs nothing from the old word, so it is stored as usual. The packet cell
count is written from the sideband of every cell, never from the old word, so
a context rewritten after a lost read still holds the right count. The cell
count RAM is written with the context RAM, at the same address and with the
same count.

A packet that lands on an empty queue is shown in a+2, a cycle before it is in
the front. An ``rd`` in a+2 starts it from the splice register, and the splice
is then not written to the front. The cell RAM read for that ``rd`` is in a+3.
The last cell's write can be held to a+3 only by a read in a+2, which would
need an ``rd`` in a+1, so the cell is always written before it is read.

Read pipeline
-------------

.. list-table::
   :header-rows: 1

   * - Cycle
     - Step
   * - t
     - ``rd`` for VC v, the cell address is taken from the head packet, from the
       started packet's read pointer, or from the link RAM output when the link
       was read in t-1
   * - t+1
     - cell RAM read, link RAM read for the next cell of the packet, cell
       returned to the free list and reported on ``ob_free``
   * - t+2
     - link RAM output valid, read pointer updated, the cell word decoded into
       the cell RAM's read stage
   * - t+3
     - beat 0 on ``rd_beat`` from the read stage
   * - t+4
     - beat 1 on ``rd_beat`` (the read stage holds, because the next read is
       in t+3 at the earliest and lands in the stage at the end of t+4)

The link is read a cycle after ``rd`` so that the link RAM is never read on two
cycles in a row (see below). An ``rd`` in t+2 on the same VC takes the address
straight from the link RAM output.

``rd_beat`` carries the stored sideband. ``sb.mark`` is set on both beats of a
marked packet's first cell and clear elsewhere. ``sb.poison`` is set when the
cell arrived poisoned or its cell RAM word is uncorrectable, so the egress ends
the packet with ``err``. An ``rd`` on a fenced VC returns filler: zero data,
``sb.poison`` set, ``sb.first`` clear and ``sb.last`` on the packet's last cell.

RAM port use per cycle
----------------------

.. list-table::
   :header-rows: 1

   * - RAM
     - Write
     - Read
   * - cell
     - ``pend_q`` in any cycle without a read
     - the cycle after ``rd``
   * - link
     - beat-1 cycle of a stored cell that is not first
     - the cycle after ``rd``, otherwise the drop walker
   * - context
     - beat-1 cycle, flush walk, clear walk
     - beat-0 cycle, otherwise the flush walk
   * - cell count
     - with the context RAM
     - flush walk
   * - free FIFO
     - cycle after a return, unless the return is handed straight to allocation
     - refill of the allocation registers
   * - packet info
     - splice behind the front
     - front refill
   * - next packet
     - splice behind a linked packet
     - front refill

A scrubbed RAM needs a cycle without an owner read at least once per
``scrub_interval`` cycles, or it raises ``scrub_hold`` and the owner must not
read in the next cycle. We keep the link and free FIFO RAMs from ever being
read on two cycles in a row, so their scrubbers always find a cycle and the
hold never rises (an assertion checks it). The walker steps only when neither
the previous cycle read the link RAM nor the present ``rd`` will read it next
cycle, so it frees at most one cell every two cycles. The packet RAMs obey the
hold by skipping a refill. The context RAM is not scrubbed, because the flush
walk reads it between arrival reads and an arrival read cannot wait. Every
context in use is rewritten on each of its cells. The cell count RAM is
rewritten with it and is not scrubbed either.

Free list and allocation
------------------------

Two addresses are kept ready in registers, refilled from the bump pointer,
then from the FIFO RAM. A cell arriving every slot always finds one, even when
a FIFO entry comes back uncorrectable and is dropped. When the list is empty,
a returned cell is put straight into the registers, because the scheduler can
admit a cell on the cycle it sees the return on ``ob_free``. That choice looks
at the registers before the present cycle's take, so an arrival does not reach
the FIFO write enable.

Admission accounting
--------------------

The scheduler decides admission from its own count per VC: the whole cell
count of each admitted packet, less the cells returned on ``ob_free``. The unit
keeps the matching count in ``held_count[v]``:

- it rises by ``sb.pkt_cells`` at the edge that ends the beat-1 cycle of a
  packet's first cell (cycle a+1), whether the cell is stored or not;
- it falls by ``ob_free.count`` at the edge that ends the cycle ``ob_free``
  is valid, the same edge at which the scheduler subtracts it.

So ``held_count[v]`` equals the scheduler's count less the packets of VC v
admitted whose first cell has not yet arrived. Both are cleared when the port
is reinitialized.

``ob_free`` carries two kinds of record. A read or walked cell gives a record
of count 1 in the cycle after, in step with the free list. Cells reserved for
a packet that never took a cell here (the rest of a flushed packet, or a
packet completed or flushed on a fenced VC) are queued per VC and sent in
cycles without such a record, up to a largest packet per record, lowest VC
first. That pick
is registered and used in the next cycle, and a cycle that sends one makes
the next pick invalid, so such records go out at most every other cycle. They
also wait in cycles with an ``rd`` or a walker step, filler reads included.

A cell that leaves use is never returned, so it stays in the admission count
until the port is reinitialized, and the scheduler never admits into a cell
that is gone:

- cells queued on a VC when it is fenced, and the unread cells of a packet the
  egress has started, are not reported (filler reads report nothing);
- cells in reassembly when their VC is fenced, and a cell taken for an arrival
  whose context word is lost, are withheld from the whole-packet record sent
  when their packet completes or is flushed. The withheld count is kept per
  VC, so one packet's record can carry another's shortfall, and the returns
  of the VC are exact once all of its packets in reassembly have been
  reported;
- the cells a drop walker or drop queue error leaves unreached are not
  reported;
- a lost free list entry belongs to no VC, so one cell is withheld from the
  next return of any unfenced VC.

All but the last stay with the VC that held the cells.

ECN
---

A packet is marked when its last cell arrives (cycle a+1) if its ECT bit is set
(beat 0 of its first cell, byte 3 bit 5, held in the context) and the cells of
its VC held here, this cell included, exceed ``cfg.ecn_threshold`` of its
class. The count covers cells in reassembly and queued cells not yet read, and
excludes cells on the drop queue. The mark travels with the packet through the
queue to its first cell on ``rd_beat``, and a splice onto a VC queue reports it
on ``mark`` one cycle later.

Drops
-----

Each dropped packet gives one ``drop`` record, with the class of its VC:

.. list-table::
   :header-rows: 1

   * - Cause
     - When
   * - POISON
     - a packet with ``sb.poison`` on any beat is spliced, or a flushed context
       had already taken a poisoned cell
   * - FENCED
     - a packet completes or is flushed while its VC is fenced, it was queued
       on a VC queue when the fence was set, or the flush walk lost its context
       word
   * - FLUSH
     - a clean context of a disabled input is flushed

A splice gives its record at once. Packets emptied from a fenced queue are
counted per VC and reported one per cycle in the cycles between. A packet
started by the egress when its VC is fenced is not counted here, because the
egress ends it with ``err`` and counts it.

Flush
-----

``fl_cmd`` is valid for one cycle, and ``fl_busy`` rises in the next cycle.
The command is registered before it is decoded, so the unit acts on it one
cycle later.

For another input p, the flush walk reads the 12 contexts of input p, one
every two cycles in cycles without an arrival read, and clears each. A context
with cells is spliced onto the drop queue with the cells that arrived, and the
walker frees them. Its packet is reported on ``ob_free`` as a whole, the walked
cells one at a time and the cells that never arrived in one record. No cell of
the packet was returned before, so none is returned twice. When the walker
meets an uncorrectable link in such a packet it stops there, and the cells
behind it stay out of use and in the VC's admission count until the port is
reinitialized. The cells that never arrived are still returned. Input p
must have stopped sending before the command, which the scheduler's drain
guarantees and an assertion checks. ``fl_busy`` falls when the walk is done
and the drop queue, walker and pending returns are empty.

When the flush walk finds a context word uncorrectable, it reads the packet
cell count from the cell count RAM in the same cycle:

- A count of zero means the context was idle. The error is only counted, and
  the word is cleared like any other.
- A nonzero count means a packet was open. Its VC is fenced, which moves the
  packet's stored cells out of use with the VC's other stored cells and
  withholds them. The packet is then spliced as a packet flushed on a fenced
  VC: it is dropped (FENCED), and its whole cell count is reported less the
  withheld cells, so the cells that never arrived are returned and the stored
  ones stay in the VC's admission count until the port is reinitialized.
- When the cell count word is uncorrectable as well, nothing is known about
  the packet. The VC is fenced, no drop is reported, and the packet's cells
  that never arrived are not returned. Its stored cells stay in the VC's
  withheld count, so later packets of that VC are reported short by as many
  cells.

An uncorrectable cell count word under a readable context word is only
counted.

For the own port, every structure is cleared at once: free list,
queues, fronts, walker, read state, fences, counts, pending returns and
reports. A clear walk then writes every context and its cell count copy to
zero, one per cycle (768 cycles at full size), and ``fl_busy`` falls when it ends. Nothing is
counted and nothing is reported on ``ob_free``, because the scheduler clears its
own counts. No cell and no ``rd`` may come while this runs.

Memory errors and fences
------------------------

Single-bit errors are corrected by the wrappers and only counted. The effect of
an uncorrectable word depends on where it is read.

.. list-table::
   :header-rows: 1

   * - Word
     - Effect
   * - cell RAM, read for the egress
     - both beats leave with ``sb.poison``
   * - link RAM, read for an ``rd`` of VC v
     - VC v is fenced, the rest of the packet is filler
   * - link RAM, read by the walker
     - the rest of that packet leaves use
   * - context RAM, read for a packet's first cell
     - only counted
   * - context RAM, read for any other cell
     - the VC is fenced, and the cell leaves use
   * - context RAM, read by the flush walk
     - as described under Flush
   * - cell count RAM
     - only counted, unless the context word is lost too
   * - packet RAMs, front refill of VC queue v
     - VC v is fenced. The next packet word of the last linked packet is not
       followed, so an error there is only counted
   * - packet RAMs, front refill of the drop queue
     - the linked part of the drop queue leaves use
   * - free FIFO RAM
     - the cell leaves use
   * - any scrubbed RAM, found by the scrubber
     - only counted

A fence of VC v moves every stored cell of VC v (in reassembly and queued) out
of use at once and empties the VC queue. Later cells for VC v are not stored.
Each packet that completes on VC v is reported on ``ob_free``, less its cells
that left use, and dropped (FENCED). ``fence[v]`` holds
until the port is reinitialized, and a reinitialization in the same cycle as a
new error wins.

Every error found in a cycle is ORed per kind into ``ecc`` in the next cycle,
so two errors of one kind in one cycle count once.

Depth
-----

``depth`` is ``obuf_cells`` minus the free count, times 16, shifted right by
the address width, and saturated at 15. The occupancy includes cells in
reassembly, queued, waiting to be walked, and out of use. ``obuf_cells`` must
be a power of two, which elaboration checks.

Initialization
--------------

After reset the wrappers clear their words (the context and cell count RAMs
768 cycles at full size, the others 512), and ``init_done`` rises in the cycle
after the last of them is done. Cells must not arrive before that.

Invariants
----------

Every cell is counted in exactly one place, and an assertion checks in every
cycle that

free + reassembly + queued + being dropped + being returned + out of use = ``obuf_cells``

where "being returned" is the one-cycle register between a read or walk step
and the free list. Reassembly, queued and dropping cells are counted per VC.

Other assertions cover the arrival order of beats, a free cell for every stored
arrival, the first flag against the context count, the packet cell count at the
last cell, ``rd`` spacing, a ``rd`` that starts a packet only when one is shown
and never on a fenced VC, known link words on every pointer that is followed,
link RAM reads never on consecutive cycles, scrub holds that never rise, a
return never above ``held_count``, quiet inputs during a reinitialization and
from a flushed input, the front depth and refill of every queue, the free list
count against the bump pointer, FIFO and registers, and known control outputs.

Timing
------

The filler decision of an ``rd`` waits for the link RAM decode, a new fence
waits for a link, context or packet RAM decode, an arrival's take waits for
the context decode and the fences, and a free list loss waits for the FIFO RAM
decode. All of them settle late in the cycle, so every count they change is
formed ahead and they only select at the registers:

- The queued cells of each VC are formed with and without the read, and the
  fence drop counts with and without the pop and the report.
- The free list's FIFO count is formed for a fetch and for none, and its free
  count for no, one and two cells taken or lost.
- ``gr_obuf_account`` forms its report and withheld counts for three outcomes
  of the cycle (no report, the pending record, a released cell), each with and
  without a new fence. The outcome is picked by AND-OR of a one-hot select.
  Synthesis shares the adders of the outcomes behind a mux and so moves the
  select in front of them, which it does not do for the AND-OR.
- A queue pops from its own VC's started flag and ``rd`` select, with no
  select of the started count across VCs.

The cell RAM wrapper has a register after its decoder (``READ_STAGE``), which
holds the whole cell word, both beats and the sideband. ``rd_beat`` is driven
from that stage through the beat select, so the SECDED decode of the
1,064-bit word has a cycle of its own and the read costs no extra cycle. The
uncorrectable flag comes from the stage with beat 0 and is kept in a flop for
beat 1. Filler data is zeroed and the filler sideband chosen after the
registers, by a flag registered with beat 0, so the filler select is not
behind the cell RAM decode either.

The RAM wrappers decode the array word alone. A word returned by the
write-first bypass was just written as a whole code word, so it needs no
correction and its error flags are zero. That keeps the bypass select out of
the error flags, which start the filler and fence paths above.

The splice stage keeps the VC queue a packet joins (one-hot) and its drop flag
in registers of their own. A queue cleared by a fence can still win a refill,
whose fetch is then dropped, so the clear stays off the packet RAM read
address. A queue's fetch pointer is read only while packets are linked behind
its front, so a clear leaves it as it is, and a fence, which follows the
context RAM decode, does not reach its enable. The flush walk's cell count decode has 5 data bits and settles before
the context word's error flag, which still only selects the fence and the
splice total.

On the commit this work started from (``89181a0``), ``make synth`` gave
``out_slice`` -11.9 ps before repair and +0.4 ps in the layout estimate. One
of its failing paths ran from the link RAM decode into the queued counts, and
the withheld counts failed next (by up to 47 ps) as the other paths were
shortened. On ``49e602c`` the unit gave 1.4 ps before repair, from the
context RAM decode through a fence and the queue clear into a fetch pointer,
and 8.0 ps in the estimate, from the cell RAM's read hold through the SECDED
decode of the cell word into the read data register, as on ``12437e8``.

With the read stage and the clear taken off the fetch pointer and the front
payload, ``make synth`` gave ``out_slice`` +57.5 ps before repair and +7.1 ps
in the layout estimate on ``1b89931``, the same in two runs, with no failing
endpoint, 58,518 cells and 12,166 flops (56,021 and 11,645 on ``49e602c``).
The worst path before repair now runs from the packet info RAM into a queue
front. The worst path of the estimate is the decode itself, from the cell
RAM's read hold into the read stage, which takes the whole cycle. Only a
register on the array output in front of the decoder would shorten it, and
that would add a cycle to ``GR_OBUF_RD_LAT``. We also tried dropping the
storage array's read hold behind the stage, as the two-port wrapper does. On
``1b89931`` with that change the unit had 1,077 fewer flops and +2.5 ps in
the estimate, with the row select of the two macro rows at the head of the
same path, so it was not kept. The same change on ``ece2e07`` gave +27.5 ps
before repair, +2.5 ps in the estimate and 11,089 flops, and was taken back
as well. On ``f43e588``, where the output slice differs from ``1b89931``
only by wrapper and FIFO options that it does not use, ``make synth`` gave
the figures above again in two runs.

Contract decisions
------------------

- ``head[v]`` is never stale. It can be invalid for a cycle or two after a
  packet starts when the second packet of the queue is still being fetched
  from the packet RAMs.
- Read and walked cells are returned one at a time, in step with the free
  list. Cells that never took a cell here are returned in larger records.
- The unit does not keep a slot phase flop. Cells and reads are accepted at
  either phase, and the assertions check the spacing instead.
- An uncorrectable word of an idle context is only counted, whether the
  flush walk or a packet's first cell finds it, because nothing is lost with
  it. The specification's rule that a pointer error fences its queue is
  applied to open contexts only.
- A context word lost at the flush walk is handled from the cell count copy
  (see Flush). The copy costs a 768-word RAM of 5 data bits at full size and
  is read only by the flush walk, so it adds nothing to the arrival path.
  Only the loss of both words of one context leaves the accounting short.
- The drop walker waits while the egress reads the link RAM in every other
  cycle, which happens when it streams multi-cell packets at full rate.
  Dropped cells are then freed once the egress pauses, and they stay in their
  VC's admission count meanwhile.

Verification
------------

The unit testbench (``dv/unit/obuf``) has its own model of reassembly, VC
queues, the scheduler's admission count and the ECN rule. It interleaves cells
from all inputs and VCs cell by cell, in order per (input, VC), admits a
packet only when the buffer has room for all its cells, and frees room on
``ob_free`` in the cycle it is seen. An egress model reads with random gaps at
either phase and switches between VCs. In every cycle it checks
``held_count`` against the model, and every beat on ``rd_beat`` (data,
sideband, mark, beat index and timing, and zero data on filler), ``head[]``,
a bound on how long a whole packet may wait to appear on ``head[]``, and the
exact ``depth``. Each phase
ends with every admitted cell returned once per VC, drops per cause, and mark
reports per class against the marked first cells read.

The model knows a VC's cell count at each last cell only within a window,
because poisoned packets leave the count at their splice. It expects a mark
where the low end is above the threshold and no mark where the high end is at
or below it.

The phases are:

- mixed sizes with 10 % of packets poisoned,
- back-to-back single-cell packets with an eager egress,
- interleaved largest packets from every input,
- half of the packets poisoned,
- a slow egress that keeps the buffer near full,
- single-cell packets with a very slow egress, which fills every cell, and the
  cell freed by each read is admitted again as soon as it is returned,
- ECN threshold 6 with the egress stopped: six single cells unmarked, six
  marked, and packets with ECT clear never marked,
- one VC at alpha 8 and at alpha 1/8 under the scheduler's admission rule
  (reserve and dynamic threshold, from the specification), with the egress
  stopped until admission stops, so the VC fills in the slot its last packet
  is admitted; once the admitted packets have arrived, the count must stay
  within the threshold bound and the free count must match it,
- two flipped bits in a queued cell (poison on that cell) and one in another
  (corrected data),
- one flipped bit in an idle link word, rewritten by the scrubber,
- flushes of inputs 2 and 0 with several of their packets part way in, while
  the other inputs keep sending,
- two flipped bits in a free FIFO entry: the cell leaves use, one later
  return is withheld, and traffic goes on,
- reinitialization with cells queued and packets part way in,
- two flipped bits in the link word of a queued packet's first cell: the VC is
  fenced once the egress has read that cell, the rest of that packet is
  filler, the three packets behind it are dropped, later packets for the VC
  are dropped, and the 13 cells out of use stay in that VC's admission count
  and in no other,
- the same with two flipped bits in the packet info word of the first packet
  behind the front, found when the front is refilled,
- two flipped bits in the context word of a packet part way in: the VC is
  fenced when its next cell arrives, the two queued packets and the packet
  itself are dropped, and eight cells leave use,
- two flipped bits in the first link of a poisoned packet: the walker frees one
  cell, and the other three leave use without a fence and stay in the count
  of the packet's VC,
- a flush of input 0 with a six-cell packet four cells in and two flipped
  bits in its first link: the walker frees one cell, three leave use and stay
  in the VC's admission count, the two cells that never arrived are
  returned, and no VC is fenced,
- a flush of input 0 with a six-cell packet two cells in and two flipped
  bits in its context word: the VC is fenced, the packet is dropped (FENCED),
  its two cells stay in the VC's admission count and the four that never
  arrived are returned (with ``+lost_context_traffic``, three-cell packets
  from other inputs then complete on the fenced VC and must be returned in
  full),
- two flipped bits in the packet cell count of a context word, found by the
  third cell of a six-cell packet, then a flush of its input: the VC is fenced
  at the arrival, the packet is dropped (FENCED) at the flush, three cells
  stay in the admission count and three are returned, and three-cell packets
  from other inputs on the fenced VC are returned in full,
- the same with a fourth cell arriving on the fenced VC and the rewritten
  context word lost again before the flush, which then works from the cell
  count copy on a VC that is already fenced,
- two flipped bits in the context word of a three-cell packet, found by its
  last cell: the VC is fenced, the packet is dropped (FENCED) and its three
  cells stay in the VC's admission count,
- two flipped bits in the context words of two idle contexts, one found by a
  flush and one by a packet's first cell, and in the cell count copy of a
  flushed open packet: nothing is fenced, the flush drops its packet (FLUSH)
  as usual, and exactly three lost words are seen,
- an egress that streams largest packets at full rate, holding the walker
  off while twelve poisoned packets pile up on the drop queue, and two flipped
  bits in the packet info word of the first linked one: the linked packets
  leave use when the front is refilled and stay in their VC's admission
  count, and nothing is fenced,
- two flipped bits in the next packet word of the last packet linked behind a
  VC queue's front, which is not followed: the packet is delivered and
  nothing is fenced,
- a reinitialization after each case that fences a VC or takes cells out of
  use, and a fresh run,
- a reset in mid-traffic, followed by a fresh run.

.. list-table::
   :header-rows: 1

   * - Test
     - Config
     - Seed
     - Result
   * - ``obuf_r8``
     - R8
     - 1
     - 10,996,853 passed, 0 failed
   * - ``obuf_r8``, ``obuf_full``, ``obuf_lost_context_r8``
     - R8, FULL, R8
     - 2 to 13
     - passed, 0 failed
   * - ``obuf_full``
     - FULL
     - 1
     - 18,119,989 passed, 0 failed
   * - ``obuf_layout``
     - LAYOUT
     - 1
     - 11,717,074 passed, 0 failed
   * - ``obuf_r8_vl`` (Verilator)
     - R8
     - 1
     - 11,181,710 passed, 0 failed
   * - ``obuf_lost_context_r8``
     - R8
     - 1
     - 10,969,334 passed, 0 failed

The seed 1 rows of the simulator are from ``make test`` on the present
design. The rows for seeds 2 to 13 and for Verilator were measured before the
filler data check and the timing changes, and have not been run again.

Mutants M020 to M024 are killed by ``obuf_r8``. The line of M020 is in
``gr_obuf_context.sv``.
