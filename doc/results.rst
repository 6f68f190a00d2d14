Measured results
================

Every figure below was measured on this design and names the make target
(and the row of ``dv/tests.list`` or ``dv/targets.list``) that measured it.
Targets are the specification's limits. The radix-64 target runs
(``make targets``) use the full build with a 256-cycle link credit round trip
and the setups of the specification. They take up to 40 minutes each on this
machine, so each gives the commit it ran on. The same tests run in CI at
radix 8 (the R8 build, full 512-bit beats and full buffers) on every commit.

Targets at radix 64
-------------------

The six target runs were made again on commit ``29d0514``, after this
version's timing changes of the scheduler's admission, the slices and the
statistics unit, three at a time with seed 1. The figures below are from
those runs. The earlier runs on ``5a6f0a6`` and ``eaefc88`` gave the same
figures, except where the table gives both.

.. list-table::
   :header-rows: 1

   * - Target
     - Limit
     - Measured
     - Commit
     - Measured by
   * - Idle-switch latency, 64-byte packet, port to port
     - at most 32 cycles
     - 28 cycles for each of four port pairs
     - ``29d0514``, and every commit at 1 and 3 iterations
     - ``make targets`` (``target_latency``), ``make test``
       (``top_latency_full``, ``top_latency_full_i3``)
   * - Throughput, uniform Bernoulli 64-byte packets on all 64 ports at 95 %
       of 100 Gb/s, 3 iterations, 200,000 cycles after 20,000 of warm-up
     - at least 99.5 % delivered, no drops
     - 3,769,320 packets delivered in the window against 3,769,281 offered in
       it (ratio 1.000), no drops
     - ``29d0514``
     - ``make targets`` (``target_throughput``)
   * - Class fairness, 32 inputs saturate one output in four classes with
       quanta 8:4:2:1, 200,000 cycles
     - byte shares within 3 % of the weights
     - 0.533, 0.267, 0.133, 0.067 against 0.533, 0.267, 0.133, 0.067
     - ``29d0514``
     - ``make targets`` (``target_fairness_classes``)
   * - Per-input fairness, 32 inputs saturate one output in one class,
       100,000 slots
     - each share within 10 % of 1/32
     - every share 1.000 of 1/32, 62,008 packets in the window
     - ``29d0514``
     - ``make targets`` (``target_fairness_inputs``)
   * - Isolation, 32 inputs offer class 1 at 40 % to one output while class 0
       runs uniform at 50 % to the other outputs, latency from the offer
     - class 0 99th percentile within 1.2 times its value without the hotspot
     - 43 cycles with the hotspot, 42 without (1.024), over 992,914 class 0
       packets in each run. Inside the core, 36 and 36 cycles.
     - ``29d0514``
     - ``make targets`` (``target_isolation``)
   * - All 64 inputs converge on one output in all four classes at once
     - every input and class served, output at line rate, no loss
     - all 256 input and class pairs served, output at 1.000 of 100 Gb/s,
       37,224 packets accepted and every one delivered (37,248 on
       ``eaefc88``)
     - ``29d0514``
     - ``make targets`` (``target_converge``)

Four of the runs were made again on commit ``12437e8``, whose RTL adds the
ingress port enable, the input buffer's cause order, fence interrupt pulse
and credit debt, and the egress's idle-class clear and link-loss marks, one
at a time or beside one another with seed 1. All four passed with the
figures below. The throughput and isolation runs were not made again, so
their figures are from ``29d0514``. The current RTL (``750b140``) adds the
input buffer's drop of a cell that finds no free address to ``12437e8``, and
no target run was made on it.

.. list-table::
   :header-rows: 1

   * - Target
     - Measured on ``12437e8``
     - Run time (s)
   * - Idle-switch latency
     - 28 cycles for each of four port pairs
     - 112
   * - Class fairness
     - 0.533, 0.267, 0.133, 0.067, 46,229 packets accepted and every one
       delivered
     - 4,290
   * - Per-input fairness
     - every share 1.000 of 1/32, 82,100 packets accepted and every one
       delivered
     - 3,472
   * - Convergence
     - every input and class served, output at 1.000 of 100 Gb/s, 37,296
       packets accepted and every one delivered
     - 3,174

Every run checks each accepted packet out intact and in order and reads the
drop counters, and none counted a drop. After their drains the five load runs
find every partner VC holding exactly its reserve of input credits and every
output VC left with ``RELEASE.keep`` credits.

The isolation setup counts class 0 latency from the moment a packet is
offered to the link partner, so the wait for credits and for the input link
counts. The hotspot inputs offer class 1 at 40 % beside the 50 % of class 0,
so their own links are not oversubscribed. The link partners serve the
classes in ``CLASS_STRICT`` first, as the sending switch's egress does.

When the window of a saturating run ends, the link partners stop offering
and take back what they have not started to send. Those packets never
reached the core, so the drain empties only the core and the links. Every
64 cycles the drain asks whether any accepted packet is still owed, with a
scan that stops at the first one. It used to evaluate every undelivered
packet against the reference model at each of those checks. The earlier
runs of these three targets (on ``577065b``) had not ended after 75 to 100
minutes, and on ``5a6f0a6`` they took 29 to 37 minutes. A short run at radix
64 showed about 200 cycles per second both in the window and in the drain,
so the drain length is set by what the input buffers hold. The drain of the
convergence run is still about five times its window, because 64 input
buffers empty through one 100 Gb/s output.

The run times on ``5a6f0a6`` are below.

.. list-table::
   :header-rows: 1

   * - Run
     - Cycles
     - Wall time (s)
     - Window, cycles per second
     - Drain, cycles and seconds
   * - ``target_throughput``
     - 223,425
     - 2,034
     - 112 (220,000 cycles in 1,959 s)
     - 634 in 2
   * - ``target_fairness_inputs``
     - 268,055
     - 2,209
     - 125 (220,000 cycles in 1,749 s)
     - 45,264 in 280
   * - ``target_fairness_classes``
     - 322,414
     - 1,576
     - 216 (220,279 cycles in 1,018 s)
     - 99,344 in 507
   * - ``target_isolation``
     - 274,247
     - 1,950
     - 166 without the hotspot and 126 with it (120,000 cycles each)
     - 464 in 1 and 30,992 in 168
   * - ``target_converge``
     - 261,214
     - 1,738
     - 97 (42,000 cycles in 429 s)
     - 216,144 in 1,218

On ``29d0514`` the load runs took 2,556 s (convergence) to 3,694 s (class
fairness) and the latency run 80 s, three at a time on a machine running
synthesis, layout and coverage jobs beside them, with windows at 61 to 87
cycles per second.

On ``5a6f0a6`` ``target_latency`` took 76 s. The runs shared the machine's 8 cores with
other builds and tests, at load averages of 13 to 34. The first isolation and
convergence runs met two large lint jobs and were stopped by the kernel for
lack of memory, and were started again. Each full-size run holds 4 to 6 GB.

On ``eaefc88`` the load runs took 817 s (class fairness) to 2,311 s
(throughput) and the latency run 32 s, on a machine that grew quieter towards
the end, and the first isolation run
was again stopped for lack of memory and started again.

Targets at radix 8
------------------

These rows are from the test list on commit ``5a6f0a6``, seed 1.

.. list-table::
   :header-rows: 1

   * - Target
     - Limit
     - Measured
     - Measured by
   * - Throughput, 8 ports, 95 % load, 200,000 cycles
     - at least 99.5 % delivered, no drops
     - 471,374 of 471,390 offered in the window delivered (99.997 %), no
       drops
     - ``make test`` (``top_throughput``)
   * - Per-input fairness, 7 inputs on one output
     - within 10 % of 1/7
     - every share 1.000 of 1/7
     - ``make test`` (``top_fairness_inputs``)
   * - Class fairness 8:4:2:1, 7 inputs
     - within 3 %
     - 0.533, 0.267, 0.133, 0.067
     - ``make test`` (``top_fairness_classes``)
   * - Isolation, 7-input class 1 hotspot at 40 %, latency from the offer
     - within 1.2 times
     - 43 cycles with the hotspot, 42 without (1.024)
     - ``make test`` (``top_isolation``)
   * - All 8 inputs on one output in four classes
     - every input and class served, line rate
     - output at 1.000 of 100 Gb/s, every pair served
     - ``make test`` (``top_converge``)
   * - A lone packet beside a 6-input hotspot at 3 iterations
     - within the scheduling bound (1,157 slots) and the idle-switch path,
       2,370 cycles in all
     - 34 cycles at worst over 8 packets
     - ``make test`` (``top_lone``)

Checks
------

.. list-table::
   :header-rows: 1

   * - Check
     - Result
     - Measured by
   * - Lint, Verilator ``-Wall``: layout build, whole core at radix 16,
       full-size slices, crossbar, register file, statistics and error
       collection
     - clean, every waiver with a reason in the ``.vlt`` files
     - ``make lint``
   * - Lint, slang: full and layout builds
     - clean
     - ``make lint``
   * - Synthesis lint (latches, loops, undriven and multiply driven nets):
       full and layout builds
     - clean, with ten warnings of array reads whose index is wider than
       the array (``doc/known_issues.rst``)
     - ``make elab``
   * - Unit and top-level tests
     - on commit ``750b140``: 94 passed, 0 failed, none with the status
       known-issue
     - ``make test``
   * - Long tests (Verilator builds and slow full-size runs)
     - on commit ``f7207a8``: 14 of the 15 passed, ``top_random_vl`` still
       building after 45 minutes when these results were written
     - ``make test-long``
   * - Mutants: 34 rows (30 drawn first, two whose lines are gone removed,
       six drawn for the egress, statistics and error collection units)
     - on commit ``750b140``: all 30 active rows killed (M011 now by
       ``ibuf_no_address``), M014, M019 and M038 proved equivalent, M032
       waived with its reason
     - ``make mutants``
   * - Whole CI run (lint, test, elab, coverage, formal, mutants), empty
       ``HOME``
     - passed on a fresh clone of ``a0f368a`` (RTL of ``750b140``) pinned to
       three cores of a shared machine, in 44 min 40 s of wall time and
       6,735 s of CPU: 96 tests passed, coverage 98.5 % of lines and 97.3 %
       of branches with every cover point hit (2,845 s of CPU), 34 proofs,
       30 mutants killed. Before coverage and formal joined, it passed in
       1,253 s on ``c43b478`` and 1,022 s on ``f7207a8``
     - ``.ci/run``
   * - Protocol model of the scheduler pipeline
     - no error, 5,699,628 states (with the iteration count taken a slot
       late; the model has no classes)
     - ``make model``
   * - Protocol model of the messages
     - no error, liveness holds, 1,353,721 states (run before this round)
     - ``make model``

CI run time
-----------

We ran each step of ``make ci`` from a fresh clone with an empty ``HOME``,
pinned to two cores with ``taskset -c`` and with ``JOBS=2``, once on
``49e602c`` (before) and for the changed steps on ``9b25d0e`` (after).
Other jobs kept the machine's 8 cores at load averages of 35 to 78, so the
wall times are several times what two cores of a machine's own would take.
The processor time (user and system time of the step and of every process
it waited for) is the figure to compare, but it grows with that load too.
A warm ``top_smoke`` run took 12.6 s of processor time at a load of about
60, where 5.0 to 5.5 s were measured earlier on a lightly loaded machine.
The last column halves the processor time of the steps that keep both
cores busy, so it is an upper bound.

.. list-table::
   :header-rows: 1

   * - Step
     - Commit
     - Result
     - Wall (s)
     - Processor (s)
     - Load, start and end
     - Two cores, estimate (s)
   * - ``make lint``
     - ``49e602c``
     - pass
     - 342
     - 455
     - 0.0 and 34.9
     - 327
   * - ``make test``
     - ``49e602c``
     - 95 passed, ``top_pacing`` at its 900 s limit
     - 5,377
     - 3,307
     - 34.9 and 56.7
     - 1,654
   * - ``make elab``
     - ``49e602c``
     - pass
     - 711
     - 74
     - 68.3 and 50.3
     - 74
   * - ``make coverage``
     - ``49e602c``
     - top-level build stopped at its 1,800 s limit
     - 2,026
     - 1,503 without the top level
     - 66.1 and 68.3
     - about 1,500 with the top level's earlier 1,496 s
   * - ``make formal``
     - ``49e602c``
     - 34 passed
     - 1,347
     - 385
     - 50.3 and 78.1
     - 193
   * - ``make mutants``
     - ``49e602c``
     - 30 killed
     - 311
     - 83
     - 56.7 and 53.7
     - 42
   * - ``make coverage``
     - ``9b25d0e``
     - pass, 98.9 % of lines, 97.1 % of branches, every cover point hit
     - 2,146
     - 2,613
     - 67.3 and 41.8
     - 1,307

The other steps were not run again on ``9b25d0e``. ``make checks`` runs
the jobs of ``make lint`` and ``make elab`` in one pool, so it is bounded by
the radix-16 lint (327 s), beside 202 s of the other jobs. It was not
timed, because the radix-16 lint (5.7 GB) and the full build's synthesis
lint (4.1 GB) then run together and the machine had 7 GB free.
``make test`` drops the eight ``top_corner_*`` rows, 161 s of the 3,307.
``make formal`` and ``make mutants`` are unchanged. The sum of the
estimates is about 63 minutes before and 57 after, so CI stays inside the
60-minute limit only by a few minutes and far above the aim of 30.

The coverage run on ``9b25d0e`` had every time limit of its run list raised
fourfold for the load, and its top-level build took 1,664 s of wall time,
inside the 1,800 s of the list. Each unit bench build after the first took
about 20 s less processor time (``cov_csr`` 71 s against 97 s), and the
main test process of the top-level bench took 20.9 s to compile at ``-O0``
against 107.5 s at ``-O1`` (that file compiled alone from the build's
makefile). The twelve top-level runs took 319 s. The slowest tests of
``make test`` took 251 s (``top_latency_full``, limit 1,800 s) and 253 s
(``top_pacing``, limit 900 s, run alone after its time-out), so the limits
hold on two cores of a machine's own.

Simulation speed
----------------

.. list-table::
   :header-rows: 1

   * - Simulator
     - Build
     - Cycles per second
     - Measured by
   * - the team's simulator
     - full (radix 64), 95 % uniform load
     - 112, three runs at a time at load averages of 13 to 34
     - ``make targets`` (``target_throughput`` on ``5a6f0a6``)
   * - the team's simulator
     - full (radix 64), saturated hot output and drains
     - 97 to 216 in the target windows and about 200 in the drains, three
       runs at a time at load averages of 13 to 34
     - ``make targets`` (the other target runs on ``5a6f0a6``)
   * - the team's simulator
     - full (radix 64), light load
     - 97, with the test list running on six cores
     - ``make test`` (``top_speed_full``)

Verilator cannot build the full-size top-level testbench in 24 GB of memory.

Synthesis
---------

Every distinct unit of the full build (radix 64) is synthesized once at full
parameters by ``make synth`` on ASAP7 RVT cells at the slow corner, against a
2,083 ps clock (480 MHz). Each unit's ports get a fifth of the period for the
logic outside it. Arrays over 4,096 bits are placed on the ASAP7 macros. The
synthesis notes in ``syn/`` give the constraints, the memory mapping and how
the units make up the core.

The figures are for the RTL of commit ``29d0514``, the commit of the radix-64
target runs above. Nine units come from one ``make synth`` run on that
commit. The two largest units need 6 and 10 GB and could not run beside the
target runs in the machine's memory, so their rows are from earlier runs on
commits whose RTL of those units, configuration package and constraints are
the same as on ``29d0514`` (only comments of ``syn/gr_unit.sdc`` differ):
``sched`` from ``make synth ONLY='^sched'`` on ``7c8a6b4``, and ``xbar`` from
``make synth ONLY='^(out_slice|xbar_out|xbar)$'`` on ``a8ae0b3``. Every run
was made on a machine that was running other jobs, which changes the run
times but not the netlists.

Two slacks are given. The worst slack is from static timing with ideal clocks
and wires estimated by fan-out, before any repair. The estimate slack is
synthesis's own estimate of the layout, with the wires, clock tree, buffers and
sizes that repair will add. A unit that fails both needs a change in the RTL.

.. list-table::
   :header-rows: 1

   * - Unit
     - Copies
     - Worst slack (ps)
     - Estimate slack (ps)
     - Failing endpoints
     - Cells
     - Area (um²)
     - Flops
     - Macros
     - Run time (s)
     - Peak memory (MB)
   * - ``in_slice``
     - 64
     - -143.9
     - 3.4
     - 590
     - 133,698
     - 90,176
     - 20,999
     - 82
     - 171
     - 586
   * - ``out_slice``
     - 64
     - 51.0
     - 4.5
     - 0
     - 56,199
     - 43,723
     - 11,637
     - 38
     - 49
     - 320
   * - ``sched_row``
     - 64
     - 125.8
     - 70.8
     - 0
     - 315,496
     - 35,376
     - 17,141
     - 0
     - 102
     - 647
   * - ``sched_out``
     - 64
     - -123.6
     - 21.5
     - 42
     - 21,653
     - 2,420
     - 1,037
     - 0
     - 26
     - 186
   * - ``sched_glue``
     - 1
     - 1,126.6
     - 341.7
     - 0
     - 4,896
     - 984
     - 2,286
     - 0
     - 128
     - 1,397
   * - ``sched``
     - 1
     - -241.2
     - -34.6
     - 22,912
     - 20,826,006
     - 2,372,577
     - 1,165,678
     - 0
     - 555
     - 10,167
   * - ``xbar``
     - 1
     - 794.3
     - 185.1
     - 0
     - 1,317,472
     - 199,212
     - 107,264
     - 0
     - 338
     - 5,870
   * - ``xbar_out``
     - 64
     - 720.7
     - 615.0
     - 0
     - 16,926
     - 2,494
     - 554
     - 0
     - 13
     - 238
   * - ``csr``
     - 1
     - 444.0
     - 449.2
     - 0
     - 27,355
     - 4,661
     - 6,324
     - 0
     - 16
     - 186
   * - ``stats``
     - 1
     - 378.6
     - 172.9
     - 0
     - 52,065
     - 21,750
     - 5,038
     - 192
     - 29
     - 261
   * - ``ecc``
     - 1
     - 55.2
     - 7.0
     - 0
     - 23,389
     - 4,412
     - 4,748
     - 4
     - 13
     - 186

``sched`` contains ``sched_row``, ``sched_out`` and ``sched_glue``, and
``xbar`` contains ``xbar_out``. The core (``in_slice``, ``out_slice``,
``sched``, ``xbar``, ``csr``, ``stats`` and ``ecc`` with their copies) comes to
34.4 M cells, 3.38 M flops, 7,876 macros and 11.2 mm² of cell and macro area.
The flop count is well over twice the 1.3 M of the first estimate. The slices
hold 2.09 M of it, among them about 1,050 flops of read hold behind each
slice's cell RAM macros, 4,502 flops of route tables in each input slice and
a 4,083-flop output FIFO in each egress. The scheduler holds 1.17 M. The
statistics counters take 5,038 flops and 192 register file macros. On
``f7207a8`` they took 160,432 flops, because every counter RAM was under the
4,096-bit macro limit, and the core came to 34.4 M cells and 3.48 M flops.
The architecture note lists the large flop groups and why each is in flops.

Every unit but the whole scheduler meets synthesis's layout estimate. The
whole scheduler fails by both figures (-241 ps before repair, -35 ps in the
estimate), from -289 ps and -99 ps on ``f7207a8``. Its row unit meets the
clock and its output unit meets the estimate on their own. In the whole
scheduler the failing paths are those that cross the die between the units:
the fold of the accepts from the crosspoints into the free shared pool and
the admission counts of every output, the ``ob_free`` records into the free
shared pool, the engine room flops of an output into its grant registers,
and the accept cycle from the crosspoints' lone flags through the claim
check and the accept arbiters of a row into the search starts and pointers
of the outputs. The room check of every VC and rank, the rank select and the
sum of the shared parts are gone from them. The output unit fails before
repair on the grant arbiters and on the free shared pool update. The input
slice fails only before repair (next section). The output slice, the
crossbar, the statistics unit, the register file and the memory error unit
meet the clock by both figures.

On commit ``12437e8``, whose RTL adds the port enable at the ingress, the
cause order and fence interrupt pulse of the input buffer, the credit debt,
and the egress's idle-class clear and link-loss marks, we ran ``make synth``
again for every unit except ``sched`` and ``xbar``, whose RTL is unchanged
from ``29d0514``. The figures are below. The output slice and the statistics,
register file and memory error units meet both figures. The input slice
meets the estimate by more (+16.6 ps) and misses by more before repair
(-316.0 ps on 181 endpoints), on the same record queue read into the
announce stage's VOQ flags that had 447 ps of slack with pin loads only
(next section), and on a new group from the flush port into the fence
interrupt pulse (-158.4 ps).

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
   * - ``in_slice``
     - 64
     - -316.0
     - 16.6
     - 181
     - 134,741
     - 21,024
     - 82
   * - ``out_slice``
     - 64
     - 1.4
     - 8.0
     - 0
     - 56,021
     - 11,645
     - 38
   * - ``sched_row``
     - 64
     - 125.8
     - 70.8
     - 0
     - 315,496
     - 17,141
     - 0
   * - ``sched_out``
     - 64
     - -123.6
     - 21.5
     - 42
     - 21,653
     - 1,037
     - 0
   * - ``sched_glue``
     - 1
     - 1,126.6
     - 341.7
     - 0
     - 4,896
     - 2,286
     - 0
   * - ``xbar_out``
     - 64
     - 720.7
     - 615.0
     - 0
     - 16,926
     - 554
     - 0
   * - ``csr``
     - 1
     - 452.0
     - 436.4
     - 0
     - 27,272
     - 6,324
     - 0
   * - ``stats``
     - 1
     - 378.6
     - 172.9
     - 0
     - 52,065
     - 5,038
     - 192
   * - ``ecc``
     - 1
     - 55.2
     - 7.0
     - 0
     - 23,389
     - 4,748
     - 4

On ``750b140``, which adds the input buffer's handling of a cell that finds
no free address, the input slice gives -233.5 ps before repair on 123
endpoints and +23.9 ps in the estimate, with 134,789 cells and 21,251
flops (``make synth ONLY='^in_slice$'``). Its worst group now runs from the
free list macro through the error decode into the cell RAM macros' enable
(20 endpoints), whose one net drives 25 macros without a buffer.

The worst groups of the scheduler units are below. A group is one start
register (or port) and one end register, with bit indexes removed.

.. list-table::
   :header-rows: 1

   * - Unit
     - Start
     - End
     - Slack (ps)
     - Endpoints
     - Logic on the path
   * - ``sched``
     - ``accept_vc_q``, ``voq_q`` (every ``gr_sched_xpoint``)
     - ``u_admit.free_pool_q``, ``u_admit.count_q`` (the output of the
       crosspoint's column)
     - -241, -227, -184, -182
     - 38, 19, 217, 2,932
     - fold of an accept to the output across the die, OR over 64 inputs,
       reserve left of the VC, pool and count update
   * - ``sched``
     - port ``ob_free``
     - ``u_admit.free_pool_q`` (every ``gr_sched_out``)
     - -215
     - 842
     - shared part and reserve left of the freed VC, pool update
   * - ``sched``
     - ``u_admit.room`` (every ``gr_sched_out``)
     - ``grant_next_q``, ``grant_index_q`` (same ``gr_sched_out``)
     - -205, -201
     - 1,152, 1,152
     - room select by VC, grant arbiters over 64 inputs, class select
   * - ``sched``
     - ``lone_q`` (every ``gr_sched_row``)
     - ``search_start_q``, ``grant_pointer_q`` (every ``gr_sched_out``)
     - -202, -200
     - 4,602, 1,534
     - claim order, claim check and accept arbiters of a row, then the accept
       across the die into the pointer and search start of the outputs
   * - ``sched_out``
     - port ``req_vc_offset``
     - ``grant_next_q``, ``grant_index_q``
     - -124, -102
     - 14, 17
     - room select, grant arbiters over 64 inputs, class select
   * - ``sched_out``
     - port ``free_vc``
     - ``u_admit.free_pool_q``
     - -70
     - 10
     - shared part and reserve left of the freed VC, pool update

Input slice before repair
~~~~~~~~~~~~~~~~~~~~~~~~~

On ``29d0514`` the input slice is 144 ps short before repair on 590
endpoints and meets the layout estimate by 3.4 ps. Synthesis gives spare
time back as area until its estimate is near zero, so the figure before
repair moves between runs (from -155 to -480 ps over twelve runs while the
slice was being changed). The groups below are those of the run on
``4d240b6`` (-195 ps, +2.2 ps, 471 endpoints in 23 groups), which was timed
by hand as well. To tell logic depth from load, we timed the netlist of that run by hand
with OpenSTA (no make target), with the same constraints and cells and with
pin loads only, so without the wire load that synthesis estimates per sink.
Every group then has 216 to 565 ps of slack, so the logic fits the period with
a margin and the shortfall is the wire load on cells sized for area. That is
what layout repair resizes and buffers, and what the estimate slack counts.
Only a layout run can confirm it, and the input slice's layout has not
closed (Layout).

.. list-table::
   :header-rows: 1

   * - Start
     - End
     - Slack (ps)
     - Endpoints
     - Slack with pin loads only (ps)
     - Logic on the path
   * - ``u_credit.used_q``
     - ``u_credit.over_q``
     - -195.0
     - 42
     - 275.5
     - shared room compare and top-up decision, candidate select
   * - ``u_enq.u_rec_fifo.head_q``
     - ``u_announce.rec_announced_q``
     - -155.5
     - 2
     - 447.5
     - record queue read, lookup of the record's VOQ flags
   * - ``u_announce.ptr_port_q``
     - ``u_announce.ptr_index_q``
     - -134.7
     - 2
     - 389.5
     - pointer port select, search over 64 ports, next pointer select
   * - ``u_credit.used_q``
     - ``u_credit.owed_q``
     - -133.5
     - 22
     - 320.2
     - grant decision into the owed count
   * - ``u_announce.ptr_port_q``
     - ``u_announce.ptr_voq_q``
     - -126.6
     - 3
     - 394.1
     - as for ``ptr_index_q``
   * - ``u_enq.u_rec_fifo.head_q``
     - ``u_announce.rec_pending_q``
     - -104.1
     - 1
     - 507.1
     - as for ``rec_announced_q``
   * - ``u_announce.ptr_port_q``
     - ``u_announce.vc_ptr_q``
     - -89.5
     - 4
     - 373.3
     - as for ``ptr_index_q``
   * - ``u_link_ram.scrub_check_q``
     - ``u_deq.u_head_ram.bypass_q``
     - -76.7
     - 37
     - 344.6
     - link word decode, new head word, head word encode
   * - ``u_credit.used_q``
     - ``u_credit.used_q``
     - -75.5
     - 19
     - 324.3
     - as for ``over_q``
   * - ``u_credit.over_q``
     - ``u_credit.over_q``
     - -68.4
     - 2
     - 353.9
     - as for ``used_q``
   * - ``u_account.scan_port_q``
     - ``u_account.target_voq_q``
     - -61.9
     - 10
     - 426.7
     - scan lookup of fence, filler and announced state
   * - ``u_enq.hold_cell_q``
     - cell RAM macro data
     - -53.1
     - 8
     - 216.4
     - cell word to every cell RAM macro
   * - ``u_account.scan_port_q``
     - ``u_account.target_vc_q``
     - -49.1
     - 3
     - 424.6
     - as for ``target_voq_q``
   * - ``u_account.scan_port_q``
     - ``u_account.target_walked_q``
     - -48.1
     - 1
     - 443.9
     - as for ``target_voq_q``
   * - ``u_link_ram.scrub_check_q``
     - head RAM macro data
     - -43.0
     - 288
     - 373.0
     - as for ``u_head_ram.bypass_q``
   * - ``u_free.u_log_ram.scrub_check_q``
     - ``u_credit.used_q``
     - -39.0
     - 6
     - 398.0
     - arrival log decode, lost entry into the credit counts
   * - ``u_account.scan_port_q``
     - ``u_account.target_flush_q``
     - -36.4
     - 1
     - 454.0
     - as for ``target_voq_q``
   * - ``u_free.flush_port_q``
     - ``u_free.flush_vc_q``
     - -26.6
     - 3
     - 351.5
     - flush query step
   * - ``u_enq.u_rec_fifo.head_q``
     - ``u_free.job_push_data_q``
     - -18.4
     - 13
     - 543.4
     - record drop decision
   * - ``u_account.u_count_ram`` read hold
     - ``u_account.hand_cells_q``
     - -13.9
     - 1
     - 423.7
     - count word decode, cells kept by the walk
   * - ``u_free.u_log_ram.scrub_check_q``
     - ``u_account.held_q``
     - -9.4
     - 1
     - 392.7
     - as for ``u_credit.used_q``
   * - ``u_enq.u_rec_fifo.head_q``
     - ``u_enq.drop``
     - -8.7
     - 1
     - 520.5
     - as for ``job_push_data_q``
   * - ``u_route.draw_byte_q``
     - ``u_route.draw_index_q``
     - -6.2
     - 1
     - 564.5
     - UGAL draw index

Of the two groups that failed on ``f7207a8``, the announce pick into its first
stage now meets the clock before repair, and its pointer update is the group
at -134.7 ps above. The link record no longer reaches the head RAM
write data: the head word is steered by the registered link valid and the
late conditions reach only the enable. The head RAM data group above runs
from the link RAM read of a dequeue instead.

We synthesized the input slice once on the starting commit ``89181a0``
(-309.6 ps before repair, 28.8 ps estimate) and twelve times during these
changes. Over the twelve, the estimate slack stayed between 0.6 and 18.1 ps,
while the worst slack before repair ranged from -155 to -480 ps and the worst groups moved between
unrelated paths from run to run, among them the slot phase flop into the free
list count through one unsized inverter on 43 pins. The best run, on
``850d528``, gave -154.7 ps before repair on 105 endpoints.

Layout
------

``make pnr`` lays out the layout build (radix 8, 128-bit beats, 256-cell
buffers) on ASAP7 at 2,083 ps (480 MHz), unit by unit, because the whole
build synthesizes to about 1.7 million cells. The layout notes in ``syn/``
give the units, the constraints and the flow. Sign-off is at the slow
(``WC``) and fast (``BC``) corners on extracted wires. Slacks are in ps, and
the totals are the sums of negative slack.

Every row below was made by ``make pnr PNR_UNITS=UNIT`` from an empty unit
folder, one unit per run and at most two runs at once, on two cores each
beside other jobs. The last column gives the commit whose RTL was laid
out. The RTL frozen for this version is ``12437e8``. Its changes touch the
ingress, the input buffer, the egress and the register file, so
``in_slice``, ``out_slice`` and ``csr`` were laid out again on it. The other
five units have the same RTL on ``fc0cc9a`` and ``12437e8``. The input
slice was laid out once more on ``750b140``, which adds the input buffer's
drop of a cell that finds no free address. On ``12437e8`` it had routed
clean with 322.0 ps of setup slack at WC (129,285 cells). Run times
are wall times on that shared machine, and they vary between runs of the
same unit (the flow of ``sched_out`` took 85 s in one run and 294 s in the
next).

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Area (um²)
     - Macros
     - Setup WC, worst / total
     - Hold WC, worst / total
     - Setup BC, worst / total
     - Hold BC, worst / total
     - Unrouted nets
     - Routing violations
     - Equivalence
     - Run time (s), synthesis / flow / proof
     - RTL of
   * - ``in_slice``
     - 120,657
     - 26,328
     - 18
     - 344.2 / 0.0
     - 48.8 / 0.0
     - 1021.6 / 0.0
     - 20.5 / 0.0
     - 0
     - 0
     - proved
     - 42 / 335 / 187
     - ``750b140``
   * - ``out_slice``
     - 82,396
     - 17,648
     - 4
     - 566.8 / 0.0
     - 41.1 / 0.0
     - 1046.9 / 0.0
     - 14.3 / 0.0
     - 0
     - 0
     - proved
     - 38 / 332 / 102
     - ``12437e8``
   * - ``sched_row``
     - 42,309
     - 3,930
     - 0
     - 308.2 / 0.0
     - 63.3 / 0.0
     - 797.8 / 0.0
     - 32.5 / 0.0
     - 0
     - 0
     - proved
     - 85 / 641 / 89
     - ``fc0cc9a``
   * - ``sched_out``
     - 8,233
     - 823
     - 0
     - 355.4 / 0.0
     - 32.7 / 0.0
     - 1001.3 / 0.0
     - 33.1 / 0.0
     - 0
     - 0
     - proved
     - 14 / 294 / 36
     - ``fc0cc9a``
   * - ``xbar``
     - 22,007
     - 2,620
     - 0
     - 1430.2 / 0.0
     - 39.0 / 0.0
     - 1580.9 / 0.0
     - 25.4 / 0.0
     - 0
     - 0
     - proved
     - 6 / 212 / 21
     - ``fc0cc9a``
   * - ``csr``
     - 11,454
     - 1,516
     - 0
     - 800.2 / 0.0
     - 34.2 / 0.0
     - 1066.1 / 0.0
     - 29.9 / 0.0
     - 0
     - 0
     - proved
     - 3 / 91 / 11
     - ``12437e8``
   * - ``stats``
     - 10,414
     - 3,530
     - 24
     - 718.9 / 0.0
     - 41.8 / 0.0
     - 1288.8 / 0.0
     - 17.5 / 0.0
     - 0
     - 0
     - proved
     - 6 / 273 / 23
     - ``fc0cc9a``
   * - ``ecc``
     - 10,810
     - 1,580
     - 0
     - 986.4 / 0.0
     - 39.7 / 0.0
     - 1525.0 / 0.0
     - 33.2 / 0.0
     - 0
     - 0
     - proved
     - 5 / 114 / 10
     - ``fc0cc9a``

Every unit routed with no violation, met setup and hold at both corners,
and its routed netlist was proved equal to its RTL. In the proofs of
``csr``, ``in_slice``, ``out_slice`` and ``stats`` an unknown value of the
reference may take any value in the netlist, because the RTL reads past an
array's end there, which synthesis warns of (``tools/README.rst``).

Input slice
~~~~~~~~~~~

The input slice holds sixteen ``fakeregfile_128x64`` macros and two
``fakeram7_256x256``. Its first three runs left routing violations, nearly
all at the pin edges of the register files, and the final report refused to
extract the wires, so they gave no sign-off figures. The fourth run placed
the register files in back-to-back pairs (``syn/pnr/macro_place.tcl``) and
routed clean, and so did the fifth, on the frozen RTL.

.. list-table::
   :header-rows: 1

   * - Run
     - RTL
     - Settings
     - Routing violations
     - Flow time (s)
   * - first
     - ``89181a0``
     - ``f2479a2`` (2 um halo, 40 % utilization, ports on the clock's
       source)
     - 1,032 (434 metal spacing, 207 end-of-line spacing, 173 end-of-line
       keep-out, 134 shorts, others)
     - 842
   * - second
     - ``89181a0``
     - ``a743f0c`` (6 um halo, 35 % utilization, virtual port clock)
     - 1,194 (466 metal spacing, 260 shorts, 245 end-of-line keep-out, 104
       end-of-line spacing, others)
     - 414
   * - third
     - ``fc0cc9a``
     - as the second
     - 510 (230 metal spacing, 129 end-of-line spacing, 71 end-of-line
       keep-out, 64 corner spacing, others), all within 1 um of a
       register-file pin edge
     - 779
   * - fourth
     - ``fc0cc9a``
     - as the second, register files placed in pairs
     - 0
     - 891
   * - fifth
     - ``12437e8``
     - as the fourth
     - 0
     - 689

In the third run the macro placer had set each register file's pin edge 7
to 13 um from another macro, and the two link-list macros faced each other
pin edge to pin edge. That pair alone held 392 of the 510 violations. The
register file has 210 pins on M4 along one 33.6 um edge, and its M4 power
stripes end 48 nm inside that edge, so a wire that runs past a pin into the
macro breaks the wide-metal spacing to the stripe ends. We reproduced this
with a hand-written netlist of two register files and 416 buffers, which is
not kept in the project. With the pin edges facing each other 12.5 um apart
the router left 827 violations, and with an M4 blockage over the open
strip at each pin edge it left 1,172. With the pin edges facing open core,
as the placement hook sets them, four register files routed with none.

The crossbar's run with the first settings ended with hold misses of
-131 ps (slow corner) and -78 ps (fast corner), totals of -23,606 ps and
-14,228 ps, on 1,421 inputs, after hold repair reached its buffer limit.
Its ports were then timed on the clock's own source, so every input met the
whole clock tree latency as a hold miss. With the virtual port clock of the
final settings it meets hold at both corners (table above).

Netlist checks
--------------

``make pnr`` synthesizes the whole layout build once more, flat, at the slow
corner with the macro libraries and ``syn/pnr/gr_layout.sdc``, for the
simulator. On ``750b140`` this netlist has 1,737,482 cells, 407,679 of them
flops, and 200 macros (1,725,937 cells on ``12437e8``, in 529 s of wall
time). The simulator starts it
from unknown values, with the PDK's cell models, the macro models of
``dv/models/`` and no timing. The rows below were made by ``make
pnr-netlist`` (the netlist steps of ``make pnr``) on ``750b140``, one test at
a time on a busy machine, and gave the same results on ``12437e8``.

.. list-table::
   :header-rows: 1

   * - Run
     - Design
     - Result
     - Wall time (s)
     - Measured by
   * - ``gate_reset_layout``
     - RTL of the layout build
     - 939 checks passed, none failed
     - 12
     - ``make test``
   * - ``netlist_reset``
     - netlist of the layout build
     - 939 checks passed, none failed: every control output known and
       quiet in reset and in the first cycle after it, and the ``ID`` read
       issued in that cycle answered ``OKAY`` with ``0x47525452``
     - 31
     - ``make pnr`` (``dv/gate/netlist.list``)
   * - ``top_layout_random``
     - RTL of the layout build
     - 58,170 checks passed, none failed; 3,000 packets offered, 2,893
       delivered and checked by the scoreboard
     - 69
     - ``make test``
   * - ``netlist_top_layout_random``
     - netlist of the layout build
     - 58,170 checks passed, none failed; 3,000 packets offered, 2,893
       delivered and checked by the scoreboard, as on the RTL
     - 354
     - ``make pnr`` (``dv/gate/netlist.list``)

The reset bench was also run on a copy of the RTL in which the two interrupt
registers had lost their reset, and it failed there on ``irq``.

Synthesis times this flat netlist across the unit boundaries, which the
unit layouts do not. Before repair its worst path misses the clock by
1,534 ps, on 108 endpoints from the statistics unit's count RAM
initialization flag to the read address pins of its register files, a
fan-out that layout repair buffers. The paths that synthesis's layout
estimate lists all meet (the worst by 0.1 ps), but its estimate for the
whole netlist misses the clock by 140 ps. On ``fc0cc9a`` the same figures
were -1,533 ps, -7.6 ps (a scheduler path from a crosspoint's queue state
to an output's free pool count) and 109 ps. These figures are not
sign-off figures.

Coverage
--------

``make coverage`` builds every bench of ``dv/cover/runs.list`` with
Verilator 5.052 (``--coverage-line --coverage-user``), runs its tests,
merges the data with ``verilator_coverage`` and counts the line and branch
points of ``rtl/`` only. The top-level tests use the LAYOUT build (radix 8,
128-bit beats, 256-cell buffers) with memory error injection, all from one
build and chosen by ``+test``. Each unit bench is built once at the config
in the bench table below. Exclusions are listed with their reasons in
``dv/cover/exclusions.txt``, and the cover points are the bound modules of
``dv/cover/`` and the labelled cover properties of ``rtl/`` (test plan,
Cover points). The run fails below 90 % of lines or branches, on a cover
point with a count of 0, on a build or run that fails, and on a missing or
unparsed report. The log gives the wall and CPU time of every build and
run.

The run below left out the input buffer unit bench, which then failed one
check under Verilator because of a fault in the bench. With the bench fixed,
it built and passed alone with coverage in 319 s of CPU (2,456,513 checks)
and is back in ``make ci``'s run list, so the figures below are a lower
bound. On the RTL of ``750b140`` the run without it passed: 4,661 of 4,732 lines (98.5 %) and 11,489 of 11,809
branches (97.3 %) of ``rtl/``, with every one of the 55 cover points hit,
in 874 s of wall time and 2,362 s user and 141 s system CPU on two jobs of
the shared machine. The lowest unit is the ingress (94.8 % of lines, 94.0 %
of branches).

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
   * - common
     - 158/159 (99.4 %)
     - 2,413/2,514 (96.0 %)
   * - core
     - 38/38 (100 %)
     - 12/12 (100 %)
   * - csr
     - 460/465 (98.9 %)
     - 1,068/1,086 (98.3 %)
   * - ecc
     - 94/94 (100 %)
     - 232/236 (98.3 %)
   * - egress
     - 377/377 (100 %)
     - 943/954 (98.8 %)
   * - ibuf
     - 1,217/1,250 (97.4 %)
     - 859/891 (96.4 %)
   * - ingress
     - 271/286 (94.8 %)
     - 692/736 (94.0 %)
   * - obuf
     - 697/697 (100 %)
     - 1,731/1,744 (99.3 %)
   * - route
     - 234/241 (97.1 %)
     - 575/592 (97.1 %)
   * - sched
     - 839/840 (99.9 %)
     - 2,193/2,216 (99.0 %)
   * - stats
     - 230/239 (96.2 %)
     - 661/718 (92.1 %)
   * - xbar
     - 46/46 (100 %)
     - 110/110 (100 %)

Verilator counts a point per statement block and per parameter
specialization of a module. A branch on a parameter (``OUTPUT_SIDE`` in
the statistics accumulator, for example) is therefore counted unhit in
every specialization where it is constant. We left those points in, so they
lower the figures and never raise them.

Build settings
~~~~~~~~~~~~~~

The C++ sizes and the ``-O0`` times below are of the top-level bench at
LAYOUT before the per-row optimization level was added.

.. list-table::
   :header-rows: 1

   * - Setting
     - Reason
     - Measured
   * - ``--unroll-count 1``
     - Unrolled, every copy of a procedural loop body carried its own
       coverage counters and its own branches, most of them in the
       per-VC loops of the scheduler crosspoints.
     - C++ from 3.74 M lines (633 MB) to 1.44 M lines (145 MB).
       Verilation from 186 s to 77 s of CPU and from 2.13 GB to 0.77 GB.
       Compile at ``-O0`` 441 s user and 47 s system CPU, 1.75 GB at most.
   * - No counters in testbench code (``dv/cover/coverage.vlt``)
     - Only ``rtl/`` is measured.
     - included in the figures above
   * - C++ optimization per row of the run list: ``-O1`` for the
       top-level build, ``-O0`` for the unit benches, ``OPT_SLOW=-O0``
       for all
     - A profile of ``random`` at ``-O0`` spent most of its time in the
       model's evaluation and in Verilator's small helpers for wide words.
       The unit benches run for seconds, while their test processes, each
       one long function, took minutes per file at ``-O1``.
     - Top-level build 1,161 s of CPU at ``-O1``. The input buffer bench,
       which had not built in 900 s at ``-O1``, built in 266 s of CPU at
       ``-O0``, and the output buffer bench in 279 s.
   * - ``-fno-gate`` for the output and input buffer benches
       (``dv/cover/no_gate.f``)
     - Verilator's gate optimization is slow on their test processes.
     - The output buffer bench verilated in 403 s of CPU (581 s of its
       632 s of wall time in the gate stage) and in 25 s without it.
   * - Route, ingress and ingress credit benches at LAYOUT instead of FULL
     - The top level measures LAYOUT, and these benches pass at LAYOUT in
       ``make test`` (``route_layout``, ``ingress_layout``,
       ``ingress_credit_layout``).
     - see the bench table

We also built the output buffer bench at LAYOUT, where it now passes
(``obuf_layout``). It took 287 s of CPU to build and 85 s to run, no less
than at R8, so the run keeps R8.

Top-level tests in the run
~~~~~~~~~~~~~~~~~~~~~~~~~~

The eight ``corner_*`` tests reach every cover point with ``drops`` and
``ecc`` with ``+part=pointers``, in a few seconds to half a minute of CPU
each. The other top-level tests stay in the run only where they add to the
lines and branches. We measured that from the per-run data of the whole run
below: a point is added by a run when no other run in the set hits it, and
the runs that added nothing were dropped one at a time, the one with the
most CPU first, while the corner tests stayed in. Dropping them left the
merged line and branch counts unchanged. Every top-level test still runs in
full in ``make test`` under the simulator.

.. list-table::
   :header-rows: 1

   * - Test
     - CPU (s)
     - Points only it reaches in the final set
   * - ``regs``
     - 6.8
     - 14
   * - ``drops``
     - 11.0
     - 15
   * - ``link``
     - 10.7
     - 3
   * - ``ecc``, ``+part=pointers``
     - 116.5
     - 32
   * - ``corner_disable``
     - 19.2
     - 29
   * - ``corner_ecc``
     - 21.8
     - 4
   * - ``corner_swap_ugal``
     - 27.5
     - 4
   * - ``corner_pace``
     - 24.2
     - 3
   * - ``corner_fill``
     - 28.0
     - 1
   * - ``corner_modes``
     - 33.5
     - 1
   * - ``corner_converge``
     - 27.6
     - 0
   * - ``corner_spent``
     - 8.6
     - 0

Twelve tests that passed added nothing and were dropped: ``ecc`` with
``+part=cells`` (109.6 s of CPU) and ``+part=free`` (59.2 s),
``converge`` (52.6 s), ``ordered`` (39.4 s), ``random`` with 40 packets
(35.8 s), ``ugal_swap`` with 6 swaps (35.1 s), ``stats`` (34.5 s),
``swap`` with 8 swaps (25.9 s), ``reset`` (21.5 s), ``ecn`` (19.6 s),
``races`` (17.3 s) and ``route_rules`` (11.6 s). These were not measured:

- ``disable``, which fails at LAYOUT (``doc/known_issues.rst``), so its run
  left no data. ``corner_disable`` reaches its cover points.
- ``ecc`` with ``+part=fence``, left out for its length (273 s of wall time
  in the last run at ``-O1``).
- ``pacing``, ``fill_slot``, ``lengths`` and ``credits``, left out for
  their length as before. ``corner_pace`` and ``corner_fill`` reach the
  points that only ``pacing`` and ``fill_slot`` reached.

The run
~~~~~~~

The figures below come from one run of ``dv/cover/run_coverage.py``, as
``make coverage`` calls it, over 37 rows (the 24 of the final list, the
twelve dropped tests and ``disable``) on
the ``rtl/`` of commit ``da208bf`` and the script of commit ``cbfa013``,
with two jobs. The output buffer bench was built from its version before
the LAYOUT fix, which differs at R8 only in the second flipped bit of the
cell error case. The machine was shared, at load averages of 13 to 25 on
its 8 cores. The run took 22 min 11 s of wall time and 3,257 s user and
167 s system CPU. The final list was then judged with ``--report-only``
over the same data.

The run failed on two runs:

- The input buffer bench under Verilator failed one check of 2,450,477,
  ``flush_wait_error: the walk waited for a push slot on the lost word``.
  It fails the same way with seeds 2 and 3, while the bench at LAYOUT
  passes in the simulator (2,451,995 checks with seed 1, and seeds 2 to 5
  pass too), so the difference lies between the simulators rather than in
  the random stimulus (``doc/known_issues.rst``). Its data is missing from
  the figures below.
- ``disable`` at LAYOUT counted one LINK drop where the scoreboard expects
  2 to 88 (``DROP_COUNT[10]``). It fails the same way in the simulator.
  It is not in the final list.

The final list took 2,860 s of CPU as measured per build and run: 2,254 s
for the builds (1,161 s the top level, 1,093 s the twelve unit benches),
270 s for the unit runs and 335 s for the twelve top-level runs. On two
free cores that is about 24 minutes, against about 2,400 s of CPU (20
minutes) that CI has for coverage, so ``make coverage`` is not in
``make ci``.

The builds are most of it. The output and input buffer benches take 668 s
of CPU together, most of it compiling their test processes. We also ran
the twelve top-level tests of the final list from a build at ``-O0``
(925 s of wall time). That build took 562 s of CPU instead of 1,161 s, but
the tests took 908 s instead of 335 s, 2.2 to 3.3 times as long each, so
the top level costs 1,470 s at ``-O0`` against 1,496 s at ``-O1``, and
``-O1`` stays. On their own those twelve tests reach 98.2 % of lines and
95.6 % of branches of ``rtl/`` and hit every cover point. Every unit bench
that passed adds points that no other run reaches.

.. list-table::
   :header-rows: 1

   * - Bench
     - Build
     - Build CPU (s)
     - Run CPU (s)
     - Result
   * - ``gr_tb``, 12 top-level tests
     - LAYOUT, ``GR_TB_INJECT``, ``-O1``
     - 1,161
     - 335
     - 12 passed
   * - ``route``
     - LAYOUT, ``-O0``
     - 62
     - 2.5
     - 24,483 checks passed
   * - ``ingress``
     - LAYOUT, ``-O0``
     - 76
     - 1.8
     - 47,416 checks passed
   * - ``ingress`` credit
     - LAYOUT, ``-O0``
     - 45
     - 9.9
     - 1,022,659 checks passed
   * - ``egress``
     - LAYOUT, ``-O0``
     - 54
     - 79.2
     - 4,111,017 checks passed
   * - ``csr``
     - R8, ``-O0``
     - 83
     - 1.3
     - 22,734 checks passed
   * - ``obuf``
     - R8, ``-O0``, ``-fno-gate``
     - 279
     - 90.3
     - 11,181,724 checks passed
   * - ``xbar``
     - R8, ``-O0``
     - 48
     - 10.7
     - 148,041 checks passed
   * - ``ibuf``
     - LAYOUT, ``-O0``, ``-fno-gate``
     - 266
     - 33.1
     - 1 of 2,450,477 checks failed
   * - ``sched``
     - FORMAL, ``-O0``
     - 79
     - 35.8
     - 195 checks passed
   * - ``ecc`` RAM
     - default, ``-O0``
     - 25
     - 1.5
     - 46,638 checks passed
   * - ``ecc`` counters
     - FORMAL, ``-O0``
     - 23
     - 0.1
     - 2,359 checks passed
   * - ``stats``
     - LAYOUT, ``-O0``
     - 52
     - 4.2
     - 332,187 checks passed

Over the data of the final list, after 34 excluded source lines (8 rows of
``dv/cover/exclusions.txt``):

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
   * - ``common``
     - 158 of 159 (99.4 %)
     - 2,413 of 2,514 (96.0 %)
   * - ``core``
     - 38 of 38 (100.0 %)
     - 12 of 12 (100.0 %)
   * - ``csr``
     - 460 of 465 (98.9 %)
     - 1,068 of 1,086 (98.3 %)
   * - ``ecc``
     - 94 of 94 (100.0 %)
     - 232 of 236 (98.3 %)
   * - ``egress``
     - 377 of 377 (100.0 %)
     - 943 of 954 (98.8 %)
   * - ``ibuf``
     - 1,190 of 1,220 (97.5 %)
     - 859 of 889 (96.6 %)
   * - ``ingress``
     - 271 of 286 (94.8 %)
     - 692 of 736 (94.0 %)
   * - ``obuf``
     - 697 of 697 (100.0 %)
     - 1,731 of 1,744 (99.3 %)
   * - ``route``
     - 234 of 241 (97.1 %)
     - 575 of 592 (97.1 %)
   * - ``sched``
     - 839 of 840 (99.9 %)
     - 2,193 of 2,216 (99.0 %)
   * - ``stats``
     - 230 of 239 (96.2 %)
     - 661 of 718 (92.1 %)
   * - ``xbar``
     - 46 of 46 (100.0 %)
     - 110 of 110 (100.0 %)
   * - all of ``rtl/``
     - 4,634 of 4,702 (98.6 %)
     - 11,489 of 11,807 (97.3 %)

The ``ibuf`` figures come from the top-level tests alone, because the
input buffer bench left no data. The one file below 90 % is the statistics
accumulator (83.3 % of lines and 81.2 % of branches), where most unhit
points are the ``OUTPUT_SIDE`` branches of each specialization and the
case items of its ``kind_of`` function.

Cover points
~~~~~~~~~~~~

A count is summed over every instance of the module the point is bound
into, over the runs of the final list. Every point was hit.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Bound into
     - Count
   * - ``c_vc_fills_on_grant``
     - ``gr_sched_admit``
     - 1,319
   * - ``c_drr_turn``
     - ``gr_sched_class_pick``
     - 75,630
   * - ``c_strict_turn``
     - ``gr_sched_class_pick``
     - 17,145
   * - ``c_disable_mid_reassembly``
     - ``gr_obuf_context``
     - 2
   * - ``c_credit_stall``
     - ``gr_core``
     - 2,115
   * - ``c_drop_class``
     - ``gr_core``
     - 2
   * - ``c_drop_crc``
     - ``gr_core``
     - 2
   * - ``c_drop_disabled``
     - ``gr_core``
     - 3
   * - ``c_drop_err``
     - ``gr_core``
     - 2
   * - ``c_drop_fenced``
     - ``gr_core``
     - 7
   * - ``c_drop_flush``
     - ``gr_core``
     - 4
   * - ``c_drop_framing``
     - ``gr_core``
     - 4
   * - ``c_drop_length``
     - ``gr_core``
     - 4
   * - ``c_drop_link``
     - ``gr_core``
     - 4
   * - ``c_drop_miss``
     - ``gr_core``
     - 4
   * - ``c_drop_overrun``
     - ``gr_core``
     - 1
   * - ``c_drop_phase``
     - ``gr_core``
     - 2
   * - ``c_drop_poison``
     - ``gr_core``
     - 6
   * - ``c_drop_vc``
     - ``gr_core``
     - 2
   * - ``c_ecc_in_cell_corr``
     - ``gr_core``
     - 1
   * - ``c_ecc_in_cell_uncorr``
     - ``gr_core``
     - 1
   * - ``c_ecc_in_ptr_corr``
     - ``gr_core``
     - 1
   * - ``c_ecc_in_ptr_uncorr``
     - ``gr_core``
     - 1
   * - ``c_ecc_out_cell_corr``
     - ``gr_core``
     - 1
   * - ``c_ecc_out_cell_uncorr``
     - ``gr_core``
     - 1
   * - ``c_ecc_out_ptr_corr``
     - ``gr_core``
     - 1
   * - ``c_ecc_out_ptr_uncorr``
     - ``gr_core``
     - 1
   * - ``c_ecn_mark``
     - ``gr_core``
     - 17
   * - ``c_iterations_1``
     - ``gr_core``
     - 12,247
   * - ``c_iterations_2``
     - ``gr_core``
     - 312
   * - ``c_iterations_3``
     - ``gr_core``
     - 3,556
   * - ``c_pace_100g``
     - ``gr_core``
     - 28,243
   * - ``c_pace_25g``
     - ``gr_core``
     - 1,936
   * - ``c_pace_50g``
     - ``gr_core``
     - 2,796
   * - ``c_port_disable``
     - ``gr_core``
     - 4
   * - ``c_swap_under_traffic``
     - ``gr_core``
     - 16
   * - ``c_class0_adaptive``
     - ``gr_route``
     - 130
   * - ``c_class0_det``
     - ``gr_route``
     - 1,633
   * - ``c_class0_ugal``
     - ``gr_route``
     - 1,611
   * - ``c_class1_adaptive``
     - ``gr_route``
     - 692
   * - ``c_class1_det``
     - ``gr_route``
     - 154
   * - ``c_class1_ugal``
     - ``gr_route``
     - 1,221
   * - ``c_class2_adaptive``
     - ``gr_route``
     - 172
   * - ``c_class2_det``
     - ``gr_route``
     - 124
   * - ``c_class2_ugal``
     - ``gr_route``
     - 1,290
   * - ``c_class3_adaptive``
     - ``gr_route``
     - 149
   * - ``c_class3_det``
     - ``gr_route``
     - 175
   * - ``c_class3_ugal``
     - ``gr_route``
     - 373
   * - ``c_ordered``
     - ``gr_route``
     - 1,285
   * - ``c_swap_during_ugal``
     - ``gr_route``
     - 20
   * - ``c_all_inputs_all_classes``
     - ``gr_sched_out``
     - 50,132
   * - ``c_grant_on_emptied_queue``
     - ``gr_sched_xpoint``
     - 3,822
   * - ``c_request_spent``
     - ``gr_sched_xpoint``
     - 47,610
   * - ``cov_vc_fills``
     - ``gr_sched_admit``
     - 2,155
   * - ``cov_queue_empties``
     - ``gr_sched_xpoint``
     - 3,850
