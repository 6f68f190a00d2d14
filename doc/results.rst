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
from one ``make synth`` run on a machine that was running other jobs.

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
     - 97.1
     - 49.2
     - 0
     - 289,300
     - 33,436
     - 16,815
     - 0
     - 48
     - 1,097
   * - ``sched_out``
     - 64
     - -40.9
     - 17.0
     - 10
     - 22,799
     - 2,507
     - 886
     - 0
     - 5
     - 191
   * - ``sched_glue``
     - 1
     - 1172.1
     - 341.7
     - 0
     - 4,895
     - 984
     - 2,286
     - 0
     - 17
     - 1,345
   * - ``sched``
     - 1
     - -289.4
     - -98.5
     - 15,355
     - 20,557,671
     - 2,353,209
     - 1,135,150
     - 0
     - 355
     - 10,029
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

The whole scheduler fails by both figures (-289 ps before repair, -99 ps in
the estimate), while its row unit meets the clock and its output unit meets
the estimate on their own. Its failing paths all end at the grant registers
of an output, from the admission counts through the room check of every VC
and rank, and from the engine rank through the ranked room select. The
slices meet the estimate and fail only before repair, and ``stats`` meets
both with under 1 ps of estimate margin. The crossbar, the register file and
the memory error unit meet the clock by both figures.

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
     - ``u_admit.room`` (every ``gr_sched_out``)
     - ``grant_index_q``, ``grant_next_q`` (same ``gr_sched_out``)
     - -289, -266
     - 576, 704
     - room of every VC and rank into the eligible inputs, grant arbiters
       over 64 inputs
   * - ``sched``
     - ``engine_rank`` (every ``gr_sched_out``)
     - ``grant_index_q``, ``grant_next_q`` (same ``gr_sched_out``)
     - -212, -205
     - 576, 384
     - ranked room select, grant arbiters over 64 inputs
   * - ``sched``
     - ``u_admit.count_q`` (every ``gr_sched_out``)
     - ``u_admit.room`` (same ``gr_sched_out``)
     - -180
     - 4,608
     - sum of 12 shared parts against the room limits of every VC and rank
   * - ``sched_out``
     - port ``req_vc_offset``
     - ``grant_next_q``, ``grant_index_q``
     - -41, -25
     - 4, 5
     - room select, grant arbiters over 64 inputs, class select
   * - ``sched_out``
     - ``engine_rank``
     - ``grant_next_q``
     - -4
     - 1
     - ranked room select, grant arbiter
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

Layout
------

``make pnr`` lays out the layout build (radix 8, 128-bit beats, 256-cell
buffers) on ASAP7 at 2,083 ps (480 MHz), unit by unit, because the whole
build synthesizes to about 2.0 million cells. The layout notes in ``syn/``
give the units, the constraints and the flow. Sign-off is at the slow
(``WC``) and fast (``BC``) corners on extracted wires. Slacks are in ps, and
the totals are the sums of negative slack. Every run used the RTL of commit
``89181a0``, with two or four cores, on a machine that was running other
jobs. Each unit was run by hand with the commands of ``make pnr``, one unit
at a time. ``make pnr`` itself ran ``ecc`` alone, from an empty build folder.

With the final settings (``a743f0c``):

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
     - Flow time (s)
   * - ``out_slice``
     - 82,358
     - 17,656
     - 4
     - 344.0 / 0.0
     - 39.5 / 0.0
     - 1061.7 / 0.0
     - 17.2 / 0.0
     - 0
     - 0
     - proved
     - 510
   * - ``sched_row``
     - 39,815
     - 3,743
     - 0
     - 321.0 / 0.0
     - 64.0 / 0.0
     - 808.6 / 0.0
     - 36.1 / 0.0
     - 0
     - 0
     - proved
     - 183
   * - ``sched_out``
     - 8,806
     - 844
     - 0
     - 537.4 / 0.0
     - 36.4 / 0.0
     - 1089.6 / 0.0
     - 35.9 / 0.0
     - 0
     - 0
     - proved
     - 90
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
     - 200
   * - ``csr``
     - 11,300
     - 1,504
     - 0
     - 801.9 / 0.0
     - 30.5 / 0.0
     - 1074.0 / 0.0
     - 27.5 / 0.0
     - 0
     - 0
     - proved
     - 93
   * - ``stats``
     - 65,808
     - 9,948
     - 0
     - 718.3 / 0.0
     - 41.5 / 0.0
     - 1203.9 / 0.0
     - 29.7 / 0.0
     - 0
     - 0
     - proved
     - 372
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
     - 87

Every routed netlist in the table was proved equal to its unit's RTL, and
so was the routed netlist of the input slice's second run. The proofs of
``csr``, ``sched_row`` and ``in_slice`` ran with ``golden_x: dont_care``,
because the reference holds an ``x`` where the RTL reads past an array's
end (the SV-276 warnings of synthesis), and there the netlist may hold any
value.

The input slice does not close. Both of its runs ended with routing
violations, nearly all beside the pin edges of its sixteen register-file
macros, and the final report refused to extract the wires, so there are no
sign-off figures for it. Setup met at the slow corner after global routing
in both runs.

.. list-table::
   :header-rows: 1

   * - ``in_slice`` run
     - Settings
     - Routing violations
     - Worst setup slack after global routing (ps)
     - Flow time (s)
   * - first
     - ``f2479a2`` (2 um halo, 40 % utilization, ports on the clock's
       source)
     - 1,032 (434 metal spacing, 207 end-of-line spacing, 173 end-of-line
       keep-out, 134 shorts, others)
     - 441
     - 842
   * - second
     - ``a743f0c`` (6 um halo, 35 % utilization, virtual port clock)
     - 1,194 (466 metal spacing, 260 shorts, 245 end-of-line keep-out, 104
       end-of-line spacing, others)
     - 468
     - 414

The register-file macros hold their power stripes on M4, ending 48 nm inside
the macro edge beside the M4 signal pins, and the router's wires to those
pins break spacing rules against the stripe ends.

The crossbar's run with the first settings ended with hold misses of
-131 ps (slow corner) and -78 ps (fast corner), totals of -23,606 ps and
-14,228 ps, on 1,421 inputs, after hold repair reached its buffer limit.
Its ports were then timed on the clock's own source, so every input met the
whole clock tree latency as a hold miss. With the virtual port clock of the
final settings it meets hold at both corners (table above).

Netlist checks
--------------

The netlist runs use the whole layout build, synthesized flat at the slow
corner with the macro libraries: 2,022,659 cells, 422,041 of them flops, and
176 macros, in 13.5 minutes and 4.7 GB. The simulator starts it from unknown
values, with the PDK's cell models, the macro models of ``dv/models/`` and no
timing. The figures below come from runs made by hand with the commands of
``make pnr`` before the layout constraints took their final form, so this
netlist was synthesized with ``syn/gr_unit.sdc`` (the same port budgets,
without the virtual port clock, drive and load). ``make pnr`` has not yet run
its netlist steps to the end.

.. list-table::
   :header-rows: 1

   * - Run
     - Design
     - Result
     - Wall time, peak memory
     - Measured by
   * - ``gate_reset_layout``
     - RTL of the layout build
     - 939 checks passed, none failed
     - 4 s
     - ``make test``
   * - ``netlist_reset``
     - netlist of the layout build
     - 939 checks passed, none failed: every control output known and
       quiet in reset and in the first cycle after it, and the ``ID`` read
       issued in that cycle answered ``OKAY`` with ``0x47525452``
     - 98 s, 3.0 GB
     - ``make pnr`` (``dv/gate/netlist.list``)
   * - ``netlist_top_layout_random``
     - netlist of the layout build
     - 58,184 checks passed, none failed; 3,000 packets offered, 2,894
       delivered and checked by the scoreboard, as on the RTL
     - 232 s, 3.3 GB
     - ``make pnr`` (``dv/gate/netlist.list``)

The reset bench was also run on a copy of the RTL in which the two interrupt
registers had lost their reset, and it failed there on ``irq``.
