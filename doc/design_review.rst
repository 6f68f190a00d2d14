Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan, and a second time later by reading the plan and
the requirements. Each row is a failing case they showed, the fix taken into
the plan, and the test or run that covers it. Rows whose cover is marked
"planned" name a test that is not in the suite yet, and the known-issues list
carries them.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - With 3 iterations a one-cell VOQ was seen only by the oldest match,
       which needed room for 48 cells, so short queues and a 33rd input beside
       32 saturating ones starved and an idle layout switch forwarded nothing.
     - high
     - Every engine sees every VOQ. Same-cycle claims go to the youngest
       match, except a request alone at its input and output, which goes to
       the oldest. Output space is ranked youngest first.
     - ``sched_r8`` (lone request at 1 to 3 iterations, convergence of all
       inputs on one output), ``sched_claim`` (claim order at 3 iterations),
       ``top_latency_layout_i3`` (idle layout switch at 3 iterations),
       ``top_throughput`` at 3 iterations, and the wait bound of 7 slots in
       the scheduler pipeline model (``make model``). A hotspot test with a
       lone packet at 3 iterations and a SymbiYosys bounded-wait proof are
       planned.
   * - A younger match claims a VOQ's first cell and an older one its second,
       so the claims issue out of order.
     - none
     - A match names a VOQ and the ibuf binds the head cell at dequeue. The
       plan now says so.
     - Per-VOQ order checks in ``ibuf_r8`` and in the scoreboard of every
       top-level test; ``sched_r8`` random load with multi-cell packets at 3
       iterations.
   * - An uncorrectable link error in cell 6 of a 16-cell packet left 11 cells
       reserved at the output for ever. An obuf fence was not masked in
       admission.
     - high
     - A started packet finishes as poisoned filler and is freed as a drop at
       the obuf, and the VOQ is masked after it. An obuf fence masks admission.
     - Planned with the ECC unit (error injection in ibuf and obuf link RAMs).
       The obuf already frees a packet with a poisoned cell as a drop (obuf
       unit test).
   * - The core reset while the partner held 16 credits and then granted 16
       more, so the partner overran. On tx the egress restarted at zero while
       the downstream still counted credits as outstanding.
     - high
     - Per-port ``link_up`` input and ``port_ready`` output. Both ends clear
       credit state when the link drops.
     - ``top_reset``, ``top_reset_random_start``, ``top_link`` and
       ``top_link_rx``.
   * - Cutting the iteration count from 3 to 1 left matches due at later slots
       beside new ones due at the same slots.
     - high
     - Never two matches for one slot. Empty matches run until the in-flight
       ones issue.
     - ``sched_r8`` iteration changes 3, 1, 2, 3 under load with the
       one-issue-per-slot assertion, and the pipeline model.
   * - A packet latched bank A, a swap made A the shadow, and the host
       rewrote A while the packet's lookups still read it.
     - high
     - Shadow accesses are held after a swap until packets that latched that
       bank have left the route pipeline.
     - ``route_full`` (swap with packets in the pipe) and ``top_swap``
       (swaps and writes under adaptive traffic, each packet checked against
       exactly one table version). UGAL is not built, so the UGAL part is
       planned.
   * - UGAL drew invalid intermediate groups (87 % of draws with 33 groups)
       and drew the own group.
     - high
     - Draws come from a software list of valid groups without the own group,
       and a draw of the destination group routes minimal.
     - Planned with UGAL, which is not built yet.
   * - A local link carries an ordered class on two hop-phase VCs, so two
       packets from one input to one output can leave out of order.
     - high as written
     - Order is kept per input, output and VC, which keeps every flow of an
       ordered class in order end to end.
     - Scoreboard order check per input, output and VC in every top-level
       test. A directed test of phase-0 and phase-1 traffic of one ordered
       class over one link is planned.
   * - One enqueue and one dequeue per slot need more accesses per slot on the
       link and head/tail RAMs than a single-port RAM gives.
     - high
     - 1R1W pointer RAMs, free lists as their own FIFO RAMs, head, tail and
       announce pointers in separate RAMs, and a per-RAM port table.
     - RAM wrapper and ibuf port-conflict assertions, ``ibuf_r8`` (single
       VOQ at one cell per slot, packets ending while cells leave). Scrub is
       not built.
   * - Class pick, a 64-way round robin and the threshold arithmetic in series
       do not close at 480 MHz.
     - high
     - Per-class arbiters in parallel, class chosen from one-cycle-old
       summaries, lookahead round robin, registered request bits, threshold
       room a cycle ahead.
     - Planned: synthesis timing run of the scheduler at full radix
       (``make synth`` is not wired yet).
   * - About 1.3 M flops flat is too large for one synthesis run and for CI
       simulation at full size.
     - medium
     - Hierarchical synthesis of identical slices, rows and trees. Simulation
       speed is measured and full-size target runs go as parallel jobs.
     - Planned: ``make synth``. Simulation speed at full size is measured by
       ``top_speed_full``.
   * - About 2,000 counter words cannot be cleared in 1,024 cycles, and X RAM
       models make the first update X.
     - medium
     - Counter RAMs banked and cleared in parallel within the walk.
     - Planned with the statistics unit, which is not built yet.

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - With alpha above 1 the output admission check passes for a VC whose
       threshold exceeds the free shared space, so a 16-cell packet is
       reserved from 12 free shared cells and the obuf is overbooked once the
       other VCs fill their reserves.
     - high
     - At rank ``r`` the free shared cells must also cover what ``r`` largest
       packets need beyond the VC's unused reserve.
     - The scheduler's admission assertions in every scheduler and
       top-level run, and the pipeline model (``make model``), whose naive
       rule variant reproduces the overbooking. A directed unit test at alpha
       8 is planned.
   * - Class and VC are picked before room is checked, so a full output VC
       (or class) hides other VCs and classes behind it and can close a
       dependency cycle.
     - high
     - Room is computed per VC first. A VC is a candidate, and counts in its
       class summary, only if its next cell is a continuation or has room.
     - ``sched_r8`` (full output VC with another VC and another class behind
       it) and the pipeline model, whose naive rule variant reproduces the
       starvation.
   * - Idle VCs keep shared input-buffer credits they never use, so one busy
       VC is held to about 80 cells with 90 % of the buffer empty.
     - high
     - Each VC starts with its reserve only. Shared credits are granted as
       its cells arrive, and a link message returns unused shared credits.
     - Not built yet: the input buffer grants reserve credits only. The rule
       is in the known-issues list with the shared credit policy.
   * - A link drop in mid-packet leaves the egress with more credits than
       the partner counts, because the rest of the packet is sent uncharged
       after the link returns.
     - high
     - The packet in progress is ended with ``err`` and discarded by the MAC
       up to its ``tlast``. The first packet after the link returns starts
       with a header beat and is charged in full.
     - ``egress_layout`` (link down mid-packet) and ``top_link``.
   * - A fenced output queue stops its feeding VCs for every output, because
       packets for it keep being accepted and fill the arrival VC's
       allowance.
     - high
     - Packets for a fenced queue are dropped with a counter when they would
       be linked, and unstarted packets waiting for it in VOQs are flushed.
     - Not built yet: fencing comes with the ECC unit. The rule is in the
       known-issues list.
