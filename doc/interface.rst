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
   * - ``clk``
     - in
     - 1
     - core clock, 480 MHz
   * - ``rst_n``
     - in
     - 1
     - asynchronous active-low reset, deassertion synchronized inside
   * - ``rx_tvalid``, ``rx_tready``
     - in, out
     - 1 per port
     - AXI4-Stream handshake of the input stream
   * - ``rx_tdata``
     - in
     - beat per port
     - byte ``k`` of a beat is ``tdata[8k+7:8k]``
   * - ``rx_tkeep``
     - in
     - beat bytes per port
     - valid bytes, contiguous from byte 0
   * - ``rx_tlast``
     - in
     - 1 per port
     - last beat of a packet
   * - ``rx_tuser``
     - in
     - 5 per port
     - ``{err, vc[3:0]}``
   * - ``rx_crd_valid``, ``rx_crd_vc``, ``rx_crd_count``
     - out
     - 1, 4, 5 per port
     - credit return upstream, ``count`` cells (1 to 16) for ``vc``
   * - ``tx_tvalid``, ``tx_tready``, ``tx_tdata``, ``tx_tkeep``, ``tx_tlast``, ``tx_tuser``
     - out, in, out, out, out, out
     - as rx
     - AXI4-Stream output stream with the same fields
   * - ``tx_crd_valid``, ``tx_crd_vc``, ``tx_crd_count``
     - in
     - 1, 4, 5 per port
     - credits from the downstream partner
   * - ``link_up``
     - in
     - 1 per port
     - link state from the MAC
   * - ``port_ready``
     - out
     - 1 per port
     - the port is initialized and enabled
   * - ``s_axil_*``
     - in/out
     - 16-bit address, 32-bit data
     - AXI4-Lite configuration slave (``awprot`` and ``arprot`` are ignored)
   * - ``irq``
     - out
     - 1
     - interrupt, a level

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
``rx_tready`` can drop for a cycle after a one-beat cell. ``tx_tvalid`` can
be low between beats of a packet, and ``tx_tready`` can drop at any beat.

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
cause that applies, in ``DROP_COUNT`` and ``IRQ_STATUS``. Nothing is dropped
for congestion. Every cell of a dropped packet is freed and its credit is
granted again.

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
     - ``tlast`` or the last beat's ``tkeep`` disagrees with the length
   * - 7
     - MISS
     - the route table entry used is invalid, or names a port that does not exist
   * - 8
     - PHASE
     - the packet would take a global hop at hop phase 2
   * - 9
     - DISABLED
     - the output port is disabled
   * - 10
     - LINK
     - ``link_up`` fell while the packet was arriving

A packet whose ``tlast`` comes before or after the beat its length gives
ends at its ``tlast``.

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

The output VC is ``class * 3 + hop phase``. In deterministic mode the group
table's primary port is used. In adaptive minimal mode (a non-ordered class
and a valid alternate different from the primary) the port with the lower
quantized output depth is used, ties to the primary. A class marked ordered
always routes deterministically. UGAL mode is not built yet and acts as
adaptive minimal.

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

- Input side. While ``link_up`` is high, the port is enabled and
  initialization has ended, the core grants credits on ``rx_crd_*``. Each VC
  is granted its reserve of 16 cells less the cells it holds. When
  ``link_up`` falls, every outstanding credit is void and a packet in progress
  is dropped (cause LINK). When it rises, the reserve is granted afresh.
- Output side. The core keeps a credit count per VC from ``tx_crd_*``. A
  packet starts only when its VC holds credits for all its cells, and they are
  all taken at its start. When ``link_up`` falls, the counts are cleared. A
  packet in progress is still sent to its end with ``tuser.err`` set on its
  last beat, and the MAC discards every beat of it. The first packet after
  ``link_up`` rises starts with a header beat.

``port_ready`` is high while the port is enabled and initialization has
ended. The MAC raises ``link_up`` only while ``port_ready`` is high on both
ends of the link.

Reset and initialization
------------------------

``rst_n`` resets the whole core. While it is low and until the reset
synchronizer releases the logic, no port accepts a transfer: ``rx_tready``,
``tx_tvalid``, ``rx_crd_valid`` and the AXI4-Lite ready and valid outputs are
low. After reset an initialization walk clears the RAM-held state within
1,024 cycles. ``STATUS.init_done`` reports its end. The AXI4-Lite slave
answers from the first cycle after reset. Accesses to the route tables are
held (the response is delayed) until initialization ends. ``rx_tready`` stays
low, and no credits are granted, until initialization has ended and the port
is enabled.

Registers
---------

The register map is also given as C macros in ``sw/gr_regs.h``. Addresses
are byte addresses. Unmapped addresses and writes to read-only registers
answer SLVERR and have no effect, and such reads return 0. Write strobes
select bytes of read-write registers. Table windows and ``SWAP`` write the
whole word when any strobe is set.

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
     - [0] write 1 to swap the route tables and class profiles
     - 0
   * - 0x0018
     - CLASS_STRICT
     - RW
     - [3:0] strict-priority classes
     - 0x1
   * - 0x0020
     - IRQ_STATUS
     - RW1C
     - bit ``c`` set when a packet is dropped for cause ``c``
     - 0
   * - 0x0024
     - IRQ_ENABLE
     - RW
     - ``irq`` is high while any enabled ``IRQ_STATUS`` bit is set
     - 0
   * - 0x0040 + 4c
     - DROP_COUNT[c], c = 0 to 10
     - RO
     - packets dropped for cause ``c``, all ports, 32-bit wrapping
     - 0
   * - 0x0080 + 4c
     - CLASS_PROFILE[c], c = 0 to 3
     - RW, shadowed
     - [1:0] route mode (0 deterministic, 1 adaptive minimal, 2 UGAL), [2] ordered
     - 0
   * - 0x00A0 + 4c
     - THRESHOLD[c], c = 0 to 3
     - RW
     - [2:0] input alpha code, [10:8] output alpha code, alpha = 2 ** (code - 3)
     - 0x303
   * - 0x0100 + 4p
     - PORT_CTRL[p]
     - RW
     - [0] enable, [2:1] type (0 endpoint, 1 local, 2 global)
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

``PORT_CTRL`` entries above the last port are unmapped.

Shadowed tables and the swap
----------------------------

The route tables and class profiles exist in two banks. Reads and writes of
the table windows and ``CLASS_PROFILE`` reach the shadow bank. The packets
use the active bank. Writing ``SWAP`` exchanges the banks at the next slot
boundary, at the same cycle for every port and profile. Every packet uses
exactly one bank for all its lookups, the one that was active when its header
entered the route pipeline. After a swap the core copies the new active bank
into the new shadow bank, so software edits a copy of the tables in force.
While the copy runs and until every packet that latched the old bank has been
routed, ``STATUS.swap_busy`` is set and accesses to the table windows are
held.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - Meeting
     - Outcome
   * - A read and a write are ready on the AXI4-Lite slave in the same cycle
     - The write is performed first and the read returns the written value.
   * - Two writes to one table entry before a swap
     - The later write wins. Only the value present at the swap is used.
   * - A table write or read while ``STATUS.swap_busy`` is set or before ``init_done``
     - The access is held until both clear, then performed. Nothing is lost.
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

Not built yet
-------------

Port disable with flush, statistics counters, ECC and error injection, ECN
marking, deficit round robin among classes, pacing and UGAL are described in
the architecture but not built. See the known-issues list. Two rules for
those parts are settled here so that the model and tests can follow them:

- Shared input-buffer credits. A VC starts each link-up with its reserve of
  16 credits only. Shared credits are granted to a VC only as its cells
  arrive, while its shared use stays below alpha times the free shared space.
  A sender returns shared credits it does not need over the link, so idle VCs
  hold no more than their reserve. Today the core grants the reserve only.
- Fenced output queue. A packet whose output VC queue is fenced after an
  uncorrectable pointer error is dropped, with a counter, when it would be
  linked into its VOQ. Unstarted packets already waiting in VOQs for that
  queue are flushed. Other outputs and VCs keep their credits flowing.
