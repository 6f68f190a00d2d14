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
