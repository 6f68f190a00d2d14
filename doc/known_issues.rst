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
- The input slice fails static timing before repair and meets synthesis's
  layout estimate. On ``750b140`` it gives -233.5 ps on 123 endpoints before
  repair and +23.9 ps in the estimate (``make synth``), against -144 ps on
  590 endpoints and +3.4 ps on ``29d0514``. The worst group runs from the
  free list macro through its error decode into the enable of the cell RAM
  macros, whose one unbuffered net drives 25 macros. The next is the record
  queue read into the announce stage's VOQ flags, which had 447 ps of slack
  with pin loads only on ``4d240b6``, so the shortfall is wire load on
  cells sized for area. Two runs of the same group differed by 90 ps. At
  the layout build's size repair closes the slice (``make pnr``), but the
  full-size slice has not been laid out.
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
- ``make coverage`` runs in ``make ci``, but its figures come from a run on
  the RTL of ``750b140`` without the input buffer unit bench, which then
  failed one check under Verilator because of a fault in the bench. With
  the bench fixed, it built and passed alone with coverage (319 s of CPU)
  and is back in the run list, but no whole run with it has been judged.
- Formal proofs of two of the three invariants are partial (``doc/arch/formal.rst``):

  - of the input buffer sum, the credit module's own sum, its occupancy,
    its links to the checker and the grant rules are proved by step
    induction with a BDD check, but the credit count against the credits
    at the sender is not (no result in 150 s), and neither is the checker's
    sum of free, held and out of use cells and upstream credits, which
    rests on it. The pool and debt bounds are bounded
    runs of 10 cycles, which reach neither a full pool nor a debt, and no
    cover statements show their depth. The checker runs in the input
    buffer, credit and top-level tests;
  - of the output buffer sum, the free list's count and its return
    register are proved by step induction. The checker's own sum of free,
    stored, returning and out of use cells, the accounting's counts per VC
    and its cells out of use, and the free list's count against its bump
    pointer, FIFO and registers had no result in 150 to 200 s and run in
    ``make formal-long``. The cells reserved for admitted packets not yet
    arrived are not in the checker's sum. The checker runs in the output
    buffer and top-level tests;
  - the scheduler admission against the dequeued packets is proved by
    induction on the whole scheduler with the properties of the unit proofs
    assumed, at the FORMAL build only, except one lemma: the booked cells
    equal the admitted cells plus the per-crosspoint counts
    (``sched_match.sby`` task ``admission_sum``). Bitwuzla and yices had no
    result after 2 to 5 minutes on three forms of it, run alone with
    ``sby``. The task is listed for ``make formal-long``, which has not been
    run with it, and the scheduler unit tests assert the lemma. The
    scheduler proofs have no fence and no flush;
  - the scheduling bound's VC pointer step holds with ``2 * K - 1``
    accepts of the pair, not the specification's ``K``. A request loads
    before the VC pointer moves past the VC just accepted, so one VC can be
    accepted in two slots in a row while another VC of its class waits
    (``sched_room.sby`` task ``vc_spec`` fails at step 7 from reset, in
    ``make formal-long``). The ``vc`` task proves ``2 * K - 1`` at
    ``K = 2``, so ``N`` is proved only at one VC per class, which is the
    FORMAL build. The link from the bound's conditions to a first-iteration
    request is proved there at one VC per class;
  - the slot form ``W`` of the scheduling bound is not proved. A
    k-induction of a slot counter on the whole scheduler (``sched_slot.sby``
    task ``kind``) fails its induction step on a state the design cannot
    reach, and ABC's ``pdr`` on the same harness (task ``pdr``) had no
    result in 420 s, both run alone with ``sby``. Both are listed for
    ``make formal-long``, which has not been run with them. ``sched_r8`` and
    ``top_lone`` check the whole bound in simulation.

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
- The scheduler pipeline model with the registered accepts and free records
  (commit ``a2735a6``) has 2,039,154 states and finds no error. It leaves out
  the iteration change, which takes it past 10 M states, and starts at three
  iterations only (``doc/protocol_models.rst``). Even so, ``make model`` with
  two threads stopped it at its five-minute limit on the shared machine at a
  load average near 60 and failed. The same model took 559 s on two threads
  there, and a variant with the same state space (``WAIT_BOUND`` = 6) took
  185 s on one thread.
- At the pipeline model's size a later iteration can grant only a
  continuation, and with the grant mask of the output match flop removed
  (``MATCH_MASK`` = 0) no stale grant is accepted, so the model cannot fail
  without the mask. The mask is checked in simulation only
  (``sched_few_outputs_i2``, ``sched_few_outputs_i3``).
- Two register races cannot be lined up in one cycle from the ports and are
  not tested at the top level: a drop meeting a write of 1 to the same
  ``IRQ_STATUS`` bit, and an error meeting a write to ``ECC_COUNT``. The
  register file and error counter unit tests cover them.
- A statistics count past 2^32 is tested in the statistics unit test only.
- ``make ci`` has not been run whole on two cores of a machine's own.
  From the processor times of its steps on the shared machine
  (``doc/results.rst``, CI run time), it takes at most about 57 minutes on
  two cores, inside the 60-minute limit by a few minutes and far above the
  aim of 30. The test step (about 26 of those minutes) and coverage (about
  22) are most of it. Those processor times were taken at load averages of
  35 to 78, where a warm ``top_smoke`` run took 2.3 times the processor
  time measured earlier on a lightly loaded machine. At such loads the wall-clock limits of ``dv/tests.list``
  and ``dv/cover/runs.list`` do not hold: ``top_pacing`` reached its 900 s
  limit, and the top-level coverage build its 1,800 s limit, on
  ``49e602c``.
- Verilator 5.052 compiles a comparison with a state name of the input
  buffer's free list, read from the testbench through the hierarchy
  (``u_dut.u_free.FLUSH_SETTLE``), as a comparison with the value of the
  first name (``FLUSH_IDLE``). No bench reads a state name that way now.
  A small case with the enumeration in a module given a parameter
  override stopped Verilator with an internal fault, and the same case
  without the override compiled correctly.
- Verilator copies the bus tasks of the top-level testbench into each of
  their callers, which makes the memory error test the largest function of
  the model. They stay module tasks, because Verilator commits a
  nonblocking assignment made in a class method after those of module code
  in the same time step.
- Verilator counts a coverage point per parameter specialization, so a
  branch on a parameter is counted unhit wherever the parameter is constant.
  These points are kept in the figures rather than excluded.
- ``make formal`` took 10 min 26 s of wall time and 12 min 17 s of CPU time
  on two jobs at a load average of about 35 on the shared machine (commit
  ``0094c71`` with ``admission_sum`` outside CI), at the limit of about 10
  minutes. The three whole-scheduler tasks take 2 to 3 minutes each, about
  a minute of it reading the scheduler. The target has not been timed on an
  idle machine.
- The SECDED proof through the RAM wrappers runs at 11 data bits only, and
  outside CI (``make formal-long``), because its two tasks take four to
  seven minutes each. The codec itself is proved at every ECC width by ``make formal``
  (``doc/arch/formal.rst``).
- The output slice meets 480 MHz with small margins in synthesis on
  ``12437e8``: 1.4 ps before repair and 8.0 ps in the layout estimate (51.0
  and 4.5 ps on ``29d0514``). Its worst paths run in the output buffer, from
  the cell RAM's read hold through the SECDED decode of the 1,064-bit cell
  word into the read data register, and from the context RAM read into the
  queue registers.
- The unbounded input buffer capacity proof (``ibuf_capacity.sby``, task
  ``kind``) does not finish, because its induction step must show the
  credit module's redundant counts equal through chains of adders. k-induction
  with yices, bitwuzla, boolector and z3, ``abc pdr`` and ABC's BDD
  reachability were tried, on the whole harness and on single helper
  invariants (``doc/arch/formal.rst``). The task runs only in
  ``make formal-long``, where it reaches the limit of 480 s and fails.
  ``make formal`` checks the same properties to 7 and 10 cycles.
- No test reaches a cell that finds no free address because two free list
  entries in a row were lost while free cells were left. The input buffer
  drops its packet as in the case of a loss at a free count of zero, which
  ``ibuf_no_address`` checks.
- The input side of the idle-switch latency takes 9 cycles against the
  architecture's budget of 8 (``doc/arch/latency.rst``). The total is within
  the limit.
