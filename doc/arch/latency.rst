Idle-switch latency
===================

On an idle switch a 64-byte packet must reach its output in at most 32
cycles, counted from the cycle in which ``rx`` accepts beat 0 to the first
cycle with ``tx_tvalid`` high. The path crosses every unit once. The
ingress accepts beat 0 only in a fixed cycle of the slot and the later units
align to the slot as well, so the count is the same for every such packet of
a build.

Timeline
--------

Cycle 0 is the cycle in which beat 0 is accepted. The column for R8 also holds
for FULL, where the beat and the cell are the same size. At LAYOUT the beat is
128 bits, so the packet is four beats in two cells, and the two cells cross the
crossbar in consecutive slots.

.. list-table::
   :header-rows: 1

   * - Event
     - R8, FULL
     - LAYOUT
   * - beat 0 accepted by the ingress
     - 0
     - 0
   * - route request
     - 1
     - 1
   * - first cell presented to the ibuf
     - 2
     - 2
   * - route response
     - 5
     - 5
   * - packet record (``ib_pkt``)
     - 6
     - 6
   * - record taken, VOQ tail read (K0)
     - 7
     - 7
   * - packet linked, ``ann`` loaded (K1)
     - 8
     - 8
   * - ``ann`` at the scheduler, first cycle of a slot
     - 9
     - 9
   * - request registers loaded
     - 10
     - 10
   * - grant
     - 11
     - 11
   * - accept, match issued
     - 12
     - 12
   * - ``deq`` at the ibuf
     - 13
     - 13
   * - beat 0 at the crossbar input
     - 18
     - 18
   * - beat 0 at the crossbar output
     - 21
     - 21
   * - beat 0 of the last cell at the crossbar output
     - 21
     - 23
   * - packet spliced, shown on ``head``, egress decides
     - 23
     - 25
   * - ``rd`` at the obuf
     - 24
     - 26
   * - beat 0 on ``rd_beat``, header rewritten, pushed into the output FIFO
     - 27
     - 29
   * - ``tx_tvalid`` high
     - 28
     - 30

The count does not depend on ``cfg.iterations``. A lone request is taken by the
oldest engine, so it issues in its first slot at 1, 2 or 3 iterations.

Budget
------

.. list-table::
   :header-rows: 1

   * - Stage
     - Budget
     - R8, FULL
     - LAYOUT
   * - beat 0 to announcement at the scheduler (parse, route, link, announce)
     - 8
     - 9
     - 9
   * - announcement to ``deq``
     - 4
     - 4
     - 4
   * - ``deq`` to beat 0 at the crossbar input (``GR_DEQ_LAT``)
     - 5
     - 5
     - 5
   * - crossbar (``GR_XBAR_LAT``)
     - 3
     - 3
     - 3
   * - crossbar output to packet eligible at the egress
     - 4
     - 2
     - 4
   * - eligible to first ``tx`` beat
     - 6
     - 5
     - 5
   * - total
     - 30
     - 28
     - 30
   * - margin to the limit of 32
     - 2
     - 4
     - 2

The input side is one cycle over its budget and the output side two under it.
The ingress takes six cycles from beat 0 to the record, four of them in the
route lookup. The record is pushed into the ibuf's record queue in the second
cycle of a slot and taken in the next first cycle. Because K0 is held to the
first cycle of a slot, a record that came one cycle sooner would still be
taken in cycle 7. Only a cut of two cycles ahead of K0 shortens the path.

The free list of the ibuf and the cell RAM of the obuf have a register after
their SECDED decoders, and the ibuf's cell RAM has one ahead of its decoder.
None of them adds a cycle. The free list keeps two addresses ready in
registers, so a cell is still written in the phase 0 after it arrives. The
obuf drives ``rd_beat`` from the cell RAM's read stage, which takes the
place of its read data register, so ``GR_OBUF_RD_LAT`` stays 3. The ibuf's
dequeue decodes the cell word in D3 from the register that replaced the
storage's read hold, as it took the word from that hold before, so
``GR_DEQ_LAT`` stays 5. ``make test`` measured 28 cycles at FULL
(``top_latency_full``) on ``6cd4e8f``, with the first two registers, and on
``f43e588``, with all three, and 30 cycles at LAYOUT
(``top_latency_layout_i3``) on ``f43e588``. ``make test-long`` measured 28
cycles at FULL with three iterations (``top_latency_full_i3``) on
``f43e588``. These are the figures of the table.

Short paths on an idle switch
-----------------------------

Three steps of the path skip a register stage that only a loaded switch needs.

- The ibuf announces a packet straight from its link register when the VOQ has
  nothing pending and room under the announce depth. The packet does not wait
  for the announce pick and the pointer RAM read, and ``ann`` lands in the
  first cycle of a slot, which the scheduler grants on one cycle sooner than
  the second. Against the announce pipeline this saves four cycles. The new logic selects the VOQ's
  ``pending`` and ``announced`` state at the link's VOQ, as ``link_empty``
  already does in the same cycle, and loads registers.
- The obuf shows a packet that lands on an empty queue from its splice
  register, a cycle before the packet reaches the queue front.
- The egress decides in the first cycle of a slot and reads in the second, so
  the packet shown from the splice register is decided on at once.

The last two save one cycle together. Neither does alone, because the egress
decides once per slot. The head select adds one 2:1 multiplexer, driven from
registers, in front of the egress eligibility logic. A synthesis estimate of
the output slice at LAYOUT, slow corner, met the 2,083 ps clock. The path from
the queue front through eligibility to the credit counters is the egress's
longest, and the head select did not lengthen it.

Verification
------------

The top-level test ``latency`` sends four packets between different port
pairs with 200 idle cycles before each and checks the worst count against
the limit. It runs in the regression at FULL. At R8 and LAYOUT it is run by
hand with ``+test=latency``, at ``+iterations=1`` and ``+iterations=3``.
