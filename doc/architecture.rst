Grimsby-RTR architecture note
=============================

Grimsby-RTR is a combined input-output queued cell switch. Packets arrive on
the input ports as AXI4-Stream beats, are cut into cells of two beats and
wait in a per-port input buffer, in one virtual output queue (VOQ) per output
and output VC. A central scheduler matches inputs to outputs once per slot of
two cycles. A multiplexer-tree crossbar carries one cell per matched pair, and
a per-port output buffer reassembles whole packets for the egress, which
sends them downstream against the partner's credits. One clock runs
everything.

We follow the reference thesis on high-radix crossbars (section Abstract)
where it applies: combined input-output queueing with a
modest speedup, buffer memory that grows linearly with the radix, a datapath
of multiplexer trees, pipeline stages where the crossbar's wires demand them,
and iSLIP arbiters that exchange requests, grants and accepts through a bit
matrix.

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Instances
     - Holds
   * - ``gr_ingress``
     - per port
     - rx stream, header parse and CRC check, drop decisions, segmentation,
       credit return upstream
   * - ``gr_route``
     - per port
     - two banks of route tables, deterministic and adaptive minimal choice,
       output VC by hop phase
   * - ``gr_ibuf``
     - per port
     - cell RAM, free list, VOQ linked lists, announce to the scheduler,
       per-VC credit policy
   * - ``gr_sched``
     - one
     - VOQ request state, request matrix, grant and accept arbiters, output
       admission counters
   * - ``gr_xbar``
     - one
     - multiplexer trees with three register stages
   * - ``gr_obuf``
     - per port
     - cell RAM, free list, reassembly per input and VC, VC packet queues,
       depth broadcast
   * - ``gr_egress``
     - per port
     - VC choice, downstream credits, header rewrite and CRC, tx stream
   * - ``gr_csr``
     - one
     - AXI4-Lite slave, registers, shadow banks and the swap, drop counters,
       interrupt

``gr_core`` instantiates one input slice (ingress, route, ibuf) and one
output slice (obuf, egress) per port around the scheduler, crossbar and
register file. The slices take their port number as an input rather than a
parameter, so every slice is the same module at every port.

Sizes and configuration
-----------------------

Every size comes from one struct, ``gr_cfg_t`` in ``gr_pkg``. Derived widths
are functions of the struct. The named configurations are the full build
(64 ports, 512-bit beats), the layout build (8 ports, 128-bit beats, 256-cell
buffers) and smaller sizes for tests and proofs. The types that cross unit
boundaries are declared once by the ``GR_TYPEDEF_ALL`` macro in the scope that
knows the configuration and passed down as type parameters.

Cell flow and timing
--------------------

The contract between units, with its fixed latencies, is in
:doc:`arch/unit_interfaces`. In outline, for a lone 64-byte packet:

#. The ingress accepts beat 0, checks the header and asks the route unit for
   an output. The cell is written into the input buffer.
#. When the last cell is in and the route is known, the ingress commits the
   packet. The ibuf links it into its VOQ and announces it to the scheduler
   with its cell count.
#. The scheduler grants and accepts, then issues the match at a slot start.
   The ibuf dequeues the VOQ's head cell and presents it to the crossbar five
   cycles later.
#. The crossbar delivers it three cycles later. The obuf links it into the
   reassembly context of its input and VC, and queues the packet on its VC
   when the last cell arrives.
#. The egress picks an eligible VC, reads the cells, rewrites the header and
   sends the beats.

Flops
-----

The first estimate put the core at 1.3 M flops. The full build holds about
3.12 M, with the statistics banks and the route tables on macros. The large
groups are below, per copy. The whole-unit counts are from ``make synth``
(see Synthesis in :doc:`results`). The slice rows are our count of the flops
under each instance in the netlists of
``make synth ONLY='^(in_slice|out_slice)'`` on commit ``f43e588``, and the
other rows are from the earlier count on ``66d5fda``.

.. list-table::
   :header-rows: 1

   * - Group
     - Copies
     - Flops per copy
     - Why flops
   * - scheduler request state (64 x 64 x 12 VOQ counts of 16 bits)
     - 1
     - 0.79 M
     - every crosspoint reads and updates its counts in every cycle, 4,096
       crosspoints at once, where a RAM gives one word per port and cycle
   * - rest of the crosspoints (request registers, VC pointers, registered
       accepts, folds, claim positions)
     - 1
     - 0.39 M
     - the same (scheduler note, Request state, on ``eff05ca``)
   * - input slice, announce unit
     - 64
     - 4,247
     - 3,840 of them are the pending, announced, fence and filler fields of
       all 768 VOQs, which the announce round robin and the scan read in
       every cycle
   * - input slice, route unit
     - 64
     - 331
     - the lookup pipeline and the table copy. The tables share RAMs that map
       to register file macros (4,502 flops when the switch and endpoint
       tables were apart and in flops)
   * - input slice, array stage of the cell RAM
     - 64
     - 1,042
     - the macros drive their output only in the cycle after a read, and the
       dequeue decodes the word a cycle later, so the wrapper registers it
       ahead of the decoder
   * - input slice, free list, enqueue, dequeue, accounting, ingress and the
       rest
     - 64
     - 11,171
     - pipeline registers, counters and per-VC state of the stages, not
       broken down further here
   * - output slice, egress output FIFO
     - 64
     - 4,083
     - seven beats, under the macro limit, read and written in the same cycle
   * - output slice, queue fronts
     - 64
     - 1,334
     - the first two packets of each of the 13 queues, so a queue head can
       move in the cycle after the first read of a packet
   * - output slice, read hold and read stage of the cell RAM
     - 64
     - 2,120
     - the storage holds the word read, and the stage after the decoder feeds
       both beats, so the SECDED decode has a cycle of its own
   * - output slice, the rest
     - 64
     - 4,629
     - pipeline registers, counters and per-VC state, not broken down further
   * - crossbar stages
     - 1
     - 107,264
     - the three register stages of the 64 buses, which the crossbar's wires
       need
   * - register file, error counters, statistics
     - 1
     - 16,110
     - registers that drive configuration, and small control state

The slices come to 1.85 M (16,791 and 12,166 flops per input and output
slice) and the scheduler to 1.14 M. The scheduler's request state alone is
over half the estimate.

Wires between units
-------------------

Each unit is synthesized alone, with a fifth of the period charged at its
ports for the other side. That budget assumes a register at each end of an
inter-unit wire. We read the RTL at both ends of the main wires, and this is
what holds.

.. list-table::
   :header-rows: 1

   * - Wire
     - Sending end
     - Receiving end
   * - cell beats, input slice to crossbar
     - dequeue output register
     - crossbar input register
   * - crossbar select, scheduler to crossbar
     - select delay register
     - crossbar select registers
   * - cell beats, crossbar to output slice
     - crossbar output register
     - none. The output buffer forms the context index, take and VC select
       from the beat in its arrival cycle.
   * - grants, output column to input row (inside ``gr_sched``)
     - grant flops ANDed with the class flops and masked by the engine's
       output match flop
     - none. The accept arbiters take them in the accept cycle.
   * - accepts, input row to output column (inside ``gr_sched``)
     - the row's accept register
     - none. In the grant cycle that follows, the column applies them to its
       match state, pointers, class turn and deficits, and they select
       between results its arbiters and class pick formed without them.
   * - depth broadcast, output buffer to route
     - depth register, then a register stage in ``gr_core``
     - none. The route unit selects the depth of its candidate ports into the
       UGAL compare.
   * - announce, input buffer to scheduler
     - announce register
     - none. Each crosspoint decodes it into its counts.
   * - dequeue, scheduler to input buffer
     - row issue register
     - the head RAM read port and the first dequeue register
   * - statistics updates, slices to ``gr_stats``
     - accumulator output register
     - arrival register, behind a value mask and an eight-input OR of the
       addresses

The grant and accept wires are inside the scheduler, whose whole-unit run
times them together. The crossbar output, the depth broadcast and the
announce are timed only against the port budget. The fence and free-count
broadcasts, the flush command and busy, and the register requests were not
read for this note. The wires without a register at an end are listed in
:doc:`known_issues`.

Unit notes
----------

.. toctree::
   :maxdepth: 1

   arch/unit_interfaces
   arch/latency
   arch/ingress
   arch/route
   arch/ibuf
   arch/sched
   arch/xbar
   arch/obuf
   arch/egress
   arch/csr
   arch/formal
   arch/stats
   arch/ecc
