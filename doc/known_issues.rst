Known issues
============

This is the one list of failing tests, missed targets, weaknesses and
features not built yet. Each line gives the reason. Tests named here run in
``make test`` with the status ``known-issue`` in ``dv/tests.list``, so they
are reported on every run but do not fail it.

Failing tests
-------------

- ``sched_r8_heavy_i1``: with one iteration and four classes, a VOQ at 95 %
  mixed load waits more than the testbench's progress bound (1,601 slots).
  Each class keeps its own grant pointer, so outputs change class almost every
  slot and iSLIP's pointer spreading is lost. Three iterations pass the same
  load.

Targets not yet met or not yet measured
---------------------------------------

- Throughput, isolation and fairness are measured at radix 8 only
  (``doc/results.rst``). The simulator runs the full build at a few hundred
  cycles per second, so a 200,000-cycle window at radix 64 takes hours and
  has not been run.
- ``top_fairness_classes``: the weighted fairness target (byte shares
  8:4:2:1 within 3 %) is missed, every class gets 0.250, because deficit round
  robin among classes is not built and no weight register exists yet.
- Isolation is met when latency is counted inside the core (ratio 1.00). If
  it is counted from the moment the link partner offers the packet, the ratio
  is 1.26, because class 0 then also waits for the input link that the class 1
  hotspot shares. We read the requirement as the core's latency.
- Timing has not been closed. A synthesis estimate of the layout output slice
  shows the egress path from ``head`` through eligibility to the credit
  counters at about 65 ps of negative slack at the slow corner. ``make synth``
  is not wired, so no full-size timing figure exists.

Features not built yet
----------------------

- Deficit round robin among classes in the scheduler and weighted deficit
  round robin in bytes at the egress. Both use strict priority for the
  classes in ``CLASS_STRICT`` and plain round robin among the others.
- Egress pacing at 100, 50 or 25 Gb/s.
- UGAL routing. A class in UGAL mode routes as adaptive minimal.
- ECN marking at the output buffer. ``CE`` is never set by the core.
- Shared input-buffer credits. The input buffer grants each VC its reserve of
  16 cells only. The rule we will build (second design review, case 3) is that
  a VC starts with its reserve, is granted shared credits only as its cells
  arrive, and returns unused shared credits over the link.
- Statistics (``gr_stats``): per-port, per-class counters and the port
  disable and flush sequence. Clearing ``PORT_CTRL.enable`` while traffic
  flows through the port is not supported yet, because nothing flushes its
  queues at the other ports.
- ECC (``gr_ecc``): SECDED in the RAM wrappers, pointer scrubbing, fencing
  of a queue after an uncorrectable pointer error, poisoned filler cells. The
  rule for a fenced output queue (second design review, case 5) is that
  packets for it are dropped with a counter when they would be linked, and
  unstarted packets waiting for it in VOQs are flushed.
- ``make synth``, ``make pnr``, coverage and formal proofs are not wired.

Weaknesses found
----------------

- With a random two-state start, flops whose asynchronous reset net starts
  low see no reset edge and keep random values until the first clock edge.
  Silicon clears them at once because the reset is level-sensitive. The
  testbench checks the quiet ports from the first clock edge in reset.
- The input buffer computes the head RAM read address from the dequeue
  request in the same cycle. Synthesis timing has not been run to show it
  closes at 480 MHz.
- The output buffer's ``head`` for a VC can be invalid for a cycle or two
  after a packet starts, while the next packet's record is fetched.
- Verilator lints the full-size scheduler only outside CI
  (``make lint-sched-full``, about 5 GB and 17 minutes). CI lints it at radix
  16 inside the whole core.
- Verilator cannot build the full-size top-level testbench in 24 GB of
  memory. Full-size top-level runs use the simulator only.
- The protocol message model reaches an announce depth of two packets per
  VOQ, not three, at the size at which it completes in five minutes.
- Mutant M011 (input buffer free list) is waived: it is unreachable while the
  input buffer grants reserve credits only, and it becomes testable with
  shared credits. Mutant M026 is proved equivalent by k-induction rather than
  by an equivalence checker.
- The input side of the idle-switch latency takes 9 cycles against the
  architecture's budget of 8 (``doc/arch/latency.rst``). The total is within
  the limit.
