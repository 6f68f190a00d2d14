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

All six target runs were made on commit ``5a6f0a6``, three at a time, with
seed 1. They were repeated on ``eaefc88``, after the scheduler timing, input
buffer fence, output buffer flush and egress changes, and every figure below
came out the same.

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
     - ``5a6f0a6``, ``eaefc88``, and every commit at 1 and 3 iterations
     - ``make targets`` (``target_latency``), ``make test``
       (``top_latency_full``, ``top_latency_full_i3``)
   * - Throughput, uniform Bernoulli 64-byte packets on all 64 ports at 95 %
       of 100 Gb/s, 3 iterations, 200,000 cycles after 20,000 of warm-up
     - at least 99.5 % delivered, no drops
     - 3,769,320 packets delivered in the window against 3,769,281 offered in
       it (ratio 1.000), no drops
     - ``5a6f0a6``, ``eaefc88``
     - ``make targets`` (``target_throughput``)
   * - Class fairness, 32 inputs saturate one output in four classes with
       quanta 8:4:2:1, 200,000 cycles
     - byte shares within 3 % of the weights
     - 0.533, 0.267, 0.133, 0.067 against 0.533, 0.267, 0.133, 0.067
     - ``5a6f0a6``, ``eaefc88``
     - ``make targets`` (``target_fairness_classes``)
   * - Per-input fairness, 32 inputs saturate one output in one class,
       100,000 slots
     - each share within 10 % of 1/32
     - every share 1.000 of 1/32, 62,008 packets in the window
     - ``5a6f0a6``, ``eaefc88``
     - ``make targets`` (``target_fairness_inputs``)
   * - Isolation, 32 inputs offer class 1 at 40 % to one output while class 0
       runs uniform at 50 % to the other outputs, latency from the offer
     - class 0 99th percentile within 1.2 times its value without the hotspot
     - 43 cycles with the hotspot, 42 without (1.024), over 992,914 class 0
       packets in each run. Inside the core, 36 and 36 cycles.
     - ``5a6f0a6``, ``eaefc88``
     - ``make targets`` (``target_isolation``)
   * - All 64 inputs converge on one output in all four classes at once
     - every input and class served, output at line rate, no loss
     - all 256 input and class pairs served, output at 1.000 of 100 Gb/s,
       37,248 packets accepted and every one delivered
     - ``5a6f0a6``, ``eaefc88``
     - ``make targets`` (``target_converge``)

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

``target_latency`` took 76 s. The runs shared the machine's 8 cores with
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
     - on commit ``c43b478``: 71 passed, 0 failed, none with the status
       known-issue
     - ``make test``
   * - Long tests (Verilator builds and slow full-size runs)
     - on commit ``f7207a8``: 14 of the 15 passed, ``top_random_vl`` still
       building after 45 minutes when these results were written
     - ``make test-long``
   * - Mutants: 34 rows (30 drawn first, two whose lines are gone removed,
       six drawn for the egress, statistics and error collection units)
     - on commit ``c43b478``: all 30 active rows killed, M014 and M019
       proved equivalent, M011 and M032 waived with their reasons
     - ``make mutants``
   * - Whole CI run (lint, test, elab, mutants) on two cores, empty ``HOME``
     - passed in 1,253 s on commit ``c43b478`` and in 1,022 s on
       ``f7207a8``, with other jobs on the machine's other cores
     - ``.ci/run``
   * - Protocol model of the scheduler pipeline
     - no error, 5,699,628 states (with the iteration count taken a slot
       late; the model has no classes)
     - ``make model``
   * - Protocol model of the messages
     - no error, liveness holds, 1,353,721 states (run before this round)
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
the units make up the core. Every figure below is for commit ``f7207a8``,
from one ``make synth`` run on a machine that was running other jobs, except
the four scheduler units (``sched_row``, ``sched_out``, ``sched_glue`` and
``sched``). Those are for commit ``7c8a6b4``, from one
``make synth ONLY='^sched'`` run, also on a loaded machine.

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
     - -259.4
     - 22.2
     - 861
     - 128,940
     - 89,782
     - 20,746
     - 82
     - 25
     - 619
   * - ``out_slice``
     - 64
     - -45.1
     - 15.4
     - 11
     - 56,782
     - 43,674
     - 11,584
     - 38
     - 9
     - 321
   * - ``sched_row``
     - 64
     - 125.8
     - 70.8
     - 0
     - 315,496
     - 35,376
     - 17,141
     - 0
     - 31
     - 652
   * - ``sched_out``
     - 64
     - -123.6
     - 21.5
     - 42
     - 21,653
     - 2,420
     - 1,037
     - 0
     - 8
     - 185
   * - ``sched_glue``
     - 1
     - 1126.6
     - 341.7
     - 0
     - 4,896
     - 984
     - 2,286
     - 0
     - 39
     - 1,396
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
     - 167
     - 5,848
   * - ``xbar_out``
     - 64
     - 720.7
     - 615.0
     - 0
     - 16,926
     - 2,494
     - 554
     - 0
     - 3
     - 240
   * - ``csr``
     - 1
     - 444.0
     - 449.2
     - 0
     - 27,355
     - 4,661
     - 6,324
     - 0
     - 4
     - 183
   * - ``stats``
     - 1
     - 28.4
     - 0.3
     - 0
     - 591,856
     - 86,472
     - 160,432
     - 0
     - 22
     - 1,259
   * - ``ecc``
     - 1
     - 55.2
     - 7.0
     - 0
     - 23,389
     - 4,412
     - 4,748
     - 4
     - 3
     - 186

``sched`` contains ``sched_row``, ``sched_out`` and ``sched_glue``, and
``xbar`` contains ``xbar_out``. The core (``in_slice``, ``out_slice``,
``sched``, ``xbar``, ``csr``, ``stats`` and ``ecc`` with their copies) comes to
34.4 M cells, 3.48 M flops, 7,684 macros and 11.2 mm² of cell and macro area.
The flop count is well over twice the 1.3 M of the first estimate. The slices
hold 2.07 M of it, among them about 1,050 flops of read hold behind each
slice's cell RAM macros, 4,502 flops of route tables in each input slice and
a 4,083-flop output FIFO in each egress. The scheduler holds 1.14 M. The
statistics counters add 160,000 flops, because each counter RAM is just
under the 4,096-bit macro limit.

The whole scheduler still fails by both figures (-241 ps before repair, -35
ps in the estimate), from -289 ps and -99 ps on ``f7207a8``. Its row unit
meets the clock and its output unit meets the estimate on their own. In the
whole scheduler the failing paths are those that cross the die between the
units: the fold of the accepts from the crosspoints into the free shared pool
and the admission counts of every output, the ``ob_free`` records into the
free shared pool, the engine room flops of an output into its grant
registers, and the accept cycle from the crosspoints' lone flags through the
claim check and the accept arbiters of a row into the search starts and
pointers of the outputs. The room check of every VC and rank, the rank
select and the sum of the shared parts are gone from them. The output unit
fails before repair on the grant arbiters and on the free shared pool
update, and meets the estimate by 22 ps. The slices meet the estimate and fail
only before repair, and ``stats`` meets both with under 1 ps of estimate
margin. The crossbar, the register file and the memory error unit meet the
clock by both figures.

The five worst groups of each failing unit are below. A group is one start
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
   * - ``in_slice``
     - ``u_announce.port_ptr_q``
     - ``u_announce.stage1_q``, ``port_ptr_q``, ``vc_ptr_q``
     - -259, -225, -207
     - 12, 6, 4
     - announce round robin over the ports, its pointer update and the VC
       pick behind it
   * - ``in_slice``
     - ``u_enq.link_q``
     - ``u_deq.u_head_ram`` bypass and write data
     - -228, -195
     - 6, 48
     - link record into the head word select, SECDED encode, write select to
       every head RAM row
   * - ``out_slice``
     - ``u_egress.rd_q``
     - ``u_obuf.u_account.withhold_vc_q``, ``ob_free_q``, ``withhold_q``
     - -45, -20, -8
     - 7, 1, 2
     - egress read into the accounting of withheld cells
   * - ``out_slice``
     - ``u_egress.u_credit.release_vc_q``
     - ``u_egress.u_credit.cover_q``
     - -11
     - 1
     - release and credit cover
