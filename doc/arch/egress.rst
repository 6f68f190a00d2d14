Egress
======

The egress (``gr_egress``) drives one output port. It picks the next packet
from the heads of the twelve VC queues of its output buffer, reads the
packet's cells out of the buffer one per slot, rewrites the routing header in
beat 0 and streams the beats on ``tx`` as AXI4-Stream. It keeps one credit
counter per VC against the downstream partner and starts a packet only when
the partner has room for all of its cells.

The unit holds no RAM. Its state is the credit counters, two round-robin
pointers, the context of the packet being read, a small table of packets in
flight and a seven-beat output FIFO built from flops.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Use
   * - ``port_index``
     - in
     - selects this port's type from ``cfg.port_type``
   * - ``cfg``
     - in
     - ``port_type`` and ``class_strict`` are read, nothing else
   * - ``link_up``
     - in
     - credits are held at zero while low
   * - ``tx_valid``, ``tx_ready``, ``tx_beat``
     - out, in, out
     - the output stream, ``tuser = {err, vc}``
   * - ``tx_crd``
     - in
     - credit return from the partner, count 1 to 16
   * - ``head[v]``
     - in
     - first unstarted packet of VC queue ``v`` (cells, bytes)
   * - ``rd``
     - out
     - one cell read from a VC queue
   * - ``rd_beat``
     - in
     - the two beats of each read, ``GR_OBUF_RD_LAT`` cycles later

Operation
---------

Credits
   Each VC has a counter. A credit return adds its count and a packet start
   subtracts the packet's cell count, both in the same cycle if they meet.
   While ``link_up`` is low every counter is cleared and held at zero. The
   counters are ``gr_ibuf_count_w(CFG) + 1`` bits wide, one bit more than a
   partner of the same build can ever grant.

Eligibility and selection
   VC ``v`` is eligible when ``head[v].valid`` is set and its counter is at
   least ``head[v].cells``. The lowest-numbered class in ``cfg.class_strict``
   that has an eligible VC wins, and a round-robin arbiter picks among that
   class's eligible VCs. When no strict class has one, a second round-robin
   arbiter picks among the eligible VCs of the other classes. Each arbiter has
   its own pointer, which moves to one past its grant when the packet starts.
   Both arbiters look at all twelve VCs, so the shared one can later be
   replaced by a deficit round robin over classes without touching the rest.

Reads
   ``rd`` is issued only in the second cycle of a slot, so the decision is made
   in the first cycle and registered. Cells reach the output buffer with beat 0
   in the first cycle of a slot, and a packet that lands on an empty queue is
   shown on ``head`` two cycles later, again in a first cycle, so it is decided
   on at once. A packet starts when no packet is being read, a VC was picked,
   ``link_up`` is high, the output FIFO has room and an in-flight entry is
   free. The remaining cells of the packet are read in the
   following slots. Every read reserves two FIFO places until its beats come
   back, so ``rd_beat`` never finds the FIFO full.

Header rewrite
   Beat 0 of the first cell is rewritten as it arrives. VC takes ``sb.vc``,
   the non-minimal flag and intermediate group take ``sb.nonmin`` and
   ``sb.inter_group``, CE becomes ``ce | (sb.mark & ect)``, and hop phase is
   incremented (modulo 4) when this port's type is ``GR_PORT_GLOBAL``. The
   CRC-16 over bytes 0 to 13 is then recomputed into bytes 14 (high) and 15
   (low). Reserved bits pass through.

Framing
   Framing comes from the byte count latched from ``head`` at the start, not
   from the returning sideband. A packet of ``n`` bytes has
   ``ceil(n / beat_bytes)`` beats. The last one has ``tlast`` set and keeps
   the ``((n - 1) mod beat_bytes) + 1`` low byte lanes. The unused second beat
   of an odd packet's last cell is dropped before the FIFO. ``tuser.vc`` is
   ``sb.vc`` on every beat, and ``tuser.err`` can only be set on the
   ``tlast`` beat.

Pipeline
--------

Cycle numbers count from the cycle in which a head becomes eligible, for a
decision in the first cycle of a slot. A head that becomes eligible in the
second cycle of a slot waits one more cycle.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Step
   * - 0
     - eligibility from registered credits and ``head``, class pick, round
       robin, room check; ``rd``, read tag and credit update registered
   * - 1
     - ``rd`` at the output buffer, second cycle of a slot
   * - 4
     - beat 0 on ``rd_beat``; header rewrite and CRC, keep and last, pushed
       into the FIFO
   * - 5
     - beat 0 valid on ``tx``; beat 1 pushed
   * - 6
     - beat 1 valid on ``tx`` if beat 0 was taken

A read tag (first and last cell, last-beat lane and parity, in-flight entry)
travels through a ``GR_OBUF_RD_LAT`` delay line beside each read, so the
returning beats are classified without looking at the buffer's sideband.
Back-to-back packets keep one read per slot, so the port sends one beat per
cycle while packets have an even number of beats.

Abort on link loss or poison
----------------------------

A packet that has started is always read to its last cell, so the output
buffer frees every cell. It is streamed to its normal ``tlast``, and
``tuser.err`` is set on that beat when either of these holds:

* a cell of the packet arrived with ``sb.poison`` set;
* ``link_up`` was low in any cycle between the packet's start and the cycle
  its last beat entered the output FIFO.

The second rule uses four in-flight entries, one per packet between its start
and its last beat, each recording whether the link dropped in that window. The
entry covers the cycles between the last read and the first returning beat,
which a sticky flag on either side alone would miss. A link drop after the
last beat has entered the FIFO, but before ``tx`` accepts it, leaves ``err``
clear, because the beat is already offered and must stay stable. The MAC
discards that packet anyway, since it was in progress when the link fell. No
new packet starts while ``link_up`` is low, and afterwards only against fresh
credits.

Invariants and assertions
-------------------------

.. list-table::
   :header-rows: 1

   * - Assertion
     - Property
   * - ``a_tx_hold``
     - ``tvalid`` held and the beat stable until ``tready``
   * - ``a_rd_phase``, ``a_rd_one_per_slot``
     - ``rd`` only in the second cycle of a slot, so never two in one slot
   * - ``a_credit_cover``
     - a packet starts only with credits for all its cells, so no counter
       goes negative
   * - ``a_credit_no_wrap``
     - a credit return never overflows a counter
   * - ``a_crd_fields``
     - credit returns name a VC of this build and a count of 1 to 16
   * - ``a_head_size``
     - ``head`` cells agree with its byte count
   * - ``a_beat_expected``, ``a_beat_order``
     - ``rd_beat`` arrives exactly when and in the order the reads predict
   * - ``a_room``, ``a_push_room``
     - FIFO occupancy plus reserved places never exceeds its depth
   * - ``a_slot_open``
     - every kept beat belongs to an open in-flight entry
   * - ``a_ctrl_known``
     - control inputs and outputs are never unknown after reset

Verification
------------

The unit testbench (``dv/unit/egress``) models the output buffer (VC queues,
``head`` updates the cycle after a start, beats returned after
``GR_OBUF_RD_LAT``), a link partner that grants random credits up to 48
outstanding cells per VC, and a receiver with random ``tready``. Its own
model predicts each start from the specification (eligibility from its credit
count, strict classes, round robin) and checks every packet's beats, keep,
last, VC, err and rewritten header. The CRC in the testbench is written
separately from the RTL and is checked against the standard check value
(0x29B1 for "123456789"). It runs these phases on one seed:

* random traffic with class 0 strict and random stalls;
* a global port (hop phase increment) with all VCs shared;
* two strict classes with scarce credits;
* poisoned cells;
* twelve link drops of 1 to 30 cycles under traffic;
* 40 back-to-back packets with an even beat count and no stalls, which must
  leave no idle cycle on ``tx``;
* one packet on an idle port, which must be valid on ``tx`` within 6 cycles
  of becoming eligible;
* a reset in mid-traffic followed by new traffic.

.. list-table::
   :header-rows: 1

   * - Config
     - Simulator
     - Verilator
   * - LAYOUT (default)
     - 36,026 passed, 0 failed
     - 35,939 passed, 0 failed
   * - FULL
     - 35,393 passed, 0 failed
     - 35,048 passed, 0 failed
   * - R8 and R16
     - 35,393 passed, 0 failed
     - 35,048 passed, 0 failed
   * - FORMAL
     - 21,462 passed, 0 failed
     - 21,430 passed, 0 failed

Counts differ between simulators because random streams differ. The measured
throughput phase had no idle cycle, and the idle-port latency was 5 cycles.
A synthesis estimate of the FULL build at the slow corner met the 2,083 ps
clock (about 13,400 cells, 4,300 of them flops). The longest path runs from
``head`` through eligibility and the arbiters to the credit counters.

Not built yet
-------------

* Weighted deficit round robin in bytes among the non-strict classes. The
  shared arbiter is plain round robin over VCs for now.
* Pacing at 100, 50 or 25 Gb/s. ``pace_ok`` is tied high, and the token
  bucket will gate eligibility there.
* Credit-stall and packet counters for the statistics unit.
