Formal proofs
=============

``make formal`` proves the SECDED codec at every ECC RAM width of every build,
the egress credit invariant and the class arbitration step of the scheduling
bound, and checks the scheduler match invariants and the input buffer
capacity sum to a bound, at the FORMAL build
(radix 4, two classes of one VC, 32-cell buffers, packets of up to 4 cells).
Each property is computed by a checker module. The proof harness places the
checker beside the unit, and the unit and top-level simulations bind the same
checker into the unit, where concurrent assertions on the same bits run.

Flow
----

``dv/formal/run_formal.py`` runs every proof in ``dv/formal/proofs.list``
with status ``required`` and the SECDED codec at each width, two at a time.
A proof passes only on an explicit pass from its prover. A failure, an error,
an undecided result or the time limit (480 s a proof) fails the target.
``make formal-long`` adds the proofs marked ``long``.

The proofs read the RTL through Yosys's built-in ``read_slang``, which takes
no SVA implication. We therefore read the RTL with ``--ignore-assertions``.
A checker computes each property as a bit, and a small Verilog top (read by
``read_verilog -formal``) assumes the rules of the neighbours and asserts the
property bits in every cycle after reset. The free inputs of a harness come
from one ``anyseq`` vector, because undriven nets may be folded to constants
before the prover sees them.

The commands are ``slang``, ``yosys`` with ``read_slang``, ``yosys-abc``,
``sby``, ``yosys-smtbmc`` and ``yices-smt2``.

SECDED codec
------------

``gr_secded_codec_check`` encodes a free data word, flips zero, one or two
free positions of the stored word and decodes it. It requires the data and a
clear error code with no flip, the data, the corrected code and the flipped
bit with one flip, and the uncorrectable code with two. The widths are read
from the elaborated builds on every run: slang dumps the RAM wrapper
parameters of one input slice, one output slice, the statistics and the ECC
counters of each build. The whole R8 core is dumped as well, and its
wrapper parameters must equal those of its scoped dump, so a RAM moved
outside the scopes fails the run. There are 24 widths with ECC, from 3 to
1,064 bits.

SAT does not finish here. At 26 bits Yosys's ``sat`` had not finished after
10 minutes, yices after 5, and ABC's ``pdr`` and ``iprove`` took 2 minutes
and 93 s, because the check bits of the flipped word cancel against those of
the stored word only through long XOR trees. The miter is therefore
collapsed to a BDD by ABC (``collapse``, static variable order), whose only
output must come out constant false. ABC's ``sat`` then confirms it. With a
one-line fault in the decoder's range check the output is satisfiable.

The codec has no checker of its own in simulation. There, ``ecc_ram`` flips
every single bit and every pair of bits of one stored word in both wrappers.

The earlier wrapper proof (``dv/formal/secded/wrappers``) shows at 11 bits
that both RAM wrappers store the check bits and decode what they read back.
Its two tasks took 241 s and 411 s on the loaded machine, so they run in
``make formal-long``.

Egress credits
--------------

``gr_egress_formal`` runs ``gr_egress_credit`` with the rest of the egress
and the link partner as models:

- a packet is picked only in the first cycle of a slot, while ``link_up`` is
  high, from a valid head whose cell count (1 to 4) its VC's credits cover,
  and its credits are taken in the second cycle, as ``gr_egress`` does;
- the partner holds 32 cells per VC, grants (1 to 16 credits, only while
  ``link_up`` is high) only credits it has not granted, adds the cells of a
  started packet to its held cells, frees held cells at will, and takes back
  released credits;
- both ends void their credit state while ``link_up`` is low;
- ``head_valid``, ``RELEASE.idle`` and ``RELEASE.keep`` are free in every
  cycle.

The properties are that, while ``link_up`` is high, the egress count of a
VC, a release on its way on ``tx_rls`` and the partner's held and ungranted
cells sum to the partner's 32 cells, that each counter equals the credits
granted less the cells started and the credits released as seen at the
ports (``gr_egress_credit_check``), and that a start never takes more
credits than its VC holds. Three helper invariants of the unit are proved
with them: the cover bits follow the counters, a start comes in the second
cycle of a slot, and the started VC has not been idle since its pick.

Scheduler match and admission
-----------------------------

``gr_sched_formal`` runs ``gr_sched`` with free announcements and output
frees. The configuration is free and held, every port is enabled, and
nothing is fenced or flushed. ``gr_sched_match_check`` keeps a shadow of
every VOQ (the cell counts of the announced packets and the cells taken from
the head packet) and, per output VC, the cells admitted at the dequeue of a
first cell less the cells freed. The neighbour rules are the interface's: an
announcement names a valid VC and 1 to 4 cells, and finds fewer than
``CFG.ann_depth`` packets in its VOQ, and a free returns no more cells than
were admitted. The properties are:

- no output is dequeued by two inputs in one cycle (each input names one
  VOQ, so every input is matched at most once);
- every dequeue names a VOQ that holds a cell;
- the shared use of each output (cells of each VC beyond its 16-cell reserve
  at the full build, 4 at FORMAL) admitted by the dequeues fits the shared
  pool, and so does the shared use in the scheduler's own admission counts;
- the scheduler's admission count of each output VC covers the cells
  admitted by dequeues.

This proof is a BMC of depth 8 from reset, so it is not a proof of the
invariants. An announcement in the first cycle after reset reaches ``deq``
4 or 5 cycles later at every iteration count (a lone request goes to the
oldest match), so the depth covers the first two slots of dequeues. It
does not reach a full output buffer, which needs at least 8 admitted packets at
one output. The admission checks are therefore exercised mainly in
simulation (``sched_admit_alpha8`` fills the shared pool). k-induction was
tried on an earlier form of the harness and had not finished its induction
step after two minutes, and ``abc pdr`` ran for 8 minutes on the final
harness without a result. The AIG of
the harness has 2,255 latches and 89,224 AND nodes, and both ``abc bmc3``
and ``smtbmc`` reach only about 10 steps in two and a half minutes, so a
deeper bound does not fit the CI budget either.

Class arbitration step of the scheduling bound
----------------------------------------------

The specification derives the bound ``N = K * P * (1 + S_c)`` in steps. One
of them is that at most ``S_c`` first-iteration accepts of other classes come
between two of class ``c`` at one output. ``gr_sched_class_formal`` proves
this step for ``gr_sched_class_pick`` alone, by k-induction of depth 12:

- every engine grants the class picked in the grant cycle, and the accepts
  of that class (0 to 3, one per engine, any of them the first-iteration
  one) come only in the accept cycle that follows;
- the requests of each class are free in every cycle, no class is strict,
  and the quanta are free and held.

``gr_sched_class_check`` counts, for each class ``c``, the first-iteration
accepts of other classes since the last one of ``c`` and restarts the count
whenever ``c`` has no request, a class is strict or a quantum changes. The
count must stay within ``S_c`` (the other classes' quanta, 0 read as 1).
Two helper invariants are proved with it: no deficit is above its class's
refill, and while ``c`` waits in the other class's turn, that class's
first-iteration accepts so far plus its deficit stay within its refill and
the accepts stay below it. With the limit lowered by one the proof fails,
so the bound is reached, and with the turn never ending it fails as well.

The other steps (the input's accept pointer, the class input pointer, the
VC pointer and the slot form) are not proved.

Input buffer capacity
---------------------

``gr_ibuf_capacity_formal`` runs the credit module of the input buffer
(``gr_ibuf_credit``) at the FORMAL build (32 cells, two VCs with a reserve of
4 cells each, a shared pool of 24 cells, counts of 6 bits) with the rest of
the buffer and the link partner as models. We chose the credit module over
the whole ``gr_ibuf`` because it holds every count of the sum. The held
count of the module covers the queued cells, the cells in assembly and the
cells between dequeue and free. ``gr_ibuf_capacity_check`` keeps its own
counts from the module's ports:

- the credits at the sender per VC, which rise by every grant shown on
  ``crd_grant``, fall by every presented cell and every credit given back on
  ``crd_release`` while ``crd_enable`` is high, and are void after a cycle
  with ``crd_enable`` low;
- the cells held per VC, which rise by every presented cell and fall by
  every cell freed (``release`` or ``recycle``) and every cell fenced;
- the cells out of use, which rise by fenced cells and lost free list
  entries and are cleared by a restore;
- the lost cells not yet paid back, which rise by every lost free list
  entry and fall by every freed cell and every credit given back;
- the short cells, which rise by a lost free list entry only when the cells
  held, granted and out of use after the events of that cycle already fill
  the buffer, fall like the lost cells, and clear with ``crd_enable`` low.

The free count of the module (``free_count``) includes the credits it owes
and has not yet sent. A free list entry lost while no free cell is left
unpromised becomes a debt (``debt_count``), and the free count then reads
zero (see the input buffer note, Credits and accounting).

The proof has two tasks, both bounded runs from reset with ``smtbmc`` and
yices. Task ``sum`` checks the bookkeeping:

- free count + held cells + credits at the sender + cells out of use =
  ``ibuf_cells`` + debt, compared modulo 64 (the width of the module's
  counts), which shows every cell or credit gained or lost by an event;
- the module's credit and occupancy counts equal the credits at the sender
  and the held cells;
- every grant carries 1 to 16 credits of a valid VC and is shown only while
  ``crd_enable`` is high;
- no grant is shown two cycles after a cycle with a debt (a grant picked
  before the debt arose can still be shown in the cycle between).

In this task Yosys's ``cutpoint`` makes the module's policy registers free
in every cycle (the limit per class, the shared open flag, the overdrawn
flag and the shrink history), so these properties hold for any grant
decision, not only for those of the policy.

Task ``pool`` keeps the policy and checks the bounds that make the sum exact:

- held cells + credits at the sender + cells out of use never exceed
  ``ibuf_cells`` by more than the short cells;
- the debt never exceeds the lost cells not yet paid back, nor the module's
  cells out of use;
- the shared use of all VCs (held cells and credits above the reserve) never
  exceeds the pool of 24 cells.

In the first cycle with ``crd_enable`` low the module may still count a
grant it decided and never showed, because ``crd_grant`` is masked then. In
that cycle the sum is taken with the module's credit count, which may exceed
the sender's by up to 16.

The harness assumes the rules that the RTL's own assertions state for the
neighbours:

- a cell is presented only against a credit at the sender, counting a grant
  shown in the same cycle;
- a freed cell and a fenced cell are held by their VC, and no VC is freed
  twice in one cycle;
- a credit release names at most the credits at the sender less a cell
  presented in the same cycle (the ingress cuts longer releases);
- a restore comes without a fence or a lost entry in its cycle;
- a free list entry is lost only while some cell is neither held nor out of
  use, so the list has an entry to lose;
- ``crd_enable``, the alpha codes and every event are otherwise free in every
  cycle, and the slot phase alternates from reset.

Task ``sum`` runs to 7 cycles and ``pool`` to 10. An event reaches the last
count it changes at most five cycles after it is presented: it is counted in
the next cycle, judged for a credit in the cycle after, the credit is picked
in the next second cycle of a slot and granted in the first, and the checker
counts the grant in the cycle it is shown. An event in the first cycle after
reset therefore reaches every count by cycle 6, and so does the reserve top-up
at a link rise. The ``pool`` task covers that path from the first four cycles
after reset. Neither depth reaches a full pool or a debt, which need every
cell held, granted or out of use. These are checked in simulation, with the
checker bound: ``ingress_credit_full`` fills the pool, fences at a full pool
and takes more cells out of use than the pool holds, and
``ingress_credit_lost_zero`` loses a free cell at a free count of zero (input
buffer note, Verification).

``make formal`` on ``4dd1ff1`` passed all 29 proofs in 212 s, with ``pool``
in 27 s and ``sum`` in 7 s. On a machine with a load average of 40 to 50 on 8
cores, ``pool`` took up to 102 s and ``sum`` 35 s, and the eighth cycle of
``sum`` alone took about 70 s more. With the module's helper invariants (below) asserted as well, ``sum``
took 94 s alone and once ran past the limit of 480 s, so the bounded task
leaves them out. Most of them are also assertions of the module or the checker
in every simulation.

The unbounded proof (task ``kind``, k-induction) asserts the properties of
``sum`` together with helper invariants of the module: its used and shared
copies agree with their parts, its totals with the per-VC counts, its
occupancy, credit and out-of-use counts with the checker's, its own sum with
``ibuf_cells`` modulo 64, and a picked grant carries 1 to 16 credits. It does
not finish. The module keeps redundant counts (totals beside the per-VC
counts, and used and shared copies beside their parts), and an induction step
must show them equal through chains of adders. For the step that the credit
totals equal the sums of the per-VC counts, asserted alone at depth 1, yices,
bitwuzla and z3 had no answer after 90 to 100 s. With the credit decisions cut
as well (24 flops left), yices had none after 90 s and ``abc pdr`` none after
120 s. Without credit releases the same step took 34 s, and the occupancy
total alone 4 s. On the whole harness with the policy cut, ``abc pdr`` had no
result after 15 minutes, and ABC's BDD reachability (``reach``) none after 4
minutes. The task (depth 4, policy cut) is kept in ``make formal-long``, where
it reaches its time limit and fails.

We planted faults in copies of ``gr_ibuf_credit.sv``. With the credits given
back left out of the free count update, ``sum`` fails at step 5 on the
checker's sum. With the debt hold removed from
the grant decision, the bounded runs pass, because they do not reach a debt,
and ``ingress_credit_lost_zero`` fails on the module's assertions (a credit
earned while a lost cell is owed). The credit module as it was before the
debt fails the same test on the wrapped free count, on its own cover and
sum assertions and on the checker's bound.

Checkers in simulation
----------------------

.. list-table::
   :header-rows: 1

   * - Checker
     - Bound into
     - Runs in
   * - ``gr_egress_credit_check``
     - ``gr_egress_credit``
     - every egress unit test and every top-level test
   * - ``gr_sched_match_check``
     - ``gr_sched``
     - every scheduler unit test and every top-level test
   * - ``gr_sched_class_check``
     - ``gr_sched_class_pick``
     - every scheduler unit test and every top-level test
   * - ``gr_ibuf_capacity_check``
     - ``gr_ibuf_credit``
     - every input buffer and credit unit test and every top-level test

With the egress and match checkers bound, we ran the egress tests
``egress_layout``, ``egress_full`` and ``egress_formal``, the scheduler tests
``sched_formal``, ``sched_r8``, ``sched_r8_heavy_i1`` to ``_i3``,
``sched_admit_alpha8`` and ``sched_full_short``, and the top-level tests
``top_smoke``, ``top_random``, ``top_drops``, ``top_link``,
``top_credits``, ``top_disable``, ``top_converge``, ``top_lone``,
``top_reset_random_start``, ``top_ecc_pointers``, ``top_ecc_fence`` and
``top_latency_full`` (radix 64). With the class checker added, we ran
``sched_formal``, ``sched_r8``, ``sched_r8_heavy_i2`` and ``_i3``,
``sched_full_short``, ``top_smoke``, ``top_swap`` and
``top_fairness_classes``. All passed. The other tests were not run with the
checkers.

With the capacity checker in its present form (debt, lost and short cells)
and all four checkers bound, the input buffer tests ``ibuf_r8``,
``ibuf_full`` and ``ibuf_formal``, the ingress and credit tests
``ingress_full``, ``ingress_layout``, ``ingress_credit_full``,
``ingress_credit_layout`` and ``ingress_credit_lost_zero``, and the
top-level tests ``top_smoke``, ``top_credits``, ``top_disable``,
``top_ecc_cells``, ``top_ecc_pointers``, ``top_ecc_free`` and
``top_ecc_fence`` passed on ``b13d67a``. ``top_reset``, ``top_drops``,
``top_link``, ``top_random`` and ``top_stats`` passed on ``80f74eb``, whose
checker had no short count yet. The capacity checker fired in none of these
runs. With the credits given back left out of the free count update in a
copy of the credit module, ``ingress_credit_full`` fails on the checker's
sum.

In simulation the checkers also assert the neighbour rules. After a fence
or a flush the admission checks of the affected outputs stop, because the
obufs then return cells that were never admitted by a dequeue (a flush) or
admit without a room check (a fence). The match checks go on.

Not proved
----------

- The input buffer sum is checked to a bound of 7 cycles and its bounds to
  10, not proved (see Input buffer capacity). Its checker runs in
  simulation. The link from the credit module's free count
  to the cells on the free list, in the bump region and in the holding
  register is checked only by the unit's own assertions in simulation.
- The scheduling bound itself, in first-iteration accepts or in slots, has
  no proof, only its class arbitration step. A violation needs more than
  ``N`` (8 at FORMAL with quanta 1) first-iteration accepts at one output,
  which is at least 18 cycles past the first match, and the BMC above does
  not reach that depth. The bound is checked in simulation by ``sched_r8``
  and ``top_lone``.

Results
-------

``make formal`` on commit ``09ae404``, pinned to two cores
(``taskset -c 0,1``) on a shared machine whose load average was about 33 on
8 cores:

.. list-table::
   :header-rows: 1

   * - Proof
     - Engine
     - Depth
     - Result
     - Wall time
   * - SECDED codec, 24 widths from 3 to 1,064 bits
     - ABC ``collapse`` (BDD) and ``sat``
     - combinational
     - proved at every width
     - up to 10 s each to 293 bits, 35 to 52 s at 1,024 to 1,064 bits
   * - Egress credits (``egress_credit.sby``)
     - ``smtbmc`` with yices
     - k-induction, 8 steps
     - proved
     - 39 s
   * - Class arbitration step (``sched_class.sby``)
     - ``smtbmc`` with yices
     - k-induction, 12 steps
     - proved
     - 6 s
   * - Scheduler match and admission (``sched_match.sby``)
     - ``smtbmc`` with yices
     - BMC, 8 cycles
     - no failure within the bound
     - 101 s

The whole target took 3 min 25 s of wall time, of which the width survey by
slang took about 20 s, and 3 min 27 s of CPU time (user and system). The
wall times are inflated by the load.

Each proof was also run against a fault to show that it can fail: the
codec with the decoder's range check changed from ``<=`` to ``<``, the
egress proof with the release left out of the counter update, the class
arbitration proof with a turn that never ends, and the scheduler proof with
a property that no dequeue ever happens, which fails at step 5 with a full
match of four dequeues.
