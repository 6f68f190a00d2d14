Known issues
============

This is the one list of failing tests, missed targets, weaknesses and
features not built yet. Each line gives the reason. Tests named here run in
``make test`` with the status ``known-issue`` in ``dv/tests.list``, so they
are reported on every run but do not fail it.

Failing tests
-------------

- ``top_ecc_free``: a double-bit error injected into an input free-list entry
  is not seen in ``ECC_COUNT`` (pointer kinds read 0) after 1,536 cells pass
  through the port, while the same test on the output free list passes. The
  test cannot tell whether the input buffer read that entry again.

- ``obuf_lost_context_r8``: a reassembly context word lost (double-bit
  error) during a flush walk leaves its stored cells held twice: with two
  cells of a 6-cell packet stored on VC 3, later packets on VC 3 find 8 cells
  held instead of 6. An exact fix needs a stored-cell count per context. A
  lost context also gives no drop record, because the word may have belonged
  to an idle context.

Targets not yet met
-------------------

- Timing of the whole scheduler at radix 64 is missed after two rounds of
  RTL changes: best figures -408 ps worst slack before repair and -125 ps in
  synthesis's layout estimate, on 22,869 endpoints (from -4,260 ps and
  -2,540 ps). The row and output units meet 480 MHz on their own. The
  remaining paths are the ranked-room select of every output (fan-out 44),
  the iteration count into the claim order decode (registering it would
  delay an iteration change by a slot), and the claim walk into the accept
  arbiter of every row. See the Synthesis section of ``doc/results.rst``.
- The port slices fail static timing before repair (input slice -213 ps,
  output slice -241 ps at the slow corner) and pass synthesis's layout
  estimate (+59 ps and +4 ps). The worst paths run through the SECDED
  encoders and the write selects of the pointer RAMs. Only a layout run can
  show whether repair closes them, and ``make pnr`` is not wired.
- Per-input fairness, isolation and the convergence case have no radix-64
  figure yet. Their ``make targets`` runs (``target_fairness_inputs``,
  ``target_isolation``, ``target_converge``) had not ended after 75 to 100
  minutes on the loaded machine, most of it in the drain after the window.
  The same tests pass at radix 8 in ``make test``. Throughput and class
  fairness were measured at radix 64 on earlier commits
  (``doc/results.rst``).
- Paths between units are not timed. Each unit is synthesized alone with a
  fifth of the period on its ports, because a flat or hierarchical run of the
  whole core does not fit the machine's memory.

Features not built yet
----------------------

- Cells that go out of use in the input buffer (a fenced VOQ, a lost tail,
  arrival-log or free-list entry) are not handed to the credit module yet.
  Both sides have the ports, and the credit module's inputs are tied to zero
  in ``gr_ibuf``. Until they are connected, a fenced VOQ's cells stay in its
  VC's held count, which can hold that VC's credits at that input for every
  output (third design review, sixth row). The input buffer also does not
  count the cells already queued in a VOQ at the moment it is fenced.
- The credit module does not return cells out of use at an own-port
  reinitialization through a port of its own; the input buffer hands its
  held cells back one per cycle instead.
- ``make pnr``, coverage and formal proofs are not wired.

Weaknesses found
----------------

- With a random two-state start, flops whose asynchronous reset net starts
  low see no reset edge and keep random values until the first clock edge.
  Silicon clears them at once because the reset is level-sensitive. The
  testbench checks the quiet ports from the first clock edge in reset.
- ``gr_ibuf.sv`` (about 860 lines of logic), ``gr_egress.sv`` (about 740)
  and ``gr_csr.sv`` (about 690) are above the team's split guideline of about
  600. The input buffer keeps its cell and link RAMs in ``gr_ibuf`` because
  the error injection paths of the specification name them there.
- A fence that shrinks the shared input pool while the pool is nearly full
  can let the reserve top-up promise cells that are not free. The credit
  module's assertion would fire. No test reaches it while the fence inputs
  are tied off.
- ``PORT_STATUS.ready`` changes one cycle before ``port_ready`` when a port is
  enabled or a disable sequence ends, because the register file rebuilds it
  from the enable instead of reading ``port_ready``.
- The full build holds about 3.3 M flops (1.98 M of them in the port
  slices), against the architecture's estimate of 1.3 M.
- The macro-mapped build (``GR_ASAP7_MACROS``) runs only in its own memory
  test (``mem_macros``). The unit and top-level testbenches flip bits in the
  behavioral arrays by hierarchical path, so they compile without macros.
- Verilator lints the full-size scheduler only outside CI
  (``make lint-sched-full``). CI lints it at radix 16 inside the whole core.
- Verilator cannot build the full-size top-level testbench in 24 GB of
  memory. Full-size top-level runs use the simulator only.
- The radix-64 target runs (``make targets``) take 20 to 60 minutes each on
  this machine and run outside CI.
- The protocol message model reaches an announce depth of two packets per
  VOQ, not three, at the size at which it completes in five minutes. The
  scheduler pipeline model takes about five minutes on a loaded machine and
  has no classes, so it does not check the class terms of the scheduling
  bound.
- Two register races cannot be lined up in one cycle from the ports and are
  not tested at the top level: a drop meeting a write of 1 to the same
  ``IRQ_STATUS`` bit, and an error meeting a write to ``ECC_COUNT``. The
  register file and error counter unit tests cover them.
- A statistics count past 2^32 is tested in the statistics unit test only.
- ``make ci`` no longer fits the aim of ten minutes: on this machine, with
  six jobs and other work running, lint took about 8 minutes and the test
  list about 25, and the two Verilator builds of the output buffer and
  top-level testbenches take 12 minutes or more each. On a two-core machine
  the whole run is expected to pass 30 minutes. It has not been timed there.
- The SECDED code functions are written out in both RAM wrappers
  (``gr_ram_sp`` and ``gr_ram_1r1w``) instead of one shared codec.
- Synthesis lint warns that the input buffer reads its 12-entry fence flags
  with a 4-bit VC index, which can pass the end of the array for VC codes 12
  to 15. The ingress drops such packets before they reach the buffer, but
  the read itself is not guarded.
- Mutant M011 (input free list) stays waived: the shared credit rule stops
  granting while free shared cells remain, so the cleared list head is never
  the last cell and the mutant cannot be reached.
- The input side of the idle-switch latency takes 9 cycles against the
  architecture's budget of 8 (``doc/arch/latency.rst``). The total is within
  the limit.
