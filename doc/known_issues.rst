Known issues
============

This is the one list of failing tests, missed targets, weaknesses and
features not built yet. Each line gives the reason. The failing tests run in
``make test`` with the status ``known-issue`` in ``dv/tests.list``, so they
are reported on every run but do not fail it.

Failing tests
-------------

- ``top_ecc_free_full`` fails (``make test
  ONLY='^top_ecc_free_full'``). Output 5 has every cell admitted, 289 of
  them not yet arrived, when the free FIFO word that is read last is made
  uncorrectable. The scheduler loses the cell from its count only at the
  next return, and the egress returns nothing while it has no credits, so
  the last admitted cell finds the free list empty. The output buffer's
  assertions then report no free cell for an admitted arrival, an
  allocation from an empty free list and a broken capacity check, the cell
  invariant and the free count check fail in the cycles after, and the free
  list is overfilled once the output is released. All 512 cells hold fill
  data, so the lost cell was written. Every packet was still delivered
  intact. The specification does not say what the output buffer does with
  a cell that finds no free cell, because its admission rule promises that
  this never happens.

Targets not yet met
-------------------

- ``.ci/run`` takes 83 min 52 s on two cores (a fresh clone of ``55ad7ce``
  with an empty ``HOME``, pinned with ``taskset``), over the 60-minute limit
  and twice the aim of 30. ``make test`` took 46 min 14 s of it and
  ``make coverage`` 24 min 26 s. Two rounds of changes (one job pool for the
  lint tops, the longest tests first, the corner tests only in the coverage
  build, a shared Verilator runtime and cheaper compile flags for the
  coverage builds, limits on processor time) did not bring it under. The
  top-level traffic tests over windows of 100,000 to 200,000 cycles are most
  of the test step, and the top-level tests run again in the coverage build
  at LAYOUT, so shorter windows or running those tests once are the next
  changes to weigh against the test plan.
- The whole scheduler misses 480 MHz at radix 64 after two rounds of the
  wire rule's changes. Its figures are -26.1 ps in synthesis's layout
  estimate and -211.2 ps before repair, on 15,442 endpoints (``6a53b11``,
  ``make synth ONLY='^sched'``), against -26.4 ps and -213.3 ps on
  ``5daf248``, before the class pick from the masked requests and the room
  summaries, and -28.8 ps and -291.8 ps on ``6cd4e8f``. The worst estimate
  path is still the row side of the fold wire, from the fold flop
  (``fold_cells_q``) to the row's port. On ``5daf248`` the fold flop and the
  inverter that drives the port took 152 ps of the 126 ps that the estimate
  leaves on the row side, because the only flop with an asynchronous reset
  in the cell library is its weakest, and flops without a reset for the
  fold's cells and VC gave -25.9 ps. Before repair on ``6a53b11`` the worst
  groups are the registered reserves into the room flops (-211.2 ps, 2,304
  endpoints), the grant class into the class pick's deficits (-162.5 ps),
  an output's grant class into the rows' fold counts (-137.9 ps), the free
  record into the free shared pool (-133.0 ps) and the row's lone flag into
  the fold counts (-130.9 ps).
- Four units fail static timing before repair and meet the layout estimate
  with little margin (``make synth`` on ``6a53b11``, the same figures in two
  runs). The input slice fails by 212.5 ps on 157 endpoints and meets the
  estimate by 2.0 ps. Its worst group is the cell RAM write data from the
  enqueue's hold register (a weak cell on the macro pins), which repair
  buffers. On ``1db8062`` the record queue head into the announce state
  followed (-157.0 ps), and on ``f43e588`` three groups in the credit module
  were logic depth of 36 to 38 cells with no net over 16 loads, which the
  estimate closes by sizing. The scheduler's row unit fails by 67.4 ps on 8
  endpoints and meets the estimate by 20.1 ps, on the accept cycle from its
  ``grant_room`` port and claim order into its issue register. The output
  unit fails by 19.7 ps on 3 endpoints and meets the estimate by 32.3 ps. The
  output slice fails by 19.9 ps on one endpoint, from the output buffer's
  link RAM into its withheld-cell register, and meets the estimate by
  7.3 ps. The full-size slices and scheduler units have not been laid out
  to confirm the estimate.
- Paths between units are not timed. Each unit is synthesized alone with a
  fifth of the period on its ports, because a flat or hierarchical run of the
  whole core does not fit the machine's memory. The layout build is laid
  out unit by unit, so the scheduler's glue and the core's top level are not
  laid out and no path between two units is timed after layout. The units'
  ports are timed against a virtual clock with 80 ps of source latency,
  while the built clock tree of the input slice reaches its registers at 357
  to 395 ps (``make pnr`` on ``266e661``), and hold repair there added
  buffers on the ports.
  Only the flat synthesis of the layout build for the netlist runs times
  these paths, before layout. Its layout estimate for the whole netlist
  misses the clock by 98 ps on ``6a53b11`` (``make pnr-netlist``), on the
  scheduler output's admission path from ``reserve_cells_q`` to ``room``,
  inside one unit, against a margin of 91 ps on ``11014f0``. Before repair
  its worst slack is -575.7 ps inside a scheduler crosspoint. Both paths lie
  within units that meet setup at both corners after layout.
- Formal proofs of two of the three invariants and of the scheduling bound
  are partial (``doc/arch/formal.rst``):

  - the input buffer sum (free, held and out of use cells and upstream
    credits against the buffer and the debt) is proved by step induction
    for any grant decision. The pool and debt bounds of the credit policy
    are bounded runs of 10 cycles, which reach neither a full pool nor a
    debt, and no cover statements show their depth. The checker runs in the
    input buffer, credit and top-level tests;
  - of the output buffer sum, the checker's sum of free, stored, returning
    and out of use cells is proved only modulo 512, and the free list's
    structure rests on the rule that no cell comes back to a full free list,
    which is the unit's own assertion in simulation and is not proved. The
    exact form of the sum, with every count within the buffer, had no
    result in 400 s as a bound on every count and in 8 minutes as a 13-bit
    sum. The cells reserved for admitted packets not yet arrived are in the
    checker's sum modulo 512, against a model of the scheduler's admission
    count whose relation to ``held_count`` is proved, but the bound that
    every admitted cell finds a free cell is not proved, because it needs a
    model of the reassembly contexts. In simulation the checker reserves a
    packet at its first cell, because the output buffer does not see the
    scheduler's admissions. The checker runs in the output buffer and
    top-level tests;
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

- The unbounded input buffer capacity proof (``ibuf_capacity.sby`` task
  ``kind``) reaches its 480 s limit in ``make formal-long`` and fails,
  because its induction step must show the credit module's redundant counts
  equal through chains of adders. ``make formal`` checks the same properties
  to 7 and 10 cycles.

Weaknesses found
----------------

- With a random two-state start, flops whose asynchronous reset net starts
  low keep random values until the first clock edge, because they see no
  reset edge. The testbench checks the quiet ports from the first clock edge
  in reset.
- A fenced input VOQ whose per-VOQ cell count word is also lost keeps its
  cells in its VC's held count until the port is reinitialized.
- The reserve of an input VC that lost cells to a fence is topped up only
  from cells no sender has been promised, so it can wait until the port is
  reinitialized. The VC still earns a credit for each departure.
- If a reassembly context word and its cell count copy are lost at once, the
  output VC keeps the packet's reservation and stored cells until the port
  is reinitialized.
- Some inter-unit wires have no register at the receiving end, so the fifth
  of the period charged at a unit's ports does not stand for them
  (architecture note, Wires between units). A register there would add a
  cycle, which has not been weighed:

  - crossbar to output slice: the output buffer forms the context index,
    take and VC select from the arriving beat,
  - depth broadcast: the route unit selects its candidates' depths into the
    UGAL compare,
  - announce: each scheduler crosspoint decodes it into its counts,
  - grants at the input rows and accepts at the output columns, inside the
    scheduler, whose whole-unit run times them.

- The output buffer's drop walker waits while the egress streams multi-cell
  packets at full rate.
- The egress loses one slot to a refill without a start when every class
  that the refill brings back is blocked: the nearest class in debt other
  than the one charged last waits for credits, or a class in debt has just
  been made strict. The refill leaves those classes at zero or above, so at
  most one slot is lost each time a class in debt is blocked
  (``egress_deficit_rounds`` loses one slot in 4 to 6 blocked spells in its
  phases). The deficit unit does not see which classes are eligible.
- A first-cell request can hide a continuation of the same class at one
  scheduler crosspoint, so an output whose other requests lack room can
  lose a grant. A trace of ``top_cell_rate_layout`` put this at about 0.1 %
  of the output's slots.
- ``top_cell_rate_layout`` holds its 512-byte case to 0.5 % of the cell
  rate, tighter than the layout build's figure in the pacing rule (interface
  specification, Class arbitration and pacing), and passes at seed 1 with a
  thin margin: 16.561 bytes per cycle against a floor of 16.542.
- At the layout build four saturated classes with egress quanta of 8, 4, 2
  and 1 bytes got byte shares of 0.327, 0.320, 0.236 and 0.118 in
  ``top_quantum_layout``, which prints them without a check. Shares off
  8:4:2:1 were also seen there with quanta above the packet length, so the
  output buffer's 64 shared cells do not keep every class waiting at the
  egress. At R8 the shares are met and checked.
- A port disable waits for the port's egress to end its started packets, so
  it does not complete while the port's ``tx_tready`` stays low.
- The full build holds about 3.25 M flops by the synthesis table of
  ``doc/results.rst`` (1.85 M of them in the port slices, 1.28 M in the
  scheduler and 5,038 in the statistics unit), against the architecture's
  estimate of 1.3 M.
  The architecture note lists the large groups and why each is in flops.
- The output slice meets the layout estimate by only 7.3 ps on
  ``6a53b11`` (``make synth``). On ``f43e588``, at 7.1 ps, its worst path
  was the SECDED decode of the cell word from the read hold into the read
  stage. A register in front of the decoder would shorten it but add a
  cycle to ``GR_OBUF_RD_LAT``.
- The macro-mapped build (``GR_ASAP7_MACROS``) runs only in the memory test
  (``mem_macros``), the route unit test (``route_macros``) and the
  statistics unit test (``stats_macros``). The other unit and top-level
  testbenches flip bits in the behavioral arrays by hierarchical path, so
  they compile without macros. The storage of a single-port RAM without its
  read hold (``HOLD`` 0 of ``gr_mem_sp``, behind the input buffer's cell RAM
  array stage) is therefore built only by synthesis and not simulated.
- Verilator lints the full-size scheduler only outside CI
  (``make lint-sched-full``), because it needs about 5 GB and 15 minutes.
  CI lints it at radix 16 inside the whole core.
- Verilator cannot build the full-size top-level testbench in 24 GB of
  memory, so full-size top-level runs use the simulator only.
- The radix-64 target runs (``make targets``) run outside CI, because each
  load run took 737 to 1,185 s on ``6a53b11`` and held up to 8.4 GB on
  ``97436cc``.
- The protocol message model reaches an announce depth of two packets per
  VOQ, not three, at the size at which it completes in five minutes. The
  scheduler pipeline model has no classes, so it does not check the class
  terms of the scheduling bound.
- The scheduler pipeline model (registered accepts and free records) has
  2,039,154 states with the full traffic and a flush (commit ``a2735a6``),
  and does not finish within the five minutes of ``make model`` on the
  shared machine. ``make model`` therefore checks it as two runs, the
  full traffic without the flush and the flush with one packet from input 1,
  which never sends to the flushed output. Neither run has the iteration
  change, which takes the model past 10 M states, and both start at three
  iterations only (``doc/protocol_models.rst``). The message model used 239 s
  and 299 s of its five minutes in two runs (``6ba460e`` and ``6cd4e8f``).
- At the pipeline model's size a later iteration can grant only a
  continuation, and with the grant mask of the output match flop removed
  (``MATCH_MASK`` = 0) no stale grant is accepted, so the model cannot fail
  without the mask. The mask is checked by the unit tests
  ``sched_few_outputs_i2`` and ``sched_few_outputs_i3`` and by the match
  pairing proof.
- Two register races cannot be lined up in one cycle from the ports and are
  not tested at the top level: a drop meeting a write of 1 to the same
  ``IRQ_STATUS`` bit, and an error meeting a write to ``ECC_COUNT``. The
  register file and error counter unit tests cover them.
- A statistics count past 2^32 is tested in the statistics unit test only.
- At such loads the wall-clock limits did not hold. ``top_pacing`` and, in
  another run, ``top_throughput`` stopped at their 900 s limit, so the limit
  of ``dv/tests.list`` is now on processor time, with a wall-clock limit
  four times as long. The limits of ``dv/cover/runs.list`` are still on wall
  time, and the top-level coverage build took 1,362 s of its 1,800 s.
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
  seven minutes each. The codec itself is proved at every ECC width by
  ``make formal``.
- No test reaches a cell that finds no free address because two free list
  entries in a row were lost while free cells were left. The input buffer
  drops its packet as after a loss at a free count of zero, which
  ``ibuf_no_address`` checks.
- The input side of the idle-switch latency takes 9 cycles against the
  architecture's budget of 8 (``doc/arch/latency.rst``). The total is within
  the limit.
