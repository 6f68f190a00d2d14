Known issues
============

This is the one list of failing tests, missed targets, weaknesses and
features not built yet. Each line gives the reason. Tests named here run in
``make test`` with the status ``known-issue`` in ``dv/tests.list``, so they
are reported on every run but do not fail it.

Failing tests
-------------

- Mutants M009 and M010 (input buffer) report their line as gone. They
  mutated the VOQ compare against stage 2 and the room check in the announce
  eligibility, which the one-hot in-flight decode replaced, so ``make
  mutants`` fails on them until the table gets rows for the new lines.
- ``top_reset_disabled`` (``reset_ports`` with ``+part=disabled``). After
  reset every port is disabled, and the Reset and initialization section
  of the specification keeps ``rx_tready`` low until initialization has
  ended and the port is enabled. From the cycle ``STATUS.init_done`` is set
  (about 1,030 cycles after ``rst_n`` rises) ``rx_tready`` of every port is
  high in every other cycle, although no port has been enabled. The one-beat
  packet offered on each input since the first cycle after reset is taken
  again at each of these cycles (808 packets on 8 ports in 200 cycles at
  seed 1), none is delivered and none is counted in ``DROP_COUNT``, while
  the Port disable section counts every beat a disabled port takes as LINK
  or DISABLED. Either the core keeps ``rx_tready`` low on a port not
  enabled since reset, or the specification says that such a port takes
  and drops beats, and under which count.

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
- The input slice fails static timing before repair by 195 ps on 471
  endpoints in 23 groups (commit ``4d240b6``, slow corner) and meets
  synthesis's layout estimate by 2.2 ps. The best figure before repair,
  after two rounds of RTL changes, was -154.7 ps on ``850d528``. Timed with
  pin loads only, every failing group has 216 to 565 ps of slack, so the
  shortfall is wire load on cells sized for area, which repair resizes and
  buffers, not logic depth. The groups and their logic are listed in the
  Synthesis section of ``doc/results.rst``. The worst are the credit
  module's grant decision into its used and owed counts, the lookup of a
  record's VOQ flags, the announce pointer update and the link RAM read into
  the dequeue's head write. Only a layout run can confirm that repair closes
  them, and ``make pnr`` is not wired.
- Paths between units are not timed. Each unit is synthesized alone with a
  fifth of the period on its ports, because a flat or hierarchical run of the
  whole core does not fit the machine's memory.

Features not built yet
----------------------

- ``make pnr`` and coverage are not wired, and ``make formal`` is not yet
  part of ``make ci``.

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
- Some inter-unit wires have no register at one end, so the fifth of the
  period that a unit's synthesis charges at its ports does not stand for
  them (architecture note, Wires between units). The receiving logic uses
  them in the cycle they arrive, and a register would add a cycle there,
  which has not been weighed:

  - crossbar to output slice: the output buffer forms the context index,
    take and VC select from the arriving beat,
  - depth broadcast: the route unit selects its candidates' depths into the
    UGAL compare,
  - announce: each scheduler crosspoint decodes it into its counts,
  - grants (no register at the input row) and accepts (none at either end):
    grant and accept take one cycle each, so the accept arbiters sit between
    the grant registers and the output column's match state. The
    whole-scheduler run times these paths.

- The output buffer's drop walker waits while the egress streams multi-cell
  packets at full rate.
- The full build holds about 3.33 M flops (2.07 M of them in the port
  slices, 1.14 M in the scheduler and 5,038 in the statistics unit on commit
  ``66d5fda``), against the architecture's estimate of 1.3 M. The
  architecture note lists the large groups and why each is in flops.
- The macro-mapped build (``GR_ASAP7_MACROS``) runs only in the memory test
  (``mem_macros``) and the statistics unit test (``stats_macros``). The other
  unit and top-level testbenches flip bits in the behavioral arrays by
  hierarchical path, so they compile without macros.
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
- The top-level Verilator build with coverage (LAYOUT, error injection)
  takes 637 s on two cores, with 2.1 GB in the largest process and 4.8 GB
  for all build processes together, so it must run under the heavy-job lock
  on a shared machine. Its largest C++ function is the memory error test,
  62,000 lines, because Verilator still copies the bus tasks into each of
  their callers. They stay module tasks, because Verilator commits a
  nonblocking assignment made in a class method after those of module code
  in the same time step.
- ``make coverage`` fails, and has not been run whole since the top-level
  testbench began to build under Verilator. The unit benches reach 98.6 %
  of lines and 96.4 % of branches over the files they cover, and the route
  and scheduler benches reach 20 of the 53 cover points. Of the 22
  top-level tests under Verilator, 9 passed before we stopped the run, and
  they alone reach 95.4 % of lines and 94.2 % of branches of ``rtl/`` and
  31 cover points (Coverage section of ``doc/results.rst``). The other 13
  did not finish, and no merged figure over all benches exists.
  ``gr_in_slice`` and ``gr_out_slice`` give Verilator no point and have no
  exclusion row yet, so the script fails them. All inputs on one output in
  all classes was counted at FORMAL only (two classes). No test was added
  for an unreached branch.
- The top-level tests run slowly under Verilator with ``-O0`` and coverage.
  ``fill_slot`` (LAYOUT) took 859 s against 30 s in the simulator at R8,
  so the 22 top-level runs alone exceed the time set aside for
  ``make coverage``.
- ``make coverage`` does not fit the 15 minutes set aside for it in CI. Its
  run took 41 minutes of wall time and 29.5 minutes of CPU time on two
  cores of this machine at load averages of 40 to 53, without the top-level
  tests.
- The scheduler crosspoints make up about half of the Verilator model at
  radix 8: 1.19 M of the 2.14 M lines of C++ of the RTL alone at LAYOUT,
  whose compile took 10.5 minutes on two cores.
- The SECDED proof through the RAM wrappers runs at 11 data bits only, and
  outside CI (``make formal-long``), because its two tasks take four to
  seven minutes each. The codec itself is proved at every ECC width by ``make formal``
  (``doc/arch/formal.rst``).
- The scheduler match and admission proof is bounded at the depth given in
  ``doc/arch/formal.rst``. Neither k-induction nor ``abc pdr`` finished on
  the whole scheduler at the FORMAL build within a few minutes, and a
  deeper bound does not fit the CI budget.
- The scheduling bound has no formal proof. Only its class arbitration step
  is proved (``sched_class.sby``). A violation of the whole bound needs more
  than ``N`` first-iteration accepts at one output, deeper than the bounded
  run reaches. ``sched_r8`` and ``top_lone`` check it in simulation.
- The input buffer sum of free, queued and reserved cells and upstream
  credits has no formal proof and no port-level checker. Only the unit's
  own counter assertions check it, in simulation.
- The output slice meets 480 MHz with 22.7 ps of margin in synthesis's
  layout estimate (commit ``a8ae0b3``). Its worst estimate path runs from the
  cell RAM's read hold through the SECDED decode of the 1,064-bit cell word
  into the output buffer's read data register, in the single-port RAM
  wrapper.
- Mutant M011 (input free list) stays waived: the shared credit rule stops
  granting while free shared cells remain, so the cleared list head is never
  the last cell and the mutant cannot be reached.
- The input side of the idle-switch latency takes 9 cycles against the
  architecture's budget of 8 (``doc/arch/latency.rst``). The total is within
  the limit.
