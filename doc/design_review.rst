Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan, and a second time later by reading the plan and
the requirements. Each row is a failing case they showed, the fix taken into
the plan, and the test or run that covers it. Rows whose cover is marked
"planned" name a check that is not in the suite yet, and the known-issues
list carries them.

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
       the scheduler pipeline model (``make model``), and ``top_lone`` (a
       lone packet beside a hotspot at 3 iterations, served within the
       scheduling bound). ``make formal`` proves by k-induction the class,
       accept pointer and class input pointer steps of the bound
       (``sched_class.sby``, ``sched_bound.sby``), which give ``N`` at
       FORMAL while the request stays eligible for the first iteration. That
       the bound's conditions keep it eligible is checked by ``sched_r8`` and
       ``top_lone`` only (``doc/arch/formal.rst``, Scheduling bound).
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
     - ``ibuf_r8`` (a link error in the middle of a 16-cell packet with two
       packets behind it), ``top_ecc_pointers`` (the same at the top level,
       with traffic to other outputs flowing), ``obuf_r8`` fence cases.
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
       exactly one table version), and ``top_ugal_swap`` (swaps back to back
       under UGAL traffic).
   * - UGAL drew invalid intermediate groups (87 % of draws with 33 groups)
       and drew the own group.
     - high
     - Draws come from a software list of valid groups without the own group,
       and a draw of the destination group routes minimal.
     - ``top_ugal`` (short and unusable lists, non-minimal paths only
       through listed groups) and ``route_full``.
   * - A local link carries an ordered class on two hop-phase VCs, so two
       packets from one input to one output can leave out of order.
     - high as written
     - Order is kept per input, output and VC, which keeps every flow of an
       ordered class in order end to end.
     - Scoreboard order check per input, output and VC in every top-level
       test, and ``top_ordered`` (hop phases 0 and 1 of an ordered class over
       one global link beside an adaptive class).
   * - One enqueue and one dequeue per slot need more accesses per slot on the
       link and head/tail RAMs than a single-port RAM gives.
     - high
     - 1R1W pointer RAMs, free lists as their own FIFO RAMs, head, tail and
       announce pointers in separate RAMs, and a per-RAM port table.
     - RAM wrapper and ibuf port-conflict assertions, ``ibuf_r8`` (single
       VOQ at one cell per slot, packets ending while cells leave, with
       scrubbing on), ``ecc_ram`` (scrub holds and write-back races).
   * - Class pick, a 64-way round robin and the threshold arithmetic in series
       do not close at 480 MHz.
     - high
     - Per-class arbiters in parallel, class chosen from one-cycle-old
       summaries, lookahead round robin, registered request bits, threshold
       room a cycle ahead.
     - ``make synth``: the scheduler's row and output units meet 480 MHz at
       full radix. The whole scheduler misses by 408 ps before repair and
       125 ps in the layout estimate, on the wires between rows and columns
       (known issue).
   * - About 1.3 M flops flat is too large for one synthesis run and for CI
       simulation at full size.
     - medium
     - Hierarchical synthesis of identical slices, rows and trees. Simulation
       speed is measured and full-size target runs go as parallel jobs.
     - ``make synth`` (each distinct unit once at full parameters), and the
       radix-64 target runs as parallel jobs (``make targets``). Simulation
       speed at full size is measured by ``top_speed_full``.
   * - About 2,000 counter words cannot be cleared in 1,024 cycles, and X RAM
       models make the first update X.
     - medium
     - Counter RAMs banked and cleared in parallel within the walk.
     - ``stats_r8`` and ``stats_full`` (banked clear in about 21 cycles,
       reads right after init), ``top_stats``.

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
       rule variant reproduces the overbooking, and ``sched_admit_alpha8``
       (the overbooking case built at alpha 8, checked against the unit
       model).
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
     - ``top_credits`` (an idle VC releases its shared credits and another
       VC then gets the space; one VC at line rate over a 256-cycle round
       trip) and ``ingress_credit_full``.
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
       be linked. Packets already waiting for it in VOQs are granted without
       a room check and dropped at the output, which empties those VOQs
       without a separate flush.
     - ``ibuf_r8`` (fenced output VC drops at link time), ``sched_r8``
       (fenced VC granted without a room check), ``obuf_r8`` (fenced VC
       arrivals freed and returned).

Third review
------------

Shared input credits with the release channel, UGAL, class arbitration,
pacing, ECN, memory protection with fences, the port disable sequence and the
statistics path were reviewed before their RTL was final, by reading the
requirements, the architecture note and the specification only. Each fault
below was worked out on a concrete case.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A link flap with 960 cells held re-grants 16 credits to every VC, 192
       credits against 84 free cells, so cells sent against credits overrun
       the buffer.
     - high
     - At a link rise each VC is granted its reserve less the cells it still
       holds.
     - ``ingress_credit_full`` and ``ingress_credit_layout`` (reserve at
       each link rise with cells held), ``top_credits`` (link drop and reset
       under traffic, 16 credits held after draining), and the capacity
       checker ``gr_ibuf_capacity_check`` (free, held, out-of-use cells and
       the sender's credits sum to the buffer, and never pass it) bound in
       those tests. ``make formal`` checks it to a bound
       (``ibuf_capacity.sby``), and its unbounded proof has not finished.
   * - With output alpha 2 a 16-cell packet passes the room check with 8
       free shared cells, committing 520 cells to a 512-cell buffer.
     - high
     - The shared part of a largest packet must fit both the VC's threshold
       and the free shared space, one largest packet per match in flight.
     - ``obuf_r8`` (alpha 8 and 1/8 under the admission rule), the
       scheduler's admission model in ``sched_r8`` (alpha 1 only), and the
       top-level assertion that an output buffer never holds more than was
       admitted, in every top-level test.
   * - A sender releases credits below the reserve (``RELEASE.keep`` 8), so a
       16-cell packet can never start and nothing arrives to earn credits
       back: the VC deadlocks.
     - high
     - ``RELEASE.keep`` below 16 acts as 16, and the input buffer grants back
       any shortfall below the reserve.
     - ``ingress_credit_full`` (a release below the reserve is granted
       back), ``egress_full`` and ``egress_layout`` (keep 0 and 8 act as a
       largest packet).
   * - A fence raised while admitted packets are still in flight leaves the
       output unable to tell reserved arrivals from unreserved ones, so the
       admission count underflows or leaks.
     - high
     - The scheduler keeps counting a fenced VC without a room check, and the
       output buffer returns every cell it frees, so both sides balance. A
       context flush returns only the cells not yet returned.
     - ``sched_r8`` fenced-VC case, ``obuf_r8`` fence and flush cases, the
       top-level admission assertion.
   * - A flush that meets a corrupted link word either loses the rest of the
       list while crediting it, or follows the bad pointer into another
       queue.
     - high
     - The walk stops at an uncorrectable pointer. Cells it cannot reach stay
       out of use, counted as fenced, until their port is reinitialized.
     - ``obuf_r8`` (a bad link met by a flush walk stops it, unreached
       cells stay counted), ``obuf_lost_context_r8`` (a context word lost
       during a flush walk), ``ibuf_r8`` (a flush walk stopped by a lost
       link or head word hands the unreached cells out of use).
   * - Cells stuck in a fenced VOQ stay in their VC's held count, so the VC
       earns no credits at that input for any output while other VCs are
       busy.
     - high
     - Cells out of use leave the VC's held count and shrink the shared pool.
       Filler is not a departure.
     - ``ibuf_r8`` (a fenced VOQ's queued cells counted out of use, lost
       tail, link, arrival-log and free-list entries), ``ingress_credit_full``
       (the pool shrinking while nearly full, the restore at reinit) and
       ``top_ecc_fence`` (a fenced VC keeps its credits for other outputs
       over a 256-cycle credit loop).
   * - A long packet routed to port p before p was disabled is linked after
       the flush and waits for p after the port is reported flushed.
       Packets in p's own buffers vanish without a count.
     - high
     - A packet for a disabled output is dropped when it would be linked
       (DISABLED). The specification states that packets in p's own buffers
       are discarded uncounted, and the scoreboard allows it.
     - ``ibuf_r8`` (a record arriving after the flush is dropped as
       DISABLED), ``top_disable`` (disable and re-enable under load).
   * - After a disable the port reports depth 0, so adaptive and UGAL routes
       prefer it and every such packet is dropped.
     - medium
     - The adaptive and UGAL choices never pick a disabled candidate while
       the other is enabled.
     - ``route_full`` disabled-candidate cases and ``top_route_rules``.
   * - One counter RAM at one update per cycle cannot serve 128 slices within
       256 cycles, nor be cleared within the 1,024-cycle init budget.
     - medium
     - Not a fault of the design as built: the counters sit in two banks per
       port, flushed every 13 (input) and 21 (output) cycles from 16-bit
       accumulators, and cleared in about 21 cycles.
     - ``stats_r8``, ``stats_full`` and ``top_stats``.
   * - A swap that lowers the quanta in the middle of a class's turn lets the
       class run on its old deficit, beyond the stated bound.
     - medium
     - The specification states that the bound holds for the new quanta once
       every class has ended the turn it was in at the swap.
     - Specification only. The scheduler bound tests do not swap.
   * - Hop phase 3 gives a class-1 packet class 2's VC and a class-3 packet a
       VC that does not exist.
     - medium
     - A packet at hop phase 3 is dropped (PHASE).
     - ``route_full`` (phase 3 in every class) and ``top_route_rules``.
   * - At 100 Gb/s a port cannot reach the pacing rate with packets under 32
       bytes, because it moves one cell per slot.
     - medium
     - The rate rule is the lower of the pacing rate and the cell rate.
     - ``egress_layout`` and ``top_pacing`` (64-byte and mixed lengths).

Review of the admission change
------------------------------

The output admission was changed for timing: the free shared pool became a
register of its own, and each engine's room is registered per VC in the
accept cycle before the grant, with the grants of the slot before charged at
the rank. The new rule was reviewed from the specification and the scheduler
note before it was built, by working cases cycle by cycle. These cases showed
no fault: an output VC filling in the slot its first cell is granted, three
engines granting one output in one cycle on one VC and on three VCs, a lone
VOQ with reversed claim order, a free and an accept on one VC across the
reserve line in one cycle, a flush and a fence in the grant and in the accept
cycle, the largest packets at the dynamic threshold limits, the largest rank
while the iteration count drops, the scheduling bound and the throughput at
95 % load.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - One engine, an output with 16 to 31 free shared cells. Input 0 takes
       the last cell of a 16-cell packet in one accept cycle. The request
       register loaded in that cycle still says the next cell continues a
       packet, so the output's grant in the next slot is not charged, yet
       its claim lands on the first cell of the next 16-cell packet and is
       accepted. The room registered for the slot after misses that packet,
       a 16-cell packet on another VC is admitted too, and the output buffer
       is overbooked by 16 cells.
     - high
     - A grant is also charged when the output took a cell from the same
       input in the slot before and the head packet had at most
       ``CFG.max_iter`` cells left when the request register loaded. An
       assertion in ``gr_sched_out`` checks that every accept whose claim
       may start a packet had its grant charged.
     - ``sched_stale_first`` (the case above with 16 and with 31 free shared
       cells, the second packet offered at each of 96 delays) and the
       assertion in every scheduler and top-level test.

Reading of the specification against the RTL
--------------------------------------------

Before release the behaviour sections of the specification were read
against the RTL, and the faults below were found by reading and then shown
by a test that failed before the fix. Where the specification and the
design's note disagreed, the specification decided, except in two rows where
its own figure or rule could not hold and was changed.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - No port is enabled after reset and a packet is offered on every
       input. ``rx_tready`` rises once initialization ends, and the beats
       are taken and discarded without a count.
     - Medium
     - ``rx_tready`` is low whenever ``port_ready`` is low. A packet cut by a
       disable is dropped as LINK at its input.
     - ``top_reset_disabled``, ``ingress_full``
   * - A packet reaches the input queue point while its output is disabled
       and flushed. It is counted as FLUSH, where the Port disable section
       and the lowest-cause rule give DISABLED.
     - Low
     - The queue point takes DISABLED, then FENCED, then FLUSH.
     - ``ibuf_r8``, ``ibuf_full``
   * - Two VOQs of one input are fenced in turn and ``IRQ_STATUS`` is cleared
       between them. The second fence raises no bit 18, because the bit
       followed the per-port fence flag.
     - Medium
     - A pulse for every VOQ fence flag that goes from clear to set feeds
       bit 18.
     - ``top_ecc_fence_twice``, ``csr_r8``
   * - An egress class goes idle with a positive or negative deficit and
       comes back. Its first round uses the old deficit, where the
       specification clears the deficit of a class with no packet.
     - Low
     - The deficit of a class none of whose VCs has a head is cleared. A
       class waiting for credits or pacing keeps it.
     - ``egress_layout``, ``egress_full``
   * - The output link falls while whole packets wait in the egress output
       FIFO. They leave with ``tuser.err`` clear and are counted as sent,
       although the MAC discards them.
     - Medium
     - Every packet with beats in the FIFO at the fall, or taken while the
       link is down, ends with ``tuser.err`` and is counted as LINK.
     - ``egress_layout``, ``egress_full``
   * - A packet with a poisoned cell is ended by the egress while its link
       falls. The lowest-cause rule gives LINK, the Errors section and the
       egress give POISON.
     - Low
     - The Drops section names POISON at the output port in that case.
     - ``egress_layout`` (its records)
   * - One arrival and one departure per slot on random VCs. Credits reach
       the sender up to 27 cycles after their event, against the
       specification's 8. Twelve reserves after a link rise cannot meet 8
       cycles at one grant per cycle either.
     - Low
     - The specification gives the credit module's bound of one merged
       grant per slot in turn among owed VCs, ``2 * V + 6`` cycles.
     - ``ingress_credit_latency``
   * - A free list entry is lost while every free cell is promised as a
       credit. The credit module's free count wraps to its largest value.
     - High
     - The lost cell becomes a debt that the next freed or returned cell
       pays before any credit is earned.
     - ``ingress_credit_lost_zero``
   * - After the lost entry of the row above, the sender spends every credit
       it holds before any cell is freed. Its last cell finds no free
       address and is written at a stale one, over a queued cell.
     - High
     - A cell with no free address is not written, and its packet is
       dropped whole as POISON with every cell it had freed.
     - ``ibuf_no_address``, ``ibuf_no_address_layout``
   * - Output p is disabled while it sends a packet. ``link_up`` falls a
       cycle after ``port_ready`` and the egress ends the packet with
       ``tuser.err``. The Drops section's lowest-cause rule gives LINK, the
       Port disable section FLUSH, and the core counts FLUSH.
     - Low
     - The Drops section names FLUSH for a packet that a disable of its port
       ends. The scoreboard expects FLUSH for it.
     - ``top_disable_layout``, ``top_disable``

Review of the wires-between-units change
----------------------------------------

The wires between the scheduler's rows and columns, and between the
scheduler and the buffers, were given a register at one end. Each row now
registers its accepts and the output column applies them in the grant cycle
of the next slot, the crosspoint registers the admission fold at the accept,
each output registers the merge of the folds, and ``ob_free`` is registered
at the scheduler's input. The table gives each failing case found in the
review of this change, the fix taken into the design, and the tests and
proofs that cover it.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Output ``o`` grants input ``i`` in engine ``E`` in cycle ``2s`` and
       ``i`` accepts in ``2s + 1``. The accept reaches ``o`` registered, so
       in ``2s + 2`` the match flop of ``o`` in ``E`` is still empty and a
       later iteration of ``E`` grants input ``j``. If ``j`` accepts, ``E``
       issues both inputs to ``o``, with two dequeues and one crossbar
       select.
     - high
     - The grant leaves the output in the accept cycle masked by the
       engine's output match flop, which has taken the accepts by then.
       The masked grant is the one charged for room and the one that may
       move a pointer.
     - ``sched_few_outputs_i2`` and ``sched_few_outputs_i3`` (one-cell
       VOQs from every input to two outputs at 2 and 3 iterations), and
       the match pairing proof (``sched_match.sby`` task ``pairing``).
       With the mask removed in a copy of the RTL both tests fail on
       double takes and misplaced selects.
   * - One iteration. The engine that issues in slot ``s`` restarts at the
       slot boundary, and the column half of its match, the registered
       accept, arrives in the grant cycle of ``s + 1`` into the restarted
       engine. ``xb_sel`` stays idle for the dequeued cell, which is lost
       at the crossbar, and the engine later holds a stale pair.
     - high
     - The column keeps the engine decodes of the slot before for one more
       cycle and applies the arriving accepts under them, and never writes
       them into a restarted engine. The last accept of an issuing engine
       goes only into the select register, which loads in the grant cycle,
       and the select delay line has ``GR_DEQ_LAT - 1`` stages, so
       ``xb_sel`` still follows ``deq`` by ``GR_DEQ_LAT`` cycles.
     - The agreement assertion of ``deq`` and ``xb_sel`` in ``gr_sched``
       and the bench's two select checks at 1, 2 and 3 iterations
       (``sched_select_r8``, ``sched_select_full``), and ``top_random``.
       With one more stage in the delay line in a copy of the RTL,
       ``sched_select_r8`` and ``sched_select_full`` fail at every
       iteration count.
   * - A register at the receiving end of every wire on the packet path
       costs a slot at each one, because each unit works to the slot. The
       idle-switch latency goes from 28 to 32 cycles, at the limit with no
       margin.
     - medium
     - The announce, the crossbar beats and the depth broadcast already
       start at a flop and keep no register at the receiving end. A
       receiving-end register is added only where timing needs it, as for
       ``ob_free`` at the scheduler.
     - ``top_latency_full`` and the latency note (Idle-switch latency,
       Timeline).
   * - The registered accepts arrive in the grant cycle and pick the search
       start and the class turn of the grant that is made in the same
       cycle, so the accept still runs through the pointer update into the
       64-input arbiters and the class pick.
     - high
     - Each class has a grant arbiter for each of the two candidate search
       starts, both registered in the accept cycle before, and the class
       pick is formed for every turn the arriving accepts can leave. The
       arriving accepts only select among these results.
     - ``make synth ONLY='^sched'`` on ``5daf248``: no path from an
       arriving accept through the arbiters is among the whole scheduler's
       failing estimate paths. The output unit alone meets the estimate by
       20.8 ps, and its accept ports into the grant registers fail before
       repair by 16.9 ps on one endpoint (``1db8062``). The whole scheduler
       still misses the clock on the fold wire (known issue).
   * - With ``ob_free`` registered at the scheduler's input, a return
       reaches the room a cycle later. The bound's condition, the unit
       check and the proof still counted returns as held for one cycle too
       few, so a wait could start on room that the scheduler could not yet
       see. A record in the cycle after ``fl_cmd`` is still in the input
       register when the counts clear, and it is taken from a count of
       zero.
     - high
     - The window of returns still counted as held is one cycle wider in
       the specification (Scheduling bound), the unit bench and the proof.
       The flush clears the input register, so a record in the cycle of
       the command or the cycle after is dropped, and the output buffer
       sends none later.
     - ``sched_r8`` with its bound check, the bound's eligibility proof
       (``sched_room.sby`` task ``eligible``), and
       ``sched_flush_free_before``, ``sched_flush_free_same`` and
       ``sched_flush_free_after``. Each of the three flush tests fails on
       its own planted fault in a copy of the RTL. The bench's bound check
       also passes with the window a cycle narrower (test plan, Scheduler
       unit tests).
