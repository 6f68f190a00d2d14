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

Synthesis
---------

Every distinct unit of the full build (radix 64) is synthesized once at full
parameters by ``make synth`` on ASAP7 RVT cells at the slow corner, against a
2,083 ps clock (480 MHz). Each unit's ports get a fifth of the period for the
logic outside it. Arrays over 4,096 bits are placed on the ASAP7 macros. The
synthesis notes in ``syn/`` give the constraints, the memory mapping and how the
units make up the core. Slack is from static timing with ideal clocks and wires
estimated by fan-out, before repair by the layout, so it is optimistic for the
long wires of the scheduler and crossbar.

.. list-table::
   :header-rows: 1

   * - Unit
     - Copies
     - Worst slack (ps)
     - Failing endpoints
     - Cells
     - Area (um²)
     - Flops
     - Macros
     - Run time (s)
     - Peak memory (MB)
   * - ``in_slice``
     - 64
     - -465.2
     - 106
     - 68,216
     - 77,770
     - 15,620
     - 66
     - 21
     - 451
   * - ``out_slice``
     - 64
     - -289.5
     - 64
     - 32,998
     - 38,513
     - 8,969
     - 32
     - 3
     - 178
   * - ``sched``
     - 1
     - -2,920.5
     - 82,425
     - 18,326,292
     - 2,134,532
     - 1,025,933
     - 0
     - 323
     - 9,096
   * - ``sched_row``
     - 64
     - -447.3
     - 416
     - 241,648
     - 29,074
     - 15,476
     - 0
     - 36
     - 914
   * - ``sched_out``
     - 64
     - -99.9
     - 31
     - 22,363
     - 2,427
     - 519
     - 0
     - 8
     - 203
   * - ``sched_glue``
     - 1
     - 1,153.1
     - 0
     - 4,730
     - 962
     - 2,253
     - 0
     - 16
     - 1,264
   * - ``xbar``
     - 1
     - 794.3
     - 0
     - 1,317,472
     - 199,212
     - 107,264
     - 0
     - 148
     - 5,837
   * - ``xbar_out``
     - 64
     - 720.7
     - 0
     - 16,926
     - 2,494
     - 554
     - 0
     - 3
     - 241
   * - ``csr``
     - 1
     - 249.9
     - 0
     - 8,766
     - 1,382
     - 1,735
     - 0
     - 1
     - 112

``sched`` contains ``sched_row``, ``sched_out`` and ``sched_glue``, and
``xbar`` contains ``xbar_out``. The core (``in_slice``, ``out_slice``,
``sched``, ``xbar`` and ``csr`` with their copies) comes to 26.1 M cells,
2.71 M flops, 6,272 macros and 9.78 mm² of cell and macro area. The flop count
is about twice the 1.3 M of the first estimate. Each slice holds about 1,000
flops of read hold behind the cell RAM macros, route tables in flops (4,460
per input slice) and a 4,076-flop output FIFO in the egress.

The failing paths, worst first within each unit, are below. A group is one
start register (or port) and one end register, with bit indexes removed.

.. list-table::
   :header-rows: 1

   * - Unit
     - Start
     - End
     - Slack (ps)
     - Endpoints
     - Logic on the path
   * - ``sched``
     - ``engine_active_q`` (``gr_sched``)
     - ``issue_q``, ``match_q``, ``accept_pointer_q`` (every ``gr_sched_row``)
     - -2,920
     - 3,200
     - ``order_old`` and ``order_young`` decoded from the engine state in the
       same cycle, broadcast to all 4,096 crosspoints (nets of 512 to 1,217
       loads), claim check, accept arbiter over 64 outputs
   * - ``sched``
     - ``engine_active_q`` (``gr_sched``)
     - ``class_pointer_q``, ``grant_pointer_q``, ``sel_q`` (every
       ``gr_sched_out``)
     - -2,819
     - 2,112
     - ``engine_rank`` and ``engine_offset`` decoded in the same cycle, class
       pick, grant arbiter over 64 inputs
   * - ``sched_row``
     - port ``out_single``
     - ``issue_q``, ``match_q``, ``accept_pointer_q``
     - -447
     - 46
     - lone-request flag, claim check in each crosspoint, accept arbiter
   * - ``sched_out``
     - ports ``req_next``, ``engine_rank``, ``engine_offset``
     - ``out_single_q``, ``grant_next_q``, ``grant_index_q``
     - -100
     - 27
     - single-request count over 64 inputs; arbiter start from the engine rank
   * - ``in_slice``
     - ``u_ibuf.link_q``
     - ``bypass_q`` of the link, announce pointer and head RAM wrappers
     - -465
     - 55
     - ``link_empty`` lookup by VOQ, RAM write address and enable select,
       same-address compare against the read address from the head RAM
   * - ``in_slice``
     - ``u_ibuf.u_announce.stage2_q``
     - ``port_ptr_q``, ``stage1_q``, ``vc_ptr_q``
     - -262
     - 22
     - in-flight compare over 768 VOQs, eligibility, port and VC round robin
   * - ``in_slice``
     - ``u_ingress.hdr_raw_q``
     - ``returns_q``, ``u_end_fifo.slots_q``
     - -60
     - 13
     - CRC-16 over the 14 header bytes, drop decision, credit return
       counters
   * - ``in_slice``
     - ``u_ibuf.u_credit.rr_pointer_q``
     - ``outstanding_q``, ``credit_q``, ``free_q``
     - -47
     - 16
     - round-robin grant over the VCs, counter updates
   * - ``out_slice``
     - ``u_obuf.splice_desc_q``
     - ``u_egress.credit_q``, ``rd_tag_q``, ``last_odd_q``, ``last_lane_q``
     - -290
     - 39
     - head descriptor select in the obuf, credit compare per VC in the
       egress, VC pick, credit update

The crossbar and the register file meet the clock. The input buffer's head RAM
read address, which comes from the dequeue in the same cycle, is not among the
failing paths at this port budget.
