Measured results
================

These are the figures of the latest run of each make target. The limits are
those of the specification.

Every table or row names the commit it was measured on. Where the RTL of the
measured units on that commit differs from the current RTL, the commit is
marked **older RTL**. A row whose unit's RTL has not changed since is marked
*unit unchanged*. When a target is run again, the commit and the figures of
its rows are replaced and the mark is dropped.

Targets at radix 64
-------------------

:Measured by: ``make targets`` (``dv/targets.list``)
:Commit: ``97436cc``, **older RTL**. Later commits change the RTL only where
   the target setups do not reach it (a credit record after ``link_up`` falls, the
   order of a ``PORT_STATUS`` read after a ``PORT_CTRL`` write, and the
   egress quanta in the slot of a swap).

The runs use the full build with a 256-cycle link credit round trip and the
setups of the specification, with seed 1, up to four at a time on the
8-core machine beside synthesis and test jobs. Every run checks each
accepted packet out intact and in order and reads the drop counters, and
none counted a drop. The isolation latency is counted from the moment a
packet is offered to the link partner, so the wait for credits and for the
input link counts.

.. list-table::
   :header-rows: 1

   * - Target
     - Limit
     - Measured
     - Run time (s)
   * - Idle-switch latency, 64-byte packet, port to port (``target_latency``)
     - at most 32 cycles
     - 28 cycles for each of four port pairs
     - 434
   * - Throughput, uniform Bernoulli 64-byte packets on all 64 ports at 95 %
       of 100 Gb/s, 3 iterations, 200,000 cycles after 20,000 of warm-up
       (``target_throughput``)
     - at least 99.5 % delivered, no drops
     - 3,769,320 packets delivered in the window against 3,769,281 offered in
       it (ratio 1.000), no drops
     - 3,780
   * - Class fairness, 32 inputs saturate one output in four classes with
       quanta 8:4:2:1 (``target_fairness_classes``)
     - byte shares within 3 % of the weights
     - 0.533, 0.266, 0.133, 0.067 against 0.533, 0.267, 0.133, 0.067, 46,230
       packets accepted and every one delivered
     - 3,889
   * - Per-input fairness, 32 inputs saturate one output in one class
       (``target_fairness_inputs``)
     - each share within 10 % of 1/32
     - every share 1.000 of 1/32 over 62,008 packets in the window, 82,100
       packets accepted and every one delivered
     - 2,800
   * - Isolation, 32 inputs offer class 1 at 40 % to one output while class 0
       runs uniform at 50 % to the other outputs (``target_isolation``)
     - class 0 99th percentile within 1.2 times its value without the hotspot
     - 43 cycles with the hotspot, 42 without (1.024), over 992,914 class 0
       packets in each run. Inside the core, 36 and 36 cycles.
     - 3,424
   * - All 64 inputs converge on one output in all four classes at once
       (``target_converge``)
     - every input and class served, output at line rate, no loss
     - every input and class served, output at 1.000 of 100 Gb/s, 37,347
       packets accepted and every one delivered
     - 2,697

The load runs took 2,697 to 3,889 s, and each held 4 to 8.4 GB (the
throughput run at its largest).

Targets at radix 8
------------------

:Measured by: ``make test`` (rows of ``dv/tests.list``), in ``.ci/run``
:Commit: ``55ad7ce``

The same targets run in CI at radix 8 (the R8 build, full 512-bit beats and
full buffers), seed 1.

.. list-table::
   :header-rows: 1

   * - Target (test)
     - Limit
     - Measured
   * - Throughput, 8 ports, 95 % load, 200,000 cycles (``top_throughput``)
     - at least 99.5 % delivered, no drops
     - 471,374 of 471,390 offered in the window delivered (ratio 1.000), no
       drops
   * - Per-input fairness, 7 inputs on one output (``top_fairness_inputs``)
     - within 10 % of 1/7
     - every share 1.000 of 1/7
   * - Class fairness 8:4:2:1, 7 inputs (``top_fairness_classes``)
     - within 3 %
     - 0.533, 0.267, 0.133, 0.067
   * - Isolation, 7-input class 1 hotspot at 40 %, latency from the offer
       (``top_isolation``)
     - within 1.2 times
     - 43 cycles with the hotspot, 42 without (1.024), over 247,354 class 0
       packets
   * - All 8 inputs on one output in four classes (``top_converge``)
     - every input and class served, line rate
     - 0.999 of the port's rate, 5,528 packets accepted and every one
       delivered
   * - A lone packet beside a 6-input hotspot at 3 iterations (``top_lone``)
     - within the scheduling bound (1,157 slots) and the idle-switch path,
       2,370 cycles in all
     - 34 cycles at worst over 8 packets
   * - Idle-switch latency at full size (``top_latency_full``)
     - at most 32 cycles
     - 28 cycles

Tests and lint
--------------

:Measured by: ``.ci/run`` (``make checks`` and ``make test``) on a fresh
   clone with an empty ``HOME``, pinned to two cores
:Commit: ``55ad7ce``

.. list-table::
   :header-rows: 1

   * - Check
     - Result
   * - Verilator ``-Wall`` (layout build, whole core at radix 16, full-size
       slices, crossbar, register file, statistics and error collection),
       slang (full and layout builds) and the synthesis lint of both builds
     - clean, every waiver with a reason in the ``.vlt`` files
   * - Unit and top-level tests
     - 99 required rows passed. ``top_ecc_free_full``, the one
       ``known-issue`` row, failed as listed in ``doc/known_issues.rst``
   * - Long tests (``make test-long``: Verilator builds of the benches and
       slow full-size runs)
     - not run on the current RTL. On ``f7207a8`` (**older RTL**) 14 of 15
       passed and ``top_random_vl`` was still building after 45 minutes

Simulation speed
----------------

:Measured by: ``make targets`` and ``make test-long``
:Commit: per row, every row **older RTL**

.. list-table::
   :header-rows: 1

   * - Build and load
     - Cycles per second
     - Measured by
     - Commit
   * - full (radix 64), target windows, three or four runs at a time beside
       synthesis and test jobs
     - 64 to 97
     - ``make targets``
     - ``97436cc``, **older RTL**
   * - full (radix 64), light load, with the test list running on six cores
     - 97
     - ``make test-long`` (``top_speed_full``)
     - not recorded (figure written in ``e9c66fb``), **older RTL**

Verilator cannot build the full-size top-level testbench in 24 GB of memory.

Synthesis
---------

:Measured by: ``make synth`` (``ONLY`` per unit, ``SYNTH_THREADS=2``, and 4
   for the whole scheduler)
:Commit: per row. The RTL of every unit is that of the current commit.

Every distinct unit of the full build is synthesized alone at full
parameters on ASAP7 RVT cells at the slow corner, against a 2,083 ps clock
(480 MHz), with a fifth of the period on its ports (``syn/README.rst``). The
worst slack is static timing with ideal clocks and wires by fan-out, before
repair. The estimate slack is synthesis's estimate of the layout, with the
buffers and sizes that repair will add. A unit under 50 ps in the estimate
was synthesized twice, and both runs gave the same figures, except the
whole scheduler, which misses and was synthesized once on its final RTL. The whole
scheduler was run on ``5daf248``, the crossbar and the memory error unit on
``97436cc``, and their RTL has not changed since.

.. list-table::
   :header-rows: 1

   * - Unit
     - Copies
     - Worst slack (ps)
     - Estimate slack (ps)
     - Failing endpoints
     - Cells
     - Flops
     - Macros
     - Commit
   * - ``in_slice``
     - 64
     - -212.5
     - 2.0
     - 157
     - 119,173
     - 16,791
     - 84
     - ``1db8062``, twice
   * - ``out_slice``
     - 64
     - 38.7
     - 5.7
     - 0
     - 58,471
     - 12,102
     - 38
     - ``1db8062``, twice
   * - ``sched_row``
     - 64
     - -134.8
     - 1.8
     - 736
     - 300,230
     - 18,677
     - 0
     - ``1db8062``, twice
   * - ``sched_out``
     - 64
     - -32.8
     - 20.8
     - 12
     - 25,963
     - 1,298
     - 0
     - ``1db8062``, twice
   * - ``sched_glue``
     - 1
     - 1,116.1
     - 268.2
     - 0
     - 3,999
     - 1,838
     - 0
     - ``1db8062``
   * - ``sched`` (whole scheduler)
     - 1
     - -213.3
     - -26.4
     - 15,521
     - 20,029,981
     - 1,280,238
     - 0
     - ``5daf248``, scheduler RTL unchanged
   * - ``xbar``
     - 1
     - 794.3
     - 185.1
     - 0
     - 1,317,472
     - 107,264
     - 0
     - ``97436cc``, crossbar RTL unchanged
   * - ``xbar_out``
     - 64
     - 720.7
     - 615.0
     - 0
     - 16,926
     - 554
     - 0
     - ``97436cc``, crossbar RTL unchanged
   * - ``csr``
     - 1
     - 476.9
     - 437.1
     - 0
     - 27,253
     - 6,327
     - 0
     - ``1db8062``
   * - ``stats``
     - 1
     - 378.6
     - 172.9
     - 0
     - 52,065
     - 5,038
     - 192
     - ``1db8062``
   * - ``ecc``
     - 1
     - 55.2
     - 7.0
     - 0
     - 23,389
     - 4,748
     - 4
     - ``97436cc``, three runs, unit RTL unchanged

``sched`` contains ``sched_row``, ``sched_out`` and ``sched_glue``, and
``xbar`` contains ``xbar_out``. Every unit but the whole scheduler meets the
estimate. The whole scheduler misses it by 26.4 ps on the row side of the
fold wire, and its before-repair groups are listed in
``doc/known_issues.rst`` with the units' failing groups. The whole scheduler
took 19 minutes and 8.9 GB, the crossbar 800 s and 5,848 MB, and every other
unit 9 to 94 s.

Layout
------

:Measured by: ``make pnr PNR_UNITS=UNIT``, one unit per call
:Commit: per row

``make pnr`` lays out the layout build (radix 8, 128-bit beats, 256-cell
buffers) on ASAP7 at 2,083 ps, unit by unit, with sign-off at the slow
(``WC``) and fast (``BC``) corners on extracted wires, and proves each
routed netlist equal to its RTL (``syn/README.rst``). Slacks are in ps, worst
and total negative. Run times are wall times on a shared machine.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Macros
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
     - Unrouted, violations
     - Equivalence
     - Time (s), synthesis / flow / proof
     - Commit
   * - ``in_slice``
     - 120,657
     - 18
     - 344.2 / 0.0
     - 48.8 / 0.0
     - 1021.6 / 0.0
     - 20.5 / 0.0
     - 0, 0
     - proved
     - 42 / 335 / 187
     - ``750b140``, **older RTL**
   * - ``out_slice``
     - 82,396
     - 4
     - 566.8 / 0.0
     - 41.1 / 0.0
     - 1046.9 / 0.0
     - 14.3 / 0.0
     - 0, 0
     - proved
     - 38 / 332 / 102
     - ``12437e8``, **older RTL**
   * - ``sched_row``
     - 42,309
     - 0
     - 308.2 / 0.0
     - 63.3 / 0.0
     - 797.8 / 0.0
     - 32.5 / 0.0
     - 0, 0
     - proved
     - 85 / 641 / 89
     - ``fc0cc9a``, **older RTL**
   * - ``sched_out``
     - 8,233
     - 0
     - 355.4 / 0.0
     - 32.7 / 0.0
     - 1001.3 / 0.0
     - 33.1 / 0.0
     - 0, 0
     - proved
     - 14 / 294 / 36
     - ``fc0cc9a``, **older RTL**
   * - ``xbar``
     - 22,007
     - 0
     - 1430.2 / 0.0
     - 39.0 / 0.0
     - 1580.9 / 0.0
     - 25.4 / 0.0
     - 0, 0
     - proved
     - 6 / 212 / 21
     - ``fc0cc9a``, *unit unchanged*
   * - ``csr``
     - 11,454
     - 0
     - 800.2 / 0.0
     - 34.2 / 0.0
     - 1066.1 / 0.0
     - 29.9 / 0.0
     - 0, 0
     - proved
     - 3 / 91 / 11
     - ``12437e8``, **older RTL**
   * - ``stats``
     - 10,414
     - 24
     - 718.9 / 0.0
     - 41.8 / 0.0
     - 1288.8 / 0.0
     - 17.5 / 0.0
     - 0, 0
     - proved
     - 6 / 273 / 23
     - ``fc0cc9a``, *unit unchanged*
   * - ``ecc``
     - 10,810
     - 0
     - 986.4 / 0.0
     - 39.7 / 0.0
     - 1525.0 / 0.0
     - 33.2 / 0.0
     - 0, 0
     - proved
     - 5 / 114 / 10
     - ``fc0cc9a``, *unit unchanged*

Every unit routed with no violation and met setup and hold at both corners.
In the proofs of ``csr``, ``in_slice``, ``out_slice`` and ``stats`` an
unknown value of the reference may take any value in the netlist, because
the RTL reads past an array's end there (``tools/README.rst``). The register
files are placed in back-to-back pairs (``syn/pnr/macro_place.tcl``), because
the router left violations at their pin edges when another macro faced them.
That placement (``syn/pnr/``) was added after ``fc0cc9a``.

Since these runs the layout constraints give the register clock 80 ps of
latency before the clock tree, as the port clock has. With them
``make pnr-units`` laid out ``ecc`` and ``xbar`` again on ``8b7406c``, and
both routed with no violation and were proved equal to their RTL: ``ecc``
with 949.2 / 40.1 ps of setup / hold slack at WC and 1,502.1 / 29.8 ps at
BC, ``xbar`` with 1,404.3 / 53.2 ps and 1,572.4 / 24.4 ps. The other units
have not been laid out on these constraints or on the current RTL.

Netlist checks
--------------

:Measured by: ``make pnr-netlist`` (the netlist steps of ``make pnr``) and
   ``make test``
:Commit: ``11014f0``, **older RTL** (before the input slice's credit,
   record queue and cell RAM stages, the scheduler's second timing round and
   the register, ingress and egress fixes)

``make pnr`` synthesizes the whole layout build once more, flat, for the
simulator, which starts it from unknown values with the PDK's cell models,
the macro models of ``dv/models/`` and no timing. On ``11014f0`` the netlist
has 1,641,535 cells, 375,727 of them flops, and 216 macros, and its
synthesis took 353 s.

.. list-table::
   :header-rows: 1

   * - Run
     - Design
     - Result
     - Wall time (s)
   * - ``netlist_reset`` (``dv/gate/netlist.list``)
     - netlist of the layout build
     - 939 checks passed, none failed: every control output known and
       quiet in reset and in the first cycle after it, and the ``ID`` read
       in that cycle answered
     - 64
   * - ``netlist_top_layout_random`` (``dv/gate/netlist.list``)
     - netlist of the layout build
     - 58,091 checks passed, none failed, 3,000 packets offered and 2,893
       delivered and checked by the scoreboard
     - 978

The flat synthesis times the paths between units, which the unit layouts do
not. Its estimate for the whole netlist meets the clock with 91 ps to spare
on ``11014f0``, where the layout constraints give the register clock the
same 80 ps of latency before the clock tree as the port clock. Synthesis
prints that whole-netlist figure in its log, apart from the summary's
per-module estimate. Before repair, 13,709 endpoints fail, the worst across
units being the scheduler's output match and grant flops into the rows'
crosspoint registers (-199.5 ps). This is not a sign-off figure.

Coverage
--------

:Measured by: ``make coverage`` (``dv/cover/runs.list``), on cores of the
   8-core machine beside the pinned CI run
:Commit: ``79e5119``

Every bench of the run list is built with Verilator 5.052 with line and user
coverage, and the line and branch points of ``rtl/`` are counted after the
exclusions of ``dv/cover/exclusions.txt``. The top-level tests use the
LAYOUT build with memory error injection. The run fails below 90 % of lines
or branches, on a cover point that is not hit, and on any build, run or
report that fails. It passed in 961 s of wall time, with 2,614 s user and
168 s system CPU.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
   * - common
     - 172/173 (99.4 %)
     - 3,306/3,470 (95.3 %)
   * - core
     - 38/38 (100 %)
     - 12/12 (100 %)
   * - csr
     - 471/476 (98.9 %)
     - 1,092/1,112 (98.2 %)
   * - ecc
     - 94/94 (100 %)
     - 232/236 (98.3 %)
   * - egress
     - 374/374 (100 %)
     - 931/938 (99.3 %)
   * - ibuf
     - 1,265/1,278 (99.0 %)
     - 3,299/3,398 (97.1 %)
   * - ingress
     - 271/286 (94.8 %)
     - 692/736 (94.0 %)
   * - obuf
     - 698/698 (100 %)
     - 1,741/1,754 (99.3 %)
   * - route
     - 238/257 (92.6 %)
     - 585/626 (93.5 %)
   * - sched
     - 957/958 (99.9 %)
     - 2,490/2,518 (98.9 %)
   * - stats
     - 230/239 (96.2 %)
     - 661/718 (92.1 %)
   * - xbar
     - 46/46 (100 %)
     - 110/110 (100 %)
   * - all of ``rtl/`` (limit 90 %)
     - 4,854/4,917 (98.7 %)
     - 15,151/15,628 (96.9 %)

Every cover point was hit. Verilator counts a point per parameter
specialization, so a branch on a parameter is counted unhit wherever the
parameter is constant. Those points are kept in the figures.

Formal proofs
-------------

:Measured by: ``make formal JOBS=3`` (``dv/formal/proofs.list``), on three
   cores of the 8-core machine beside two target runs
:Commit: ``79e5119``

.. list-table::
   :header-rows: 1

   * - Run
     - Result
     - Wall time
   * - every proof of the list outside ``long``
     - 60 of 60 passed
     - 269 s

The proofs run at the FORMAL build and are described in
``doc/arch/formal.rst``. The longest were the output buffer capacity step
(147 s), the whole-scheduler admission step and admission (80 s and 79 s),
the queue proof (60 s) and the first-iteration link (55 s). Each step proof
of the capacity sums fails with its planted fault (``python3
dv/formal/plant_fault.py --list dv/formal/step_faults.list`` on
``1139513``: 18 of 18). What is not proved is listed in
``doc/known_issues.rst``.

Mutants
-------

:Measured by: ``make mutants JOBS=2`` (``dv/mutants/mutants.tsv``)
:Commit: ``79e5119``

The mutants are deliberate test bugs, each applied to a copy of the RTL.

.. list-table::
   :header-rows: 1

   * - Rows
     - Limit
     - Measured
   * - 34
     - every mutant killed, proved equivalent or waived with a reason
     - all 30 active rows killed. M014, M019 and M038 are proved
       equivalent (M014 and M038 proved again on their current lines with
       ``dv/mutants/equiv/run_equiv.py`` on ``1db8062``), and M032 is waived
       with its reason

CI run time
-----------

:Measured by: ``.ci/run`` on a fresh clone with an empty ``HOME``, pinned to
   two cores with ``taskset -c 0,1`` (so ``make ci`` ran with two jobs)
:Commit: ``55ad7ce``

Every other job of the machine was moved to its other six cores for the run,
where two radix-64 target runs and some synthesis and proof jobs ran beside
it. The step times are taken from the times at which each step's build
folder was made.

.. list-table::
   :header-rows: 1

   * - Step
     - Result
     - Wall time
   * - package install, ``make checks`` (lint and synthesis lint)
     - pass
     - 5 min 23 s
   * - ``make test``
     - 99 required rows passed, the known-issue row failed as listed
     - 46 min 14 s
   * - ``make coverage``
     - pass
     - 24 min 26 s
   * - ``make formal``
     - pass
     - 6 min 40 s
   * - ``make mutants``
     - pass
     - 39 s
   * - the whole run
     - pass
     - 83 min 52 s (9,244 s user and 361 s system CPU)

The run is over the 60-minute limit on two cores (``doc/known_issues.rst``).

Protocol models
---------------

:Measured by: ``make model THREADS=2`` (``dv/model``)
:Commit: ``6ba460e``

.. list-table::
   :header-rows: 1

   * - Model
     - Result
     - States
     - Time (s), two threads
   * - Scheduler pipeline, full traffic without the flush
       (``gr_sched_pipe``, registered accepts and free records, three
       iterations)
     - no error
     - 587,174
     - 79
   * - Scheduler pipeline, a flush with one packet from input 1
       (``gr_sched_pipe_flush``)
     - no error
     - 227,424
     - 22
   * - Messages (``gr_msg``)
     - no error, liveness holds
     - 1,353,721
     - 239

The whole target took 9 min 8 s. With the flush's clear of the input
register left out (``FLUSH_CLEAR`` 0), the flush run fails its
admission-count invariant after 27,382 states.
