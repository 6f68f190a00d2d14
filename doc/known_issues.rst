Known issues
============

This is the one list of failing tests, missed targets, weaknesses and
features not built yet. Each line gives the reason. Tests named here run in
``make test`` with the status ``known-issue`` in ``dv/tests.list``, so they
are reported on every run but do not fail it.

Failing tests
-------------

None at present.

Targets not yet met
-------------------

- Timing of the whole scheduler at radix 64 is missed after three rounds of
  RTL changes. The best figures are -289 ps worst slack before repair and
  -99 ps in synthesis's layout estimate, on 15,355 endpoints (commit
  ``f7207a8``), from -4,260 ps and -2,540 ps at the start. The second round
  gave -408 ps and -125 ps, and the third -629 ps and -67 ps before its last
  change. The row unit meets 480 MHz on its own and the output unit meets
  the estimate (-41 ps before repair). The remaining paths run from the
  admission counts through the room check of every output into its grant
  arbiters over 64 inputs, and from the engine rank into the same grant
  registers. See the Synthesis section of ``doc/results.rst``.
- The port slices fail static timing before repair (input slice -259 ps and
  output slice -45 ps on commit ``f7207a8``, at the slow corner) and pass synthesis's layout estimate (+22 ps and +15 ps). In the
  input slice the worst paths are the announce round robin's port pointer
  into its first stage, and the link record into the head RAM's write data
  and bypass. In the output slice they run from the egress read into the
  output buffer's withheld-cell accounting. At the layout build's size
  (``make pnr``) the output slice meets both corners after layout, and the
  input slice meets setup after global routing but does not route clean
  (below). The full-size slices have not been laid out.
- The input slice of the layout build does not route clean after two
  attempts (``make pnr``). The best run left 1,032 routing violations
  (2 um macro halo, 40 % utilization), and a wider halo and lower
  utilization left 1,194. They sit beside the pin edges of the
  register-file macros, whose M4 power stripes end 48 nm inside the macro
  edge. The final report cannot extract the wires, so the slice has no
  sign-off timing. Setup met after global routing (+441 ps).
- Paths between units are not timed. Each unit is synthesized alone with a
  fifth of the period on its ports, because a flat or hierarchical run of the
  whole core does not fit the machine's memory.

Features not built yet
----------------------

- Coverage and formal proofs are not wired.

Weaknesses found
----------------

- The layout build is laid out unit by unit (``make pnr``), because it is
  about 2.0 million cells. The scheduler's glue between its rows and
  outputs and the top level of the core (reset synchronizer, broadcast
  registers, wiring) are not laid out, and no path between two units is
  timed after layout.
- ``make pnr`` has run from an empty build folder on one unit (``ecc``)
  only. The other units were laid out by hand with its commands, and its
  netlist runs were made by hand on a whole-build netlist synthesized with
  the unit constraints (``doc/results.rst``).
- The units' ports are timed against a virtual clock with 80 ps of source
  latency, which stands for the neighbours' clock trees. The final reports
  of the units give launch latencies of 97 to 256 ps at the slow corner
  for their worst skew pairs, so the real hold and setup margins at the
  unit borders are known only once the core is laid out whole.

- With a random two-state start, flops whose asynchronous reset net starts
  low see no reset edge and keep random values until the first clock edge.
  Silicon clears them at once because the reset is level-sensitive. The
  testbench checks the quiet ports from the first clock edge in reset.
- A fenced input VOQ whose per-VOQ cell count word is also lost keeps its
  cells in its VC's held count until the port is reinitialized.
- The reserve of an input VC that lost cells to a fence is topped up again
  only from cells no sender has been promised. While another sender keeps
  unused shared credits above the shrunk pool it waits, and once more cells
  are out of use than the pool holds it waits until the port is
  reinitialized. The VC still earns a credit for each departure.
- If a reassembly context word and its cell count copy are lost at once, the
  output VC keeps the packet's whole reservation and its stored cells until
  the port is reinitialized.
- The output buffer's drop walker waits while the egress streams multi-cell
  packets at full rate.
- The full build holds about 3.48 M flops (2.07 M of them in the port
  slices and 1.14 M in the scheduler), against the architecture's estimate
  of 1.3 M.
- The macro-mapped build (``GR_ASAP7_MACROS``) runs only in its own memory
  test (``mem_macros``). The unit and top-level testbenches flip bits in the
  behavioral arrays by hierarchical path, so they compile without macros.
- Verilator lints the full-size scheduler only outside CI
  (``make lint-sched-full``). CI lints it at radix 16 inside the whole core.
- Verilator cannot build the full-size top-level testbench in 24 GB of
  memory. Full-size top-level runs use the simulator only.
- The radix-64 target runs (``make targets``) take up to 40 minutes each on
  this machine, and 4 to 6 GB each, so they run outside CI.
- The protocol message model reaches an announce depth of two packets per
  VOQ, not three, at the size at which it completes in five minutes. The
  scheduler pipeline model takes about five minutes on a loaded machine and
  has no classes, so it does not check the class terms of the scheduling
  bound.
- Two register races cannot be lined up in one cycle from the ports and are
  not tested at the top level: a drop meeting a write of 1 to the same
  ``IRQ_STATUS`` bit, and an error meeting a write to ``ECC_COUNT``. The
  register file and error counter unit tests cover them.
- A statistics count past 2^32 is tested in the statistics unit test only.
- ``make ci`` takes 17 to 21 minutes on two cores, above the aim of ten.
  The Verilator builds of the unit and top-level testbenches and the slow
  full-size runs moved out of CI to ``make test-long``, because the
  top-level and output buffer builds alone take 10 to 45 minutes and 7 GB.
  The top-level Verilator build has not finished on the present design.
- The SECDED proof finishes at 11 data bits. At 26 bits its base case
  passes and the induction had not finished after 45 minutes
  (``doc/arch/ecc.rst``).
- Synthesis lint warns of ten reads that index an array whose size is not a
  power of two with a wider index: the scheduler crosspoint's per-VC arrays
  (12 entries, 4-bit VC), the egress credit cover and idle flags, and the
  flop model of the 1R1W RAM at depths 12, 20 and 768. The indices stay
  below the array size by construction, but the reads are not guarded as
  the FIFO, egress head and input buffer reads now are.
- Mutant M011 (input free list) stays waived: the shared credit rule stops
  granting while free shared cells remain, so the cleared list head is never
  the last cell and the mutant cannot be reached.
- The input side of the idle-switch latency takes 9 cycles against the
  architecture's budget of 8 (``doc/arch/latency.rst``). The total is within
  the limit.
