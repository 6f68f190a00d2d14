Known issues
============

This is the one list of failing tests, missed targets, weaknesses and
features not built yet. Each line gives the reason. Tests named here run in
``make test`` with the status ``known-issue`` in ``dv/tests.list``, so they
are reported on every run but do not fail it.

Failing tests
-------------

None.

Targets not yet met
-------------------

- Timing of the whole scheduler at radix 64 is missed after four rounds of
  RTL changes. The best figures are -241 ps worst slack before repair and
  -35 ps in synthesis's layout estimate, on 22,912 endpoints (commit
  ``7c8a6b4``, whose scheduler RTL is that of ``29d0514``), from -289 ps and
  -99 ps on ``f7207a8`` and -4,260 ps and -2,540 ps at the start. The row
  unit meets 480 MHz on its own and the output unit meets the estimate. The
  room arithmetic, the rank select and the sum of the shared parts are gone
  from the failing paths. What is left crosses the die between the units:
  the fold of an accept from the crosspoint to its output's free shared pool
  and counts, the ``ob_free`` records into the free shared pool, the engine
  room flops into the grant arbiters, and the accept cycle from the rows
  into the outputs' pointers. In the worst fold path the crosspoint selects
  the packet size and start flag of the accepted VC through a priority chain
  of 36 compares. An AND-OR select of the same terms, proved equivalent with
  eqy at the full build, was tried and taken back: the whole scheduler gave
  -263.9 ps before repair and -35.7 ps in the estimate on 14,098 endpoints,
  no better, with the same worst groups. The fold path needs a register
  between the crosspoint and the output's pool, not a faster select. Registering
  ``ob_free`` at the scheduler was tried and taken back, because the
  admission counts then lag the output buffers' held counts by a cycle,
  which the top-level agreement check refuses. See the Synthesis section of
  ``doc/results.rst``.
- The scheduler's output unit fails before repair on its own (-124 ps), on
  the grant arbiters over 64 inputs and on the free shared pool update, and
  meets the estimate by 22 ps. This is logic depth that the estimate expects
  gate sizing to absorb, not fan-out. A synthesis run at high effort gave a
  worse figure (-143 ps).
- The input slice fails static timing before repair (-144 ps on 590
  endpoints on ``29d0514``) and meets synthesis's layout estimate (+3.4 ps),
  after two rounds of RTL changes (from -260 ps). Timed with pin loads only,
  every failing group of the run on ``4d240b6`` has 216 to 565 ps of slack,
  so the shortfall is wire load on cells sized for area, which repair
  resizes and buffers. At the layout build's size repair closes it (+322.0 ps
  at the slow corner after routing on ``12437e8``, ``make pnr``).
- ``make pnr`` was run one unit per call (``make pnr PNR_UNITS=UNIT``)
  and its netlist steps alone (``make pnr-netlist``), at most two calls at
  once, and not as one call with every unit. Its run time in the README is
  the sum of those calls on a shared machine.
- Paths between units are not timed. Each unit is synthesized alone with a
  fifth of the period on its ports, because a flat or hierarchical run of the
  whole core does not fit the machine's memory. The layout build is laid
  out unit by unit, so the scheduler's glue and the core's top level are not
  laid out and no path between two units is timed after layout. The units'
  ports are timed against a virtual clock with 80 ps of source latency,
  while the final reports give launch latencies of 97 to 256 ps at the slow
  corner for their worst skew pairs. Only the flat synthesis of the layout
  build for the netlist runs times these paths, before layout, and its
  layout estimate for the whole netlist misses the clock by 140 ps on
  ``12437e8`` (``doc/results.rst``).
- ``make coverage`` fails and is not part of ``make ci``. The top-level
  testbench now builds under Verilator (637 s on two cores at LAYOUT), but
  its tests run slowly there, and no whole run with every bench has been
  made, so the 90 % limits over ``rtl/`` have not been judged. The unit
  benches reach 98.6 % of lines and 96.4 % of branches over the files they
  cover. Nine of the 22 top-level tests, run alone under Verilator, reach
  95.4 % of lines and 94.2 % of branches of ``rtl/`` and 31 of the 53
  cover points (Coverage section of ``doc/results.rst``). The other 13 did
  not finish. ``gr_in_slice`` and ``gr_out_slice`` give Verilator no point
  and have no exclusion row yet, so the script fails them. No test was added
  for an unreached branch. The unit benches alone took 41 minutes on two
  cores, against the 15 that CI has for coverage.

Features not built yet
----------------------

- Formal proofs of two of the three invariants are partial (``doc/arch/formal.rst``):

  - the input buffer sum of free, queued and reserved cells and upstream
    credits has a harness and a checker, which runs in the input buffer,
    credit and top-level tests, but its proof has not finished (below);
  - the scheduler match and admission proof is a bounded run of depth 8.
    Neither k-induction nor ``abc pdr`` finished on the whole scheduler at
    the FORMAL build within a few minutes;
  - of the scheduling bound only the class arbitration step is proved. A
    violation of the whole bound needs more than ``N`` first-iteration
    accepts at one output, deeper than the bounded run reaches.
    ``sched_r8`` and ``top_lone`` check it in simulation.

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
- The full build holds about 3.38 M flops (2.09 M of them in the port
  slices, 1.17 M in the scheduler and 5,038 in the statistics unit on commit
  ``29d0514``), against the architecture's estimate of 1.3 M. The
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
- ``make ci`` took 17 to 21 minutes on two cores before ``make formal``
  joined it, above the aim of ten. With the formal proofs (63 to 78 s on
  two cores) it took about 20 minutes on six cores of a machine running two
  radix-64 target runs beside it (commit ``108c1ad``). It has not been timed
  on two cores since. The Verilator builds of the unit and top-level
  testbenches and the slow full-size runs are in ``make test-long``.
- The top-level Verilator build with coverage (LAYOUT, error injection)
  takes 637 s on two cores, with 2.1 GB in the largest process and 4.8 GB
  for all build processes together, so it must run under the heavy-job lock
  on a shared machine. Its largest C++ function is the memory error test,
  62,000 lines, because Verilator still copies the bus tasks into each of
  their callers. They stay module tasks, because Verilator commits a
  nonblocking assignment made in a class method after those of module code
  in the same time step.
- The top-level tests run slowly under Verilator with ``-O0`` and coverage.
  ``fill_slot`` (LAYOUT) took 859 s against 30 s in the simulator at R8,
  so the 22 top-level runs alone exceed the time set aside for
  ``make coverage``.
- The scheduler crosspoints make up about half of the Verilator model at
  radix 8: 1.19 M of the 2.14 M lines of C++ of the RTL alone at LAYOUT,
  whose compile took 10.5 minutes on two cores.
- The SECDED proof through the RAM wrappers runs at 11 data bits only, and
  outside CI (``make formal-long``), because its two tasks take four to
  seven minutes each. The codec itself is proved at every ECC width by ``make formal``
  (``doc/arch/formal.rst``).
- The output slice meets 480 MHz with 4.5 ps of margin in synthesis's
  layout estimate on ``29d0514`` (22.7 ps on ``a8ae0b3``, whose output
  slice differs in the RAM wrapper's bypass and hold options, the SECDED
  decoder's flip gating and the round-robin assertions). Its worst estimate path runs from the
  cell RAM's read hold through the SECDED decode of the 1,064-bit cell word
  into the output buffer's read data register, in the single-port RAM
  wrapper.
- The input buffer capacity proof (``ibuf_capacity.sby``, tasks ``kind``
  and ``pool``) has not finished, so it runs only in ``make formal-long``.
  k-induction with yices, bitwuzla and boolector and ``abc pdr`` were tried
  on the credit module with helper invariants, and none finished in runs of
  1 to 5 minutes (``doc/arch/formal.rst``). In ``make formal-long`` both tasks reach the limit of 480 s and fail. Its checker runs in
  the input buffer, credit and top-level tests.
- A free list entry lost while every free cell is promised as a credit
  (the credit module's free count at zero) is kept as a debt that the next
  freed cell pays, but the credits already at the sender are not taken
  back. Until a cell is freed or a credit given back, the sender holds one
  credit more than there are free cells, and if it uses them all first its
  last cell finds no free address and is written at a stale one, which can
  overwrite a queued cell. No test reaches that case.
- Mutant M011 (input free list) stays waived: the shared credit rule stops
  granting while free shared cells remain, so the cleared list head is never
  the last cell and the mutant cannot be reached.
- The input side of the idle-switch latency takes 9 cycles against the
  architecture's budget of 8 (``doc/arch/latency.rst``). The total is within
  the limit.
