Register file
=============

The register file (``gr_csr``) is the AXI4-Lite slave of the core. It holds
the configuration registers that drive ``cfg``, the two banks of class
profiles, the drop counters and the interrupt, and it forwards route table
accesses to the route units. Table writes go to the shadow bank of every
route unit, and table reads come from port 0's shadow bank. A swap command
flips the route tables and the class profiles together at one slot boundary.

The drop counters sit in their own module (``gr_csr_drop``). No RAM is used.
Every register is a flop, and ``cfg`` is driven straight from the register
flops.

Register map
------------

Addresses are byte offsets. The low two address bits are ignored. Unused bits
read as 0 and ignore writes. ``sw/gr_regs.h`` carries the same map.

.. list-table::
   :header-rows: 1

   * - Offset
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
     - from the build
   * - 0x0008
     - STATUS
     - RO
     - [0] init_done, [1] active bank, [2] swap busy
     - 0, with bit 0 following ``init_done``
   * - 0x000C
     - CTRL
     - RW
     - [1:0] iterations (0 acts as 1)
     - 1
   * - 0x0010
     - IDENTITY
     - RW
     - [7:0] own group, [13:8] own switch
     - 0
   * - 0x0014
     - SWAP
     - WO
     - [0] write 1 to swap banks at the next slot boundary, reads 0
     - 0
   * - 0x0018
     - CLASS_STRICT
     - RW
     - [classes-1:0] strict-priority classes
     - 0x1
   * - 0x0020
     - IRQ_STATUS
     - RW1C
     - [10:0] a packet was dropped for cause c (``gr_drop_e``)
     - 0
   * - 0x0024
     - IRQ_ENABLE
     - RW
     - [10:0] ``irq = |(IRQ_STATUS & IRQ_ENABLE)``, a level
     - 0
   * - 0x0040 + 4c
     - DROP_COUNT[c], c = 0 to 10
     - RO
     - packets dropped for cause c, all ports, 32-bit wrapping
     - 0
   * - 0x0080 + 4c
     - CLASS_PROFILE[c]
     - RW, shadowed
     - [1:0] route mode (``gr_route_mode_e``), [2] ordered; reads return the
       shadow bank
     - 0
   * - 0x00A0 + 4c
     - THRESHOLD[c]
     - RW
     - [2:0] ibuf alpha code, [10:8] obuf alpha code, alpha = 2^(code - 3)
     - 0x0303
   * - 0x0100 + 4p
     - PORT_CTRL[p]
     - RW
     - [0] enable, [2:1] port type (``gr_port_type_e``)
     - 0
   * - 0x1000 + 4i
     - GROUP_TABLE[i], i = 0 to 255
     - RW, shadowed
     - [31] valid, [15:8] alternate port, [7:0] primary port
     - 0 after the route units' initialization
   * - 0x1400 + 4i
     - SWITCH_TABLE[i], i = 0 to 63
     - RW, shadowed
     - [31] valid, [7:0] port
     - as above
   * - 0x1500 + 4i
     - ENDPOINT_TABLE[i], i = 0 to 63
     - RW, shadowed
     - [31] valid, [7:0] port
     - as above

CLASS_PROFILE, THRESHOLD and PORT_CTRL exist only for classes and ports of the
build. Entries beyond them, and every offset not listed, are unmapped. CTRL
reads back the value written, so a written 0 reads as 0 while ``cfg`` carries
one iteration.

Responses
---------

* Unmapped offsets answer SLVERR (2'b10). Reads return 0 and writes have no
  effect.
* Writes to ID, BUILD, STATUS and DROP_COUNT answer SLVERR with no effect.
* Reads of SWAP return 0 with OKAY.
* RW registers are written byte by byte under ``wstrb``. IRQ_STATUS clears
  the bits that are 1 in the strobed bytes.
* Table windows and SWAP take the whole word when any strobe bit is set. A
  write with no strobe bit set has no effect and answers OKAY.

Transactions
------------

Each channel takes one transaction at a time. AW and W are captured
independently (``aw_ready`` and ``w_ready`` stay high until their half is
held). The write is performed in the cycle after both halves are held, and
``bvalid`` rises in the next cycle. A read is performed in the cycle after AR
is captured, and ``rvalid`` rises in the next cycle. All three ready signals
are high from the first cycle after reset and low during reset.

A read waits one cycle behind a write performed in the same cycle. When AW,
W and AR arrive together for one register, the write is performed first and
the read returns the written value.

Table accesses
--------------

A table write goes out as a one-cycle ``rt_wr`` pulse in the cycle in which
``bvalid`` rises. A table read sends ``rt_rd`` and waits for
``rt_rd_rsp`` (at most 8 cycles) before ``rvalid``. Both wait, with the AXI
response held, while initialization is running (``init_done`` low) or while a
swap is busy. The swap is busy from the SWAP write until the later of these:

* two cycles after the ``rt_swap`` pulse, because a route unit may raise
  ``rt_swap_busy`` one registered stage after the pulse;
* ``rt_swap_busy`` falling.

STATUS bit 2 shows the same busy condition. Register reads and writes outside
the tables are never held by it.

Swap
----

A SWAP write of 1 is held while a swap is busy, so each write gives exactly
one swap, and while a table read is outstanding, so the read sees one bank.
Once performed, ``rt_swap`` pulses for one cycle at the first cycle of the
next slot. If the write is performed in the second cycle of a slot, the pulse
is in the very next cycle. The slot phase flop resets to 0, as in every unit.

The class profiles are held in two banks (``shadow[1:0]``) with the active
bank index. Both flip at the end of the pulse cycle, when the route units
flip theirs. At the same edge, the new shadow bank is loaded with a copy of
the new active bank, so software starts its next update from the current
profiles. CLASS_PROFILE writes go to the shadow bank and are held while a
swap is busy, for the same reason as table writes.

Drop counters and interrupt
---------------------------

Each port sends at most one drop record per slot. The counters add up to
``CFG.ports`` records per cycle in a pipeline:

.. list-table::
   :header-rows: 1

   * - Cycle
     - Step
   * - e
     - drop records at the input
   * - e + 1
     - records registered
   * - e + 2
     - per cause, counts of each group of eight ports registered
   * - e + 3
     - per cause, sum of the group counts registered; DROP_COUNT and
       IRQ_STATUS updated at the end of this cycle

No stage holds more than an eight-input popcount, an eight-input adder tree
of 4-bit values or one 32-bit add. A record that sets an IRQ_STATUS bit in
the same cycle as a write that clears it leaves the bit set, so no event is
lost.

Invariants and assertions
-------------------------

.. list-table::
   :header-rows: 1

   * - Assertion
     - Property
   * - ``a_b_hold``, ``a_r_hold``
     - B and R responses stay valid and stable until accepted
   * - ``a_swap_slot``, ``a_swap_pulse``
     - ``rt_swap`` is one cycle long, in the first cycle of a slot
   * - ``a_table_write_quiet``, ``a_table_read_quiet``
     - ``rt_wr`` and ``rt_rd`` are issued only after a cycle with
       ``init_done`` high and ``rt_swap_busy`` low, and never with ``rt_swap``
   * - ``a_table_read_answered``, ``a_table_read_expected``
     - every ``rt_rd`` is answered within 8 cycles, and only then
   * - ``a_cause_range``, ``a_valid_known``
     - drop records carry a known valid and a cause below 11
   * - ``a_ctrl_known``
     - control inputs are never unknown after reset

Verification
------------

The unit testbench (``dv/unit/csr``) has an AXI4-Lite host with random gaps
between AW and W and random ``bready`` and ``rready``, a model route unit that
keeps both banks of the three tables, answers reads after 1 to 7 cycles and
stays busy for 0 to 12 cycles after each swap (or as long as the test holds
it), and drop sources on every port. Expected values come from a register
model written from the map above. It checks:

* an ID read requested in the first cycle after reset, twice (at start and
  after a reset in mid-traffic);
* the reset value of every mapped register and the SLVERR of unmapped ones;
* six rounds of random writes (full and random strobes) to every register and
  readback, with ``cfg`` compared after each round;
* AW, W and AR in the same cycle returning the written value;
* a table write held until ``init_done`` rises;
* 60 random table writes and readbacks through the model route unit;
* ten swaps with the pulse cycle, STATUS, the profile banks and the tables
  checked after each;
* table writes, table reads and profile writes held while ``rt_swap_busy`` is
  high, and STATUS bit 2;
* drop counts against the model under light and full load, IRQ_STATUS,
  IRQ_ENABLE and ``irq``, and 24 clears timed so that new drops meet them.

.. list-table::
   :header-rows: 1

   * - Config
     - Simulator
     - Verilator
   * - R8 (default)
     - 1,325 passed, 0 failed
     - 1,325 passed, 0 failed
   * - FULL
     - 2,109 passed, 0 failed
     - 2,110 passed, 0 failed
   * - LAYOUT
     - 1,325 passed, 0 failed
     - 1,325 passed, 0 failed
   * - R16
     - 1,435 passed, 0 failed
     - 1,439 passed, 0 failed
   * - FORMAL
     - 1,176 passed, 0 failed
     - 1,170 passed, 0 failed

The FULL run matters for the drop counters, because only there do records
from more than one group of eight ports get added. A synthesis estimate of
the FULL build at the slow corner met the 2,083 ps clock (about 7,000 cells,
1,500 of them flops). The longest path is the 32-bit counter add.

Not built yet
-------------

* Pacing, DRR weights, ECN thresholds and the registers of the ECC and
  statistics units. The map above is complete for what is built today.
