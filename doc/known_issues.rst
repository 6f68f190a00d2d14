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

- Timing of the whole scheduler at radix 64 is missed after four rounds of
  RTL changes. The best figures are -241 ps worst slack before repair and
  -35 ps in synthesis's layout estimate, on 22,912 endpoints (commit
  ``7c8a6b4``), from -289 ps and -99 ps on ``f7207a8`` and -4,260 ps and
  -2,540 ps at the start. The row unit meets 480 MHz on its own and the
  output unit meets the estimate (+22 ps, -124 ps before repair). The room
  arithmetic, the rank select and the sum of the shared parts are gone from
  the failing paths. What is left crosses the die between the units: the fold
  of an accept from the crosspoint to its output's free shared pool and
  counts, the ``ob_free`` records into the free shared pool, the engine room
  flops into the grant arbiters, and the accept cycle from the rows into the
  outputs' pointers. In the worst fold path the crosspoint selects the
  packet size and start flag of the accepted VC through a priority chain of
  36 compares, which a parallel AND-OR select would shorten. That change and
  any further one were not made, because no second whole-scheduler run fitted
  in the time (see the Synthesis section of ``doc/results.rst``).
- The output unit fails before repair on its own (-124 ps), on the grant
  arbiters over 64 inputs and on the free shared pool update. Synthesis aims
  at its layout estimate and spends spare time on area, and it builds the
  arbiters as chains of gates, so this is logic depth that the estimate
  expects gate sizing to absorb, not fan-out. A synthesis run at high effort
  gave a worse figure (-143 ps) for less area.
- The port slices fail static timing before repair (input slice -259 ps and
  output slice -45 ps on commit ``f7207a8``, at the slow corner) and pass synthesis's layout estimate (+22 ps and +15 ps). In the
  input slice the worst paths are the announce round robin's port pointer
  into its first stage, and the link record into the head RAM's write data
  and bypass. In the output slice they run from the egress read into the
  output buffer's withheld-cell accounting. Only a layout run can show
  whether repair closes them, and ``make pnr`` is not wired.
- Paths between units are not timed. Each unit is synthesized alone with a
  fifth of the period on its ports, because a flat or hierarchical run of the
  whole core does not fit the machine's memory.

Features not built yet
----------------------

- ``make pnr``, coverage and formal proofs are not wired.

Weaknesses found
----------------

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
  scheduler pipeline model has no classes, so it does not check the class
  terms of the scheduling bound.
- The scheduler pipeline model needs about 8 minutes of processor time
  (5,713,636 states). On two threads of a loaded machine it took 27 minutes,
  so ``make model`` stopped it at its five-minute limit there and failed. The
  same model run without the limit found no error.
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
- Synthesis lint warns of five reads that index an array whose size is not a
  power of two with a wider index: the egress credit cover and idle flags,
  and the flop model of the 1R1W RAM at depths 12, 20 and 768. The indices
  stay below the array size by construction, but the reads are not guarded
  as the FIFO, egress head, input buffer and scheduler crosspoint reads now
  are.
- Mutant M011 (input free list) stays waived: the shared credit rule stops
  granting while free shared cells remain, so the cleared list head is never
  the last cell and the mutant cannot be reached.
- The input side of the idle-switch latency takes 9 cycles against the
  architecture's budget of 8 (``doc/arch/latency.rst``). The total is within
  the limit.
