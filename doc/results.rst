Measured results
================

Every figure below was measured on this design and names the make target
(and the test in ``dv/tests.list``) that measured it. Targets are the
specification's limits. The top-level target tests run at radix 8 (the R8
configuration, with full 512-bit beats and full buffers), because the
simulator runs the full build at a few hundred cycles per second. None of the
targets has been measured at radix 64 yet, except latency.

Targets
-------

.. list-table::
   :header-rows: 1

   * - Target
     - Limit
     - Measured
     - Build
     - Measured by
   * - Idle-switch latency, 64-byte packet, port to port
     - at most 32 cycles
     - 28 cycles at 1 and 3 iterations
     - full (radix 64)
     - ``make test`` (``top_latency_full``)
   * - Throughput, uniform 64-byte packets at 95 % load, 3 iterations,
       200,000-cycle window
     - at least 99.5 % delivered, no drops
     - 471,380 of 471,390 delivered (99.998 %), no drops
     - R8
     - ``make test`` (``top_throughput``)
   * - Fairness, all but one input saturate one output in one class
     - each share within 10 % of 1/N
     - every share 1.000 of 1/7
     - R8
     - ``make test`` (``top_fairness_inputs``)
   * - Fairness, four saturated classes weighted 8:4:2:1
     - byte shares within 3 % of the weights
     - 0.250 each, missed (class weights are not built)
     - R8
     - ``make test`` (``top_fairness_classes``, known issue)
   * - Isolation, 7-input class 1 hotspot beside uniform class 0 at 50 %
     - class 0 99th percentile within 1.2 times its value without the hotspot
     - 36 cycles with and without, ratio 1.00
     - R8
     - ``make test`` (``top_isolation``)

The isolation figure is counted inside the core, from beat 0 accepted to the
first ``tx_tvalid``. Counted from the moment the link partner offers the
packet, which adds the wait for the shared input link, the 99th percentile
moves from 42 to 53 cycles (ratio 1.26). We read the requirement as the
core's latency and list the other reading in the known issues.

Idle-switch latency at the other builds is 28 cycles at R8 and 30 cycles at
the layout build (``doc/arch/latency.rst`` has the stage-by-stage timeline).

Checks
------

.. list-table::
   :header-rows: 1

   * - Check
     - Result
     - Measured by
   * - Lint, Verilator ``-Wall``: layout build, whole core at radix 16,
       full-size slices, crossbar and register file
     - clean, every waiver with a reason in ``rtl/lint_waivers.vlt``
     - ``make lint``
   * - Lint, Verilator ``-Wall``: full-size scheduler
     - clean (993 s, 5 GB)
     - ``make lint-sched-full`` (outside CI)
   * - Lint, slang: full and layout builds
     - clean
     - ``make lint``
   * - Synthesis lint (latches, loops, undriven and multiply driven nets):
       full and layout builds
     - clean
     - ``make elab``
   * - Mutants: 30 drawn
     - 26 killed, 3 proved equivalent, 1 waived (unreachable until shared
       credits are built)
     - ``make mutants``
   * - Protocol model of the scheduler pipeline
     - no error, 4,894,124 states, longest wait 7 slots
     - ``make model``
   * - Protocol model of the messages
     - no error, liveness holds, 1,353,721 states
     - ``make model``

Simulation speed
----------------

.. list-table::
   :header-rows: 1

   * - Simulator
     - Build
     - Cycles per second
     - Measured by
   * - the team's simulator
     - full (radix 64)
     - 327, with the test list running on two cores
     - ``make test`` (``top_speed_full``)

Verilator cannot build the full-size top-level testbench in 24 GB of memory.
