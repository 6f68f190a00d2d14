Protocol models
===============

The scheduler, the input buffers and the output buffers share three pieces of state that no
single unit owns: link credits, the VOQ request state, and the output admission counters. We
checked the rules that keep them consistent with two Murphi models before the scheduler RTL is
written. The message model (``dv/model/gr_msg.m``) treats every unit as a process that exchanges
messages, and any message that arrives in a state that does not expect it is an error. The
pipeline model (``dv/model/gr_sched_pipe.m``) steps the scheduler cycle by cycle, with its
request registers, match engines, pointers and admission counters. Both are checked with rumur.
``make model`` runs them outside CI.

Message model
-------------

The model has two ports, each with a link partner, an input buffer of two cells, a slice of the
scheduler and an output buffer of four cells. The two link partners offer three packets in all,
at most two each, of one or two cells, to either output. This is the smallest traffic at which
one input requests both outputs and both inputs request one output. Ports are a scalarset, so
rumur folds states that differ only by a swap of the two ports. The units talk through bounded
FIFO channels of depth one:

- cells and credit returns on the link;
- announces from the ibuf to the scheduler;
- dequeue commands from the scheduler to the ibuf;
- cells through the crossbar;
- freed cells from the obuf back to the admission counters.

Normal operation runs as follows. The ibuf grants credits for its free cells, the partner spends
one credit per cell, and the ibuf assembles the packet and links it into its VOQ when the last
cell is written. The ibuf announces packets to the scheduler, which keeps the packet being
scheduled plus two more per VOQ. An output grants one VOQ at a time. A grant of a first cell holds
room for a largest packet, and the accept replaces that hold by the packet's own cell count. The
accepted cell is dequeued from the head of the VOQ, crosses to the output and is reassembled per
input. The egress sends whole packets and returns their cells to the admission counters.

On top of this the model has one fault per run, which is either a link drop or a port disable.
A link drop voids the credits at both ends, loses the cells on the wire and drops the partial
packet at either end. The link comes back up at once and the ibuf grants its credits afresh. A
port disable takes the link down, masks the port in the scheduler, waits until no announce,
grant, dequeue or crossbar cell touches the port, and then flushes the queues to the port at
every input, all queues of the port, its obuf, and the partial packets from the port at every
other output. The port is then enabled again.

A ghost record per packet holds where each of its cells is. The units never read it. When a
packet is delivered or dropped, its record keeps only the status, so states that differ only in
the size or output of a finished packet are folded.

.. list-table:: Message model properties
   :header-rows: 1

   * - property
     - how it is checked
   * - ownership
     - every unit move checks that the ghost places the cell in the sending unit; the ibuf and
       obuf counters must equal the cells the ghost places there; free, outstanding credits,
       assembly and queued cells add up to the ibuf capacity
   * - credits
     - outstanding credits equal credits held by the partner plus credits and cells in flight,
       and are zero while the link is down; a cell without credit is an error
   * - admission
     - the admission counter equals occupied cells plus reserved cells not yet arrived plus freed
       cells not yet reported plus the hold of a pending first-cell grant
   * - request state
     - each VOQ request state holds exactly the announced packets with an unclaimed cell; an
       announce to a full request state is an error
   * - data
     - each packet is delivered at most once, whole, at its own output, and never after it was
       dropped; a packet is dropped only by a link drop, a flush or a disabled destination
   * - order
     - per VOQ, cells reach the obuf in link order (checked by the reassembly context); per input
       and output, packets leave in the order the partner sent them
   * - deadlock
     - no reachable state without an enabled rule, and from every state a state is reachable in
       which every offered packet is delivered or dropped (a rumur liveness property)

Left out of the message model:

- one VC and one class, and all of the buffer is reserved for that VC (no shared pool);
- a fourth packet, and two packets from each input in the same run;
- a full request state, because with two packets per input a VOQ never holds three, so the
  three-deep announce limit is never reached and the check of an announce to a full request
  state cannot fire at this size;
- the iSLIP arbiters, which are replaced by a free choice of grant and accept;
- timing, because every channel is asynchronous;
- pointer ECC fences, UGAL routing and table swaps;
- more than one fault in a run.

Pipeline model
--------------

The pipeline model is a radix-2 scheduler with two VCs in one class. A slot is a grant cycle and
an accept cycle. The model holds:

- the cells of every VOQ with their first-cell flags, and how many of the head cells are claimed;
- the request registers, taken at the start of each accept cycle, so grants see request state an
  iteration old;
- up to three match engines, indexed by the slot in which they issue. A new engine starts every
  slot and every active engine runs one grant and accept iteration per slot. The engine due in the
  current slot issues after its accept cycle;
- per engine, the accepts each input row registers at the end of an accept cycle, which the output
  match flops take at the end of the next grant cycle;
- the iteration count, two or three at reset (one start state each), and an iteration register
  that a rule variant lets the environment write once per run at any slot;
- one grant pointer per output, one accept pointer per input, and one VC pointer per crosspoint;
- per output and VC, the admission counter (occupied plus reserved), the cells of whole packets
  waiting for the egress, and the reassembly context per input;
- the room terms, registered from the admission counters in the accept cycle before the counters
  take that cycle's reservations;
- per output, the free record at the scheduler's input in the current cycle and the register it
  is taken into, so a return reaches the admission counter at the end of the cycle after it
  arrives;
- in the flush run only, one flush of output 1, with its command cycle and its busy cycle.

Each input offers two packets of one or two cells, at any slot, into any VOQ that keeps its input
buffer within two cells, and in the flush run input 1 offers one packet. Input 0 sends to both
outputs and input 1 only to output 0, so requests collide at output 0 and at input 0. Output 0
has a reserve of two cells (one largest packet) per VC and a shared pool of one cell, with
alpha = 2. The egress frees a cell of a whole packet at any time, or never.

A grant cycle works as follows. Each crosspoint picks a candidate VC from the VC pointer. Each
output arbiter picks an input by its grant pointer, searching from ``k * 2 / 3`` ports past it in
an engine with ``k`` younger engines, as the RTL does (the oldest of three engines starts one port
on, the accept search likewise). A grant that could take a first cell is
checked for room at its rank. Several engines that grant one VOQ get its unscheduled cells in
claim order, and a claim past the unscheduled count is masked. In the accept cycle each input
runs one accept arbiter per engine. The accepted claims of a VOQ then take its cells in claim
order and are checked against the cells they actually take. A first cell reserves the packet's
cell count at its output VC. Pointers move on accepts of a first iteration, and the VC pointer
moves on every accepted claim.

The outputs arbitrate from their match flops, which miss the accepts of the last accept cycle, so
in the next iteration an output can grant again in an engine that has just matched it. At the
end of the grant cycle the flops take the registered accepts, and a grant from an output now
marked matched is stale. It is masked as it leaves the output, so it claims no cell and no input
sees it, and by default it is not charged in the room rank either.

The egress frees one cell of a whole packet at a time, as a record of one cell on the output's
free input in a grant cycle. The flush is allowed once nothing of output 1 is left in the input
buffers, the request registers or the engines, as after the port's mask and drain, and no packet
for output 1 is announced during it. In the cycle after the command the counters of the output
are cleared and the obuf starts over, and the registered free record is cleared with them. A
record in the cycle before the command is therefore applied and then cleared, and records in the
cycle of the command and the cycle after are dropped. Records can arrive in each of these cycles,
because the command may come in either cycle of a slot.

.. list-table:: Pipeline model properties
   :header-rows: 1

   * - property
     - how it is checked
   * - valid matching
     - an accept into an engine that already matched the input or output is an error
   * - no grant of an empty VOQ
     - an issued match must name a VOQ with a claimed cell
   * - no first cell without room
     - a first cell that leaves the ibuf must belong to a reserved packet
   * - one issue per slot
     - starting an engine in a slot that already has one is an error
   * - link order
     - per VOQ, a packet parity bit set at arrival must match the reassembly context at the
       output, and every reassembly must begin with a first cell
   * - no overbooked output
     - the shared use of both VCs never exceeds the shared pool, and each admission counter
       equals whole packets plus partial packets plus reserved cells still in the ibuf plus
       free records not yet applied
   * - no count below zero
     - a free record applied to an admission counter of zero is an error, also after a flush
   * - bounded wait
     - a request of VOQ (input 0, output 0, VC 1) whose next cell is a continuation or whose VC
       has room for a largest packet is claimed within ``WAIT_BOUND`` slots

Left out of the pipeline model:

- class arbitration (strict priority and deficit round robin), because one class is modelled;
- the announce protocol, because with two cells per input every cell fits the request state;
- the crossbar delay and the egress pacing, because a dequeued cell reaches the obuf at once;
- port masks and fences, which the message model covers. The flush is of output 1 only, and it
  waits for the output to drain instead of masking it;
- the registered fold of accepts into the admission counters. The model's counters take an
  accepted first cell in its own accept cycle, and the room charge holds only the grants of the
  last grant cycle, as before the fold was registered;
- iteration changes, by default. ``ITER_CHANGES`` = 1 brings back one write of the iteration
  register at any slot, but the model then does not finish within five minutes (Results);
- one iteration, where no engine has a later iteration that could meet its own match, and which
  ``RESET_ITERS`` = 1 adds;
- traffic beyond two packets per input and a second write of the iteration register;
- the flush with the full traffic. ``make model`` checks the pipeline with the full traffic and no
  flush (``gr_sched_pipe``), and then a flush run (``gr_sched_pipe_flush``), which the Makefile
  makes from the same source with ``FLUSHES`` = 1 and ``OFFERED_OTHER`` = 1. Input 1 never sends
  to output 1, so the flush run leaves out only a second packet of input 1 competing at output 0
  and at the accept arbiters while output 1 drains and is flushed. The flush with the full
  traffic has four times the states of the run without it and does not finish within five
  minutes on the shared machine.

The bounded wait is checked for one VOQ only. It is the VOQ that the VC pointer passes over
first, and it competes with the other input at its output and with the other output at its
input.

Rule variants
-------------

The constants at the top of ``gr_sched_pipe.m`` select the rules from the reviews. The
default (1) is the fixed rule. Setting a constant to 0 brings back the naive rule and its
counterexample.

.. list-table:: Rule variants
   :header-rows: 1

   * - constant
     - 0 (naive)
     - 1 (fixed, default)
   * - ``ADMIT_RULE``
     - a first cell at rank r is admitted if the unused reserve plus the dynamic threshold room
       (alpha times the free shared cells, less the VC's shared use) covers r largest packets
     - the free shared cells must also cover what r largest packets need beyond the VC's unused
       reserve
   * - ``CANDIDATE_RULE``
     - the crosspoint picks its VC by the VC pointer and then checks room, so a VC without room
       hides the other VC
     - a VC is a candidate only if its next cell is a continuation or its VC has room
   * - ``MATCH_MASK``
     - a grant made from an output match flop that misses the last accepts goes out to the rows
     - the grant is masked as it leaves the output once the flop has taken the accepts
   * - ``FLUSH_CLEAR``
     - the flush clears the admission counters of the output only
     - the flush also clears the registered free record of the output

``MASKED_CHARGE`` (0 by default) set to 1 charges the stale grants in the room rank as well,
which is what a design that forms the charge from the unmasked grant registers would do. It has
not been run.

Results
-------

Both models are compiled with ``cc -O2 -mcx16``, and the times are wall-clock times of the
checker alone, on the shared machine at load averages of 40 to 60 unless noted, so they are far
longer than on an idle machine. A variant row is the same model with one constant changed.

``make model THREADS=2`` on ``6ba460e``, which splits the pipeline model as above, passed in
9 min 8 s, compiles included, at a load average of about 45. The first three rows come from
it, and the flush run's variant was run with the Makefile's commands on one thread. The message
model used 239 s of its five minutes, and 299 s in an earlier run on ``6cd4e8f`` at a load near
55, so at a higher load it can reach the limit.

.. list-table:: Runs of ``make model``
   :header-rows: 1

   * - model
     - setting
     - states
     - rules fired
     - time
     - result
   * - gr_sched_pipe
     - default (three iterations, ``WAIT_BOUND`` = 7, full traffic, no flush)
     - 587,174
     - 919,375
     - 79 s, two threads
     - no error
   * - gr_sched_pipe_flush
     - one flush of output 1, one packet from input 1
     - 227,424
     - 374,130
     - 22 s, two threads
     - no error
   * - gr_msg
     - default (three packets, one fault)
     - 1,353,721
     - 6,883,999
     - 239 s, two threads
     - no error, liveness proved
   * - gr_sched_pipe_flush
     - ``FLUSH_CLEAR`` = 0
     - 27,382
     - 38,137
     - 3 s, one thread
     - admission count invariant fails

Before the flush run was split off, the pipeline model checked the flush with the full
traffic. On ``6cd4e8f`` ``make model THREADS=2`` stopped that model at its five-minute limit
after more than 1,200,000 states without an error, at a load average near 55. The rows below are runs of
that setting on the model of commit ``a2735a6`` (registered accepts and free records). The
message model row comes from an earlier run of the model Makefile with eight threads, and the
message model was then run a second time on its own. The rows marked "before the search offset"
were run on the same model without the rank offset of the grant and accept searches, which
left the state count of the full setting unchanged. The full setting's row comes from the
Makefile's commands run without the limit.

.. list-table:: Earlier runs
   :header-rows: 1

   * - model
     - setting
     - states
     - rules fired
     - time
     - result
   * - gr_msg
     - default (three packets, one fault)
     - 1,353,721
     - 6,883,999
     - 93 s, 62 s alone
     - no error, liveness proved
   * - gr_sched_pipe
     - full traffic and one flush (three iterations, ``WAIT_BOUND`` = 7)
     - 2,039,154
     - 3,610,021
     - 559 s, two threads
     - no error
   * - gr_sched_pipe
     - ``RESET_ITERS`` = 2 (two and three iterations), before the search offset
     - 4,055,840
     - 7,269,591
     - 764 s, two threads
     - no error
   * - gr_sched_pipe
     - ``ITER_CHANGES`` = 1, before the search offset
     - more than 10,000,000
     - not finished
     - stopped after 900 s, two threads
     - no error in 8,440,000 states, 1,900,000 still queued
   * - gr_sched_pipe
     - ``WAIT_BOUND`` = 6
     - 2,039,154
     - 3,610,021
     - 185 s, one thread
     - no error
   * - gr_sched_pipe
     - ``MATCH_MASK`` = 0
     - 2,039,154
     - 3,610,021
     - 1,023 s, one thread
     - no error
   * - gr_sched_pipe
     - ``FLUSH_CLEAR`` = 0
     - 62,865
     - 94,500
     - 21 s, one thread
     - admission count left with a record it cannot take
   * - gr_sched_pipe
     - ``ADMIT_RULE`` = 0
     - 17,651
     - 25,631
     - 3 s, one thread
     - output overbooked
   * - gr_sched_pipe
     - ``CANDIDATE_RULE`` = 0
     - 885,178
     - 1,440,612
     - 415 s, one thread
     - bound exceeded

The message model with two packets from each partner did not finish within five minutes, so
we cut the traffic to three packets. Even without faults that setting has about 2,760,000
states, and its liveness check did not finish within five minutes. With three packets, a run
with link drops only has 942,355 states and a run with port disables only has 1,094,559, so
both fault kinds stay in one run. A flush that reports only the arrived cells of a
partial packet to the admission counters is still found, after 2,541 states.

On the model before the registered accepts, with the iteration change, the longest wait of a
persistent request was seven slots. It was made of the first slot, in which the request
registers are still empty, two slots lost to empty matches after the iteration count drops from
three to one, and the slots in which the other VC and the other input win the output. Without
the iteration change the full setting holds the wait to six slots (``WAIT_BOUND`` = 6 finds no
error), and the default keeps the bound of seven. The figures hold for this size only. The
formal bound at radix 4 is stated in the specification.

With the iteration change the model has more than five times the states of the full setting and
did not finish in 15 minutes on the shared machine, so every run of ``make model`` leaves it
out, and starts at three iterations only. The iteration change is checked in simulation
(``sched_r8``, iteration change under load). The start at two iterations has twice the states of
the full setting.

At this size ``MATCH_MASK`` = 0 finds no error. A later iteration can grant only a
continuation, because room at rank 2 needs two largest packets and an output VC holds its
reserve of one largest packet plus a shared pool of one cell. Stale grants are reached, but with
the mask off none of them is accepted. The grant mask of the output match flop is therefore
checked in simulation (``sched_few_outputs_i2`` and ``sched_few_outputs_i3``), and the model
shows only that the mask loses no match and no cell.

Findings and decisions
----------------------

Each item is a rule that the RTL must follow.

1. **Room is checked only for the cells a grant can take.** An early version of the pipeline
   model checked room whenever any of the next three cells of a request was a first cell. It
   deadlocked. A VC sat at its reserve plus the shared pool, its last packet still had a
   continuation cell in the ibuf, and a one-cell packet had arrived behind it. The continuation
   needs no room, but the first cell behind it made every grant wait for room that the
   continuation's own reservation blocked. A grant must therefore look only at the cells up to
   its claim position, which is the number of engines that claim ahead of it at that input. The
   engine that claims first looks only at the head cell.
2. **Accepted claims are checked against the cells they take.** At accept, the accepted claims
   of a VOQ take its cells in claim order, counted from the current request state. A claim whose
   cell is a first cell is cancelled unless its grant passed the room check. This covers request
   registers that are an iteration old, and a claim ahead of it that its own input did not
   accept.
3. **Unfolded reservations count as largest packets.** The room terms are registered a cycle
   ahead, so they miss the reservations made in the last accept cycle. Each first-cell accept at
   an output in that cycle adds one largest packet to the rank of every grant at that output.
   The model shows the cost. With a reserve of one largest packet and a small shared pool, a VC
   admits a new packet only every second slot. At full size this matters only when the shared
   pool is nearly used up.
4. **The shared pool must cover the rank (alpha above 1).** With alpha above 1 the dynamic
   threshold can exceed the free shared space, so at rank r the free shared cells must also
   cover what r largest packets need beyond the VC's unused reserve.
5. **A VC is a candidate only if it can be granted.** A crosspoint offers a VC only if its next
   cell is a continuation or its output VC has room at the grant's rank. Otherwise a full VC,
   held by a stalled egress, hides the other VCs of the same class at that crosspoint for good.
6. **Iteration changes start empty matches.** A real match starts only when no match in flight
   issues in the same or a later slot. This held in every run, including a drop from three
   iterations to one under load.
7. **A request slot is held until the last cell leaves.** The ibuf cannot see claims, so it
   counts a packet against the three request slots of its VOQ from the announce until its last
   cell is dequeued. The scheduler frees the slot earlier, at the last claim, and so never sees
   an announce while it is full.
8. **The obuf never stalls the crossbar.** The message model needed a cap on cells in flight
   to one output, which the hardware gets from one match per slot and the fixed crossbar delay.
   The obuf must take a cell in every slot.
9. **A flushed partial packet returns its whole count.** When a flush drops a partial packet
   at an output, the obuf frees its arrived cells and reports the packet's full cell count to
   the admission counters, which also releases the cells that will never arrive. The count comes
   from the packet cells field of the first cell.
10. **A flush waits for the port's traffic to drain.** It starts only when no announce, grant,
    dequeue or crossbar cell names the port, and the ibuf stops announcing VOQs of a masked port.
    Otherwise an announce that lands after the flush leaves request state for a packet that no
    longer exists, and its dequeue finds an empty VOQ.
11. **A link drop loses the wire.** When link_up falls, the ibuf returns its outstanding credits
    to the free count, drops its partial packet, and ignores nothing else. Cells on the wire are
    lost with the partner's partial packet, and the ibuf grants afresh when the link comes up.
12. **A flush clears the registered free record of its output.** With ``ob_free`` registered at
    the scheduler's input, a record that arrives in the cycle after the flush command is still
    in the register when the counts clear. Unless the flush clears the register as well, the
    record is taken from a count of zero. The pipeline model finds this with ``FLUSH_CLEAR`` = 0.
    The obuf may therefore send records of the flushed port up to the cycle after the command,
    and none later.

Tests for the test plan
-----------------------

Each counterexample becomes a directed test. Sizes are given for the full build. The layout
build runs the same tests with its own sizes.

.. list-table:: Tests from the models
   :header-rows: 1

   * - test
     - stimulus
     - expected outcome
   * - continuation behind a full VC
     - one iteration. Fill output VC v to its reserve plus all of the shared pool. Send a
       two-cell packet on v from input 0 and, after its first cell is matched, a one-cell packet
       on v from input 0 behind it. Stall the egress of v until the continuation has left.
     - the continuation is matched in the next slots although v has no room, and the one-cell
       packet waits until the egress frees room
   * - alpha above 1
     - alpha = 2 for the class, shared pool nearly used, VC v at its reserve. Two inputs send a
       largest packet on v to one output in consecutive slots, at three iterations.
     - the second packet is admitted only after cells are freed. The obuf invariant (free plus
       queued plus reassembly plus reserved equals capacity) holds and nothing is dropped
   * - full VC beside a VC with room
     - two VCs of one class at one crosspoint. Stall the egress of VC 0 until it is full, keep a
       first cell queued on VC 0, and send a continuation and further packets on VC 1.
     - VC 1 is served within the wait bound while VC 0 stays blocked
   * - stale request at accept
     - three iterations, one input with a three-cell packet followed by a one-cell packet on the
       same VOQ, and a competing input that wins some of the accepts.
     - no first cell leaves without a reservation, and cells leave in link order
   * - iteration drop under load
     - change the iteration count from 3 to 1 while a VOQ with a lone request is waiting
     - empty matches for two slots, one issue per slot, and the request is matched within the
       bound
   * - flush of a partial packet
     - disable input p while a largest packet from p is half reassembled at output q
     - the obuf at q frees the arrived cells, the admission count at q drops by the whole packet,
       and later packets to q from other inputs are admitted as before
   * - announce during disable
     - disable output p while inputs hold VOQs for p with packets not yet announced
     - no announce for p reaches the scheduler after the mask, and the flush completes with
       every VOQ for p empty
   * - link drop with credits out
     - drop link_up while the partner holds credits and a packet is half sent, then raise it
     - the partial packet is counted as a link drop, the ibuf grants exactly its free cells
       again, and no cell arrives without credit
