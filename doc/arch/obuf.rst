Output buffer (gr_obuf)
=======================

``gr_obuf`` holds the cells of one output port. Cells from the crossbar are
written to free cells of a single-port cell RAM and chained per (input, VC)
in a reassembly context. When a packet's last cell arrives, its chain is
spliced whole onto the packet queue of its output VC, where the egress finds it
through ``head[v]`` and reads it cell by cell with ``rd``. A packet with a
poisoned cell goes to a drop queue instead, and a walker returns its cells to
the free list. Every cell that leaves the buffer, read or dropped, is reported
to the scheduler on ``ob_free``.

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
     - one record per returned cell (``count`` = 1), at most one per cycle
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
     - reassembly contexts cleared, cells may arrive
   * - ``port_index``
     - in
     - not used, because cells carry no destination

Structures
----------

.. list-table::
   :header-rows: 1

   * - Structure
     - Where
     - Contents
   * - cell RAM
     - ``gr_ram_sp``, ``obuf_cells`` words
     - both beats and the cell sideband (1,064 bits at full size)
   * - link RAM
     - ``gr_ram_1r1w``, ``obuf_cells`` words
     - next cell of the same packet
   * - context RAM
     - ``gr_ram_1r1w``, ``ports x VCS`` words
     - poison, cell count, head and tail of the chain being assembled
   * - free FIFO RAM
     - ``gr_ram_1r1w`` in ``gr_obuf_free``
     - returned cells, behind a bump pointer over cells never used
   * - packet info RAM
     - ``gr_ram_1r1w`` in ``gr_obuf_queues``
     - cells, bytes and VC of a queued packet, indexed by its first cell
   * - next packet RAM
     - ``gr_ram_1r1w`` in ``gr_obuf_queues``
     - first cell of the packet behind it in the same queue
   * - queue fronts
     - flops, 13 queues (12 VCs and the drop queue)
     - the first two packets of each queue, fetch pointer, tail, count

A packet is named by its first cell, so the packet RAMs need no allocator of
their own. The first two packets of every queue sit in flops, which lets
``head[v]`` move to the second packet in the cycle after the first ``rd`` of a
packet. Packets behind the front are linked in the next packet RAM, and a
round-robin arbiter refills one front per cycle from the packet RAMs. A splice
goes straight into the front when nothing is linked behind it and the front
has room.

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
     - beat 1 arrives, a free cell is taken, the context is written back (count
       cleared on the last cell), the cell is linked behind the old tail, and the
       whole cell is placed in ``pend_q``
   * - a+2
     - ``pend_q`` is written to the cell RAM (a+3 if a read holds the port), and a
       last cell's packet is spliced onto its queue. A packet spliced onto an
       empty queue is shown on ``head[v]`` from the splice register
   * - a+3
     - ``head[v]`` shows the packet from the front if it is first in its queue

A cell's context is written in a+1 and the next cell of any context is read no
earlier than a+2, so the context RAM needs no bypass.

A packet that lands on an empty queue (nothing in the front and nothing
linked) is shown in a+2, a cycle before it is in the front. An ``rd`` in a+2
starts it from the splice register, and the splice is then not written to the
front. The cell RAM read for that ``rd`` is in a+3. The last cell's write can
be held to a+3 only by a read in a+2, which would need an ``rd`` in a+1, so
the cell is always written before it is read.

Read pipeline
-------------

.. list-table::
   :header-rows: 1

   * - Cycle
     - Step
   * - t
     - ``rd`` for VC v, the cell address is taken from the started packet's read
       pointer or from the head packet, and the link RAM is read for the next cell
   * - t+1
     - cell RAM read, read pointer updated from the link RAM, cell returned to the
       free list and on ``ob_free``
   * - t+2
     - RAM output valid
   * - t+3
     - beat 0 on ``rd_beat``
   * - t+4
     - beat 1 on ``rd_beat`` (the RAM output holds, because the next read is in
       t+3 at the earliest and lands at the end of it)

``rd_beat`` carries the stored sideband with ``mark`` cleared.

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
     - beat-1 cycle of a cell that is not first
     - ``rd`` cycle, otherwise the drop walker
   * - context
     - beat-1 cycle, or the initialization walk
     - beat-0 cycle
   * - free FIFO
     - cycle after a return, unless the return is handed straight to allocation
     - refill of the allocation register
   * - packet info
     - splice behind the front
     - front refill
   * - next packet
     - splice behind a linked packet
     - front refill

Each RAM sees at most one write and one read per cycle. ``rd`` is never issued
on two consecutive cycles, because each one returns two beats, so every pair of
cycles has one cell RAM cycle free for the write and at most one cell waits in
``pend_q``.

Free list and allocation
------------------------

Allocation reads from a one-entry register, refilled in the cycle it is taken
from the bump pointer, then from the FIFO RAM. When the list is empty, a
returned cell is put straight into the register, because the scheduler can
admit a cell on the cycle it sees the return on ``ob_free``.

Poisoned packets
----------------

A packet with ``sb.poison`` on any beat of any cell is spliced onto the drop
queue, and ``drop_pulse`` is raised for one cycle for the statistics unit. The
walker takes packets from the drop queue and returns one cell per cycle,
following the link RAM in cycles where ``rd`` does not need it. The scheduler
sees each dropped cell on ``ob_free`` as it returns, so its admission count
never runs ahead of the cells that are really free.

Depth
-----

``depth`` is ``obuf_cells`` minus the free count, times 16, shifted right by
the address width, and saturated at 15. The occupancy includes cells in
reassembly, queued, and waiting to be walked. ``obuf_cells`` must be a power of
two, which elaboration checks.

Initialization
--------------

After reset a walk writes every context with a zero count, one per cycle. This
takes ``ports x VCS`` cycles (768 at full size), and ``init_done`` rises at its
end. Cells must not arrive before that. The other RAMs are read only at words
written since reset.

Invariants
----------

Every cell is counted in exactly one of five counters, and an assertion
checks in every cycle that

free + reassembly + queued + being dropped + being returned = ``obuf_cells``

where "being returned" is the one-cycle register between a read or walk step
and the free FIFO. The scheduler adds its own reserved-not-arrived term.

Other assertions cover the arrival order of beats, a free cell for every
arrival, the first flag against the context count, the packet cell count at the
last cell, ``rd`` spacing, a ``rd`` that starts a packet only when one is
shown, known link words on every pointer that is followed, the front depth and
refill of every queue, the free list count against the bump pointer and FIFO,
and known control outputs.

Contract decisions
------------------

- ``head[v]`` is never stale. It can be invalid for a cycle or two after a
  packet starts when the second packet of the queue is still being fetched
  from the packet RAMs.
- ``ob_free`` returns cells one at a time. This keeps the report in step with
  the free list.
- The unit does not keep a slot phase flop. Cells and reads are accepted at
  either phase, and the assertions check the spacing instead.

Verification
------------

The unit testbench (``dv/unit/obuf``) has its own model of reassembly and VC
queues. It interleaves cells from all inputs and VCs cell by cell, in order
per (input, VC), admits a packet only when the buffer has room for all its
cells, and frees room on ``ob_free`` in the cycle it is seen. An egress model
reads with random gaps at either phase and switches between VCs. The
testbench checks every beat on ``rd_beat`` (data, sideband, beat index and
timing), ``head[]`` against the model in every cycle, a bound on how long a
whole packet may wait to appear on ``head[]``, the exact ``depth`` value,
per-VC and total return counts, and the drop count. The egress model may
read in the cycle a packet is shown, and the run fails if no packet was started
in its splice cycle. A watchdog fails the run when work is pending and no cell
has moved for 20,000 cycles. The phases are:

- mixed sizes with 10 % of packets poisoned,
- back-to-back single-cell packets with an eager egress,
- interleaved largest packets from every input,
- half of the packets poisoned,
- a slow egress that keeps the buffer near full,
- single-cell packets with a very slow egress, which fills every cell,
- a reset in mid-traffic, followed by a fresh run.

.. list-table::
   :header-rows: 1

   * - Config
     - Seed
     - Simulator
     - Verilator
   * - R8
     - 1
     - 3,870,445 passed, 0 failed
     - 3,785,650 passed, 0 failed
   * - R8
     - 2, 3
     - 3,795,617 and 3,786,325 passed, 0 failed
     - not run
   * - FULL
     - 1
     - 5,062,375 passed, 0 failed
     - 5,294,894 passed, 0 failed
   * - FULL
     - 2, 3
     - 5,154,579 and 5,070,564 passed, 0 failed
     - not run

LAYOUT, R16 and FORMAL pass in the simulator with seed 1. The two simulators
draw different random streams from the same seed, so their counts differ.

Not built yet
-------------

- ECN marking. The splice stage is where CE will be set, from a per-VC
  occupancy counter and the per-class threshold, once the threshold reaches
  this unit.
- VC reserve and dynamic-threshold sharing, which live in the scheduler's
  admission.
- Port disable flush of the contexts from a disabled input, obuf fences, and
  SECDED on the RAMs.
- ``drop_pulse`` is an internal signal until the statistics unit takes it.
