Route unit (gr_route)
=====================

Each input port has its own ``gr_route``. It looks up the output port and output
VC of every packet header that the ingress sends, from three route tables and
the intermediate-group list, all held in two banks (active and shadow). Software
writes the shadow bank, and a swap makes it active at a slot boundary. The unit
answers one request per slot at a fixed latency of four cycles and never stalls.

Tables and RAMs
---------------

The tables are kept in ``gr_route_tables``, the storage half of the unit. Each
RAM is one ``gr_ram_1r1w`` with the bank as its top address bit, so both banks
of a table share one read port and one write port, and a swap only changes
that bit. Every word is a ``gr_route_entry_t`` (valid, alternate, primary), 17
bits. The list keeps its group in the primary field.

The switch and endpoint tables share the local RAM, whose address is
``{bank, endpoint, index}`` with the endpoint table in the upper half of each
bank. Either table alone is 128 words of 17 bits with both banks, 2,176 bits,
under the 4,096-bit limit above which ``gr_mem_1r1w`` maps an array to
register file macros. Held apart they were flops, 2,211 for each table in the
netlist of ``make synth ONLY='^in_slice$'`` on ``49e602c``. Together they are
256 words and map to two macros.

A fourth RAM, the draw RAM, holds a second copy of the group table's valid bit
and primary port (9 bits), so the drawn group can be looked up one cycle after
the destination without taking the group RAM's read port.

.. list-table::
   :header-rows: 1

   * - RAM
     - Contents
     - Words
     - Address
     - Macros
   * - group
     - group table, 256 entries per bank
     - 512
     - ``{bank, group}``
     - 4
   * - local
     - switch and endpoint tables, 64 entries each per bank
     - 256
     - ``{bank, endpoint, index}``
     - 2
   * - list
     - intermediate-group list, 256 entries per bank
     - 512
     - ``{bank, draw index}``
     - 4
   * - draw
     - valid and primary of the group table
     - 512
     - ``{bank, group}``
     - 4

The macros are ``fakeregfile_128x64``, counted in the netlist of
``make synth ONLY='^in_slice$'`` (Synthesis, below). The RAM depths are powers
of two, so every address a lookup can form exists in the RAM.

The tables carry no check bits (``ECC`` off in the wrappers). The
specification protects only the buffer memories, and the encoder would
otherwise sit on the write path behind ``rt_wr`` and the walk, which failed the
clock in synthesis.

The alternate field is only used in the group table. An index at or above the
table size is a miss on lookup, is ignored on write and reads back as zero.

Read ports
~~~~~~~~~~

A lookup needs exactly one read of each RAM:

- the group RAM at the target group;
- the local RAM at ``dst_switch`` or, when ``dst_switch`` is our own switch, at
  ``dst_endpoint``;
- the list at the bank's registered draw index;
- the draw RAM in cycle 1, at the group read from the list.

Both candidates of the adaptive choice come from the one group word (primary
and alternate), and the non-minimal candidate of UGAL comes from the draw RAM,
so no RAM needs two reads in a cycle and no further copy is kept. Requests are
at least one slot (two cycles) apart, so the lookups take at most every other
read cycle and the route throughput is one header per slot, as before. The
cycles left over serve the CSR read and the post-swap copy.

The compare of ``dst_switch`` with our own switch sits on the local RAM's read
address. It is the only part of the table choice on an address path, because
the group and list addresses do not depend on the choice.

Read hold and bypass
~~~~~~~~~~~~~~~~~~~~

The RAMs are built without the wrapper's read hold and write-first bypass
(``HOLD`` and ``BYPASS`` off). Every read is used in the cycle after it, by the
stage 1 registers, the copy register, the CSR read response or, for the draw
RAM, stage 2. A read never meets a write of its own word:

- a lookup reads the active bank (the incoming one in a swap cycle), and every
  write goes to the shadow bank, never in a swap cycle;
- the draw RAM is read in the bank the packet latched, which is the active bank
  in cycle 1;
- the copy reads the active bank and writes the shadow bank;
- a CSR read waits for a cycle without ``rt_wr``, so a read of the entry that
  the CSR writes in the next cycle returns the written entry.

The wrappers assert that no read meets a write of its word
(``a_no_collision``), in every simulation.

Initialization
~~~~~~~~~~~~~~

The RAMs hold nothing defined after reset, and the testbench models read X
until written. After reset an initialization walk writes an all-zero word to
every address of both banks, one address per cycle in all four RAMs at once,
including the words past a table's size. It takes 512 cycles, after which
``init_done`` rises and every entry reads invalid, as the specification
requires. No lookup, write or swap is accepted before that, and a CSR read in
the walk does not touch the RAMs.

Lookup rule
-----------

We take the target group as ``inter_group`` when ``nonmin`` is set and
``dst_group`` otherwise. A non-minimal packet whose intermediate group is our own
group has arrived there, so ``nonmin`` is cleared and the packet routes on
``dst_group`` as a minimal one. The table is then chosen as follows:

- target group not our own group: group table, primary port;
- otherwise, ``dst_switch`` not our own switch: switch table;
- otherwise: endpoint table.

For the group table, a class whose profile mode is adaptive minimal and that is
not ordered takes the alternate port when the alternate is usable and its
quantized depth is strictly lower than the primary's. Ties go to the primary.
The alternate is unusable when it equals the primary or is not a port of this
build. Ordered classes are always deterministic. The profile, the UGAL bias and
the list length are read from ``shadow[bank]`` of the bank the packet latched.

The enables (``cfg.port_en``) of the two candidates are compared before their
depths. When exactly one of them is enabled, that one is taken whatever the
depths say. The depths decide only when both are enabled, or both are disabled,
in which case the packet is dropped below. This matters after a port disable,
because the flushed output buffer of the disabled port reports depth 0 and would
otherwise win every comparison.

The output VC is ``cls * vcs_per_class + hop_phase``. The response reports a
drop with the first cause that applies, in this order:

.. list-table::
   :header-rows: 1

   * - Cause
     - Condition
   * - ``GR_DROP_MISS``
     - table entry invalid, or the primary port is not a port of this build
   * - ``GR_DROP_PHASE``
     - the chosen port is global and ``hop_phase`` is the last phase, or
       ``hop_phase`` is past the last phase (phase 3 in every build), or the
       class is not in the build
   * - ``GR_DROP_DISABLED``
     - ``cfg.port_en`` of the chosen port is clear, which happens only when
       every candidate of the packet is disabled

The last phase is ``GR_MAX_HOP_PHASE`` (2) when there are three VCs per class.
With fewer VCs per class it is ``vcs_per_class - 1``, so the output VC always
exists. A header at phase 3 is therefore always dropped, and the VC formed for it
(VC 6 for class 1, VC 12 for class 3) is never used. ``rsp.nonmin`` and
``rsp.inter_group`` are the values the egress writes into the header
(``inter_group`` passes through unchanged unless UGAL sends the packet through a
drawn group). When ``rsp.drop`` is set, ``rsp.port`` is zero
for a miss and the other fields are still driven.

UGAL
----

A UGAL class decides between the minimal and a non-minimal route only for a
packet that enters on an endpoint port (``cfg.port_type[port_index]``), does not
carry ``nonmin`` and whose destination group is not our own. Every other packet
of the class routes as adaptive minimal.

- The draw. A 16-bit LFSR (taps 16, 14, 13, 11, seed 0xACE1) advances eight
  steps per cycle, and its low byte ``r`` is XORed with the port number so that
  ports draw differently. For each bank the index ``(r * n) >> 8`` is registered
  every cycle, where ``n`` is the bank's list length with 0 taken as 1 and
  values above 256 taken as 256. The index is below ``n`` and every entry up to
  ``n - 1`` can be drawn. A request only selects its bank's registered index, so
  the 8 x 9 multiply is off the request path.
- The check. The list entry gives the group ``g``, and the draw RAM gives its
  valid bit and primary port. The draw is usable when ``g`` is neither our group
  nor the destination group, the entry is valid and the port exists.
- The choice. ``q_min`` is the depth of the port adaptive minimal mode chose and
  ``q_nonmin`` the depth of ``g``'s primary port. The packet goes non-minimal
  when the draw is usable, the minimal entry hit, and
  ``q_min > 2 * q_nonmin + bias``. As in the adaptive choice, the enables come
  first: a usable draw whose port is enabled is taken when the minimal port is
  disabled, and a draw whose port is disabled is refused when the minimal port
  is enabled. A non-minimal packet leaves with ``rsp.nonmin`` set,
  ``rsp.inter_group = g`` and ``g``'s primary port, and the phase and disable
  checks above apply to that port.

A packet whose minimal entry misses is dropped as a miss even when the draw is
usable, because there is no ``q_min`` to compare. The destination-group test can
never change a choice, since ``q_min`` is never above the depth of the
destination's primary port, but it is kept as the specification states it.

Pipeline
--------

.. list-table::
   :header-rows: 1

   * - Cycle
     - Work
   * - 0
     - ``req`` valid. Latch the bank (the new one if ``swap`` is high in the same
       cycle), pick the target group and the table, select the class profile and
       bias, decide whether UGAL applies, compute the output VC, and read the
       group, local and list RAMs.
   * - 1
     - RAM data. Select the chosen table's entry, check the primary and
       alternate against the port count, and read the draw RAM at
       ``{latched bank, g}``.
   * - 2
     - Read ``depth`` and ``cfg.port_en`` of the primary, the alternate and
       ``g``'s port, make the adaptive choice and register ``q_min``,
       ``q_nonmin`` and the enables of both UGAL candidates.
   * - 3
     - Compare for UGAL, pick the output port, read its type and form the cause.
   * - 4
     - ``rsp`` valid from its register.

``depth`` and the enables are sampled in cycle 2, so the choice and the DISABLED
check of one packet see the same enables. Every table is read in cycle 0, with
its data at the RAM output in cycle 1, as when the switch and endpoint tables
were flops, so the latency stays at four cycles. The idle latency of the core is
unchanged at 28 cycles against the limit of 32 (``top_latency_full`` on
``7766dfd``, ``make test``).

RAM port use
------------

Requests are at least one slot apart, so a lookup takes the read port in at
most one of any two cycles. The other users fit in the cycles left over.

.. list-table::
   :header-rows: 1

   * - Port
     - Priority
     - User
     - Cycle and address
   * - read
     - 1
     - lookup
     - cycle 0 of a request, ``{latched bank, word}`` in the group, local and
       list RAMs
   * - read
     - 2
     - CSR read
     - first cycle without a lookup or ``rt_wr`` after ``rt_rd``, one RAM only,
       none during the walk
   * - read
     - 3
     - post-swap copy
     - any cycle without a lookup or pending CSR read, ``{active, step}`` in
       the group, local and list RAMs
   * - write
     - 1
     - initialization walk
     - every cycle until ``init_done``
   * - write
     - 2
     - post-swap copy
     - two cycles after each copy read, ``{shadow, step}``, data from a
       register loaded from the RAM output
   * - write
     - 3
     - ``rt_wr``
     - the cycle it arrives, ``{shadow, word}``

The copy and ``rt_wr`` never meet, because the CSR writes only while
``rt_swap_busy`` is low. An assertion checks that at most one user takes each
port in a cycle.

The draw RAM is read only in cycle 1 of a UGAL request. Its write port follows
the group RAM's write port exactly (walk, copy with the group RAM's read data,
``rt_wr`` of the group table), so it never needs a copy read of its own.

Swap and copy
-------------

``swap`` flips the active bank at the end of its cycle. From the next cycle the
unit walks the 256 steps of the new active bank and copies each word into the
new shadow bank, so the shadow again starts as a copy of the active tables. A
step is a group and a list word, and the steps below 128 also copy the local
RAM, 64 switch entries and then 64 endpoint entries. ``swap_busy`` is high from
the cycle after ``swap`` until the copy has written its last entry and no
packet that latched the old bank is left in cycles 1 to 4. The copy needs 256
read cycles, so under a request every slot it ends about 512 cycles after the
swap. A packet latches its bank in cycle 0 and reads the tables
in that cycle. Its draw RAM read in cycle 1 is at the latest in the swap cycle,
and the first copy write comes three cycles after the swap, so copy writes into
the old active bank cannot reach it either.

The draw index of each bank is registered from that bank's list length, so the
length of the incoming bank must not change in the cycle before the swap. The
CSR guarantees this, because a shadow register write and a ``SWAP`` write are
separate AXI4-Lite transactions.

``swap_busy`` is registered, so the CSR must not issue ``rt_wr`` in the same
cycle as ``swap``. An assertion checks this, and that no swap arrives while busy.

CSR reads
---------

``rt_rd`` is held until a read cycle is free, one without a lookup or a table
write, and answered on ``rt_rd_rsp`` three to six cycles after it arrives. One
read may be outstanding. While the copy runs, the read is served from the
active bank, because that is what the shadow holds once the copy ends. A read
during the initialization walk answers an all-zero (invalid) entry, which is
what the walk writes. Reads at other times come from the shadow bank.

Assertions
----------

- Requests at least two cycles apart, only after ``init_done``.
- ``rsp`` exactly four cycles after each ``req``, with known drop, cause, port
  and VC, and an output VC inside the build when not dropped.
- ``rt_wr`` only while initialized, not busy and not in a swap cycle. ``swap``
  only while initialized and not busy.
- One CSR read outstanding, answered within 8 cycles, with known data.
- At most one user of the read port and of the write port per cycle. No copy
  before ``init_done``.
- A lookup reads the bank that is active after a swap in its cycle. The draw
  RAM is read only by a lookup in cycle 1, in the active bank.
- No RAM read meets a write of its word (in the wrappers).
- The incoming bank's list length is stable in the cycle before a swap.

Verification
------------

The testbench in ``dv/unit/route`` drives the unit alone and checks it against a
model of the lookup rule above, with its own copy of both banks, the class
profiles, biases and list lengths. For a UGAL packet the model does not predict
the draw. It lists, for every entry up to the list length, whether that entry
sends the packet minimally or through its group, with the port and drop the
packet would then get. A response is accepted only if it matches one of those
outcomes, so a non-minimal packet must name a listed group that qualifies.

It covers the initialization walk (time and invalid entries), table writes and
reads of every table including the list, a swap with reads during the copy and
a full read-back after it, swaps in the cycle of a request and between requests
while older requests are still in the pipeline (with every group entry different
between the banks), every route outcome and cause, the clearing of ``nonmin`` at
the intermediate group, the adaptive choice with its tie rule, ordered classes,
hop phase 3 in every class on a local and a global port and behind a miss (MISS
wins), a disabled alternate and a disabled primary given depth 0 as a flushed
buffer reports it, both candidates disabled (DISABLED), a disabled primary in a
deterministic and an ordered class (DISABLED), a random mix of requests, writes,
reads, profile, bias, list length and configuration changes and swaps, a table
read followed in the next cycle by a write of the same entry in every table
(the read must return the written entry), and a reset with requests in flight
followed by a table read in the first cycle after it. Each response is also
checked for a constant latency of at most four cycles.

``route_macros`` runs the bench on the macro-mapped build (``GR_ASAP7_MACROS``)
with the register file models, which read X until written, drive their output
only in the cycle after a read and give X when a read meets a write of its word.
It checks the walk, the dropped read hold and the dropped bypass on the RAMs
that the layout uses. Without the wait for ``rt_wr`` in the CSR read, the
read-then-write case fails in ``route_full`` (the wrapper's collision assertion
and a zero entry) and in ``route_macros`` (an unknown entry).

The UGAL cases use steady depths, so each case has one allowed outcome:

- a deep minimal port with three listed groups, where every listed group must
  be drawn in 90 packets and no other;
- ``q_min`` equal to ``2 q_nonmin + bias`` (minimal) and one above it
  (non-minimal) for biases 0, 3, 6 and 9;
- a list holding only our group, only the destination group, a group with an
  invalid entry or one whose port is outside the build (minimal), and one usable
  with one invalid group (both outcomes seen, the invalid one never taken);
- list lengths 0, 2 and 4 over a longer list (only the first entries drawn);
- an ordered UGAL class, a deterministic class, a packet from a local port, a
  flagged packet and a packet for our own group (none decided);
- a non-minimal global hop at the last hop phase (PHASE) and one phase earlier;
- a disabled non-minimal port at depth 0 beside a deep minimal port (minimal), a
  disabled minimal port at depth 0 beside a deeper non-minimal port
  (non-minimal), and both disabled (dropped, DISABLED);
- twelve swaps back to back during UGAL traffic, the banks alternating between
  a variant that goes non-minimal through one group with bias 1 and one that
  stays minimal with bias 13 and a different list and table, so a packet that
  mixed a bias, list or table of the two banks would get another port, flag or
  intermediate group.

The results below are from ``make test ONLY='^route' SEED=N`` on ``7766dfd``,
with ``route_full_vl`` from ``make test-long``. The FORMAL row is the same bench
run alone with ``TB_CFG=GR_CFG_FORMAL``.

.. list-table::
   :header-rows: 1

   * - Test
     - Configuration
     - Seeds
     - Simulator
     - Checks passed
     - Failed
   * - ``route_full``
     - FULL
     - 1, 2, 3
     - simulator
     - 24,511 to 24,608
     - 0
   * - ``route_layout``
     - LAYOUT
     - 1, 2, 3
     - simulator
     - 24,573 to 24,676
     - 0
   * - ``route_macros``
     - FULL, macros
     - 1, 2, 3
     - simulator
     - 24,511 to 24,608
     - 0
   * - ``route_full_vl``
     - FULL
     - 1
     - Verilator
     - 24,412
     - 0
   * - (outside the list)
     - FORMAL
     - 1
     - simulator
     - 17,502
     - 0

The FORMAL build has two classes, so the directed UGAL cases are skipped there
and UGAL is covered by the random mix only.

Six single-line faults in the UGAL logic were run against ``route_full``. The
comparison at the limit, the length of 0, the bias of the latched bank and the
endpoint-port condition were caught. Reading the draw RAM in the active bank
instead of the latched one, and dropping the destination-group test, are
equivalent faults. The active bank equals the latched bank in cycle 1, and the
destination group never qualifies, as noted above.

The unit before the disabled-port rule fails the new adaptive and UGAL cases
with a disabled candidate (it chose the disabled port at depth 0), and passes
the phase 3 cases, which it already dropped. The top-level test
``top_route_rules`` fails on that unit and passes on this one.

Line coverage of the seed 1 run at LAYOUT (``cov_route``, run alone through the
script of ``make coverage`` on ``7766dfd``) reaches every line of ``gr_route.sv``
and every line of ``gr_route_tables.sv`` outside functions (99 of 112 lines,
and 37 of 37 branches). The 13 lines counted as never run are inside functions,
which Verilator inlines without counting.

Synthesis
---------

``make synth ONLY='^in_slice$'`` synthesizes the input slice at full parameters
on the slow corner at 2,083 ps. We ran it on ``49e602c``, with the switch and
endpoint tables in flops, and on ``7766dfd``. Later runs of
``make synth ONLY='^(in_slice|out_slice)'`` on ``6cd4e8f`` and ``f43e588``
have the same route RTL as ``7766dfd`` and a changed input buffer.

.. list-table::
   :header-rows: 1

   * - Commit
     - Worst slack (ps)
     - Estimate slack (ps)
     - Failing endpoints
     - Cells
     - Flops
     - Macros
     - Area (um²)
   * - ``49e602c``
     - -233.5
     - 23.9
     - 123
     - 134,789
     - 21,251
     - 82
     - 90,385.8
   * - ``7766dfd``
     - -372.1
     - 4.8
     - 188
     - 115,936
     - 16,722
     - 84
     - 88,293.9
   * - ``6cd4e8f``
     - -256.9
     - 4.6
     - 59
     - 116,293
     - 16,746
     - 84
     - 88,322.5
   * - ``f43e588``
     - -423.5
     - 4.2
     - 620
     - 119,467
     - 16,791
     - 84
     - 88,679.6

Counted by register and macro names under ``u_route`` in the two netlists, the
route unit drops from 4,859 flops to 330 and goes from 12 macros to 14, so the
full build loses about 290 K flops and gains 128 macros. On ``49e602c`` one
route path failed before repair, ``rt_swap`` into the read of the switch and
endpoint flop arrays (-31.3 ps). On ``7766dfd`` no route endpoint fails.
On ``6cd4e8f`` the route unit has 330 flops and one route group fails
before repair, the LFSR's draw byte into the draw index (-45.4 ps on 4
endpoints). On ``f43e588`` it has 331 flops and no route endpoint fails.
The route RTL is the same in these commits, so both differences come from
the netlist around the unit.

Every other failing group is in the input buffer, but for an ingress group of
-3.6 ps on ``49e602c``. The input buffer's RTL is the same in the two commits.
Its worst group, from the free list macro into the enables
of the cell RAM macros, went from -233.5 ps to -372.1 ps, and the input
buffer's free list flush state appeared at -240.5 ps. Two runs of the same
route logic gave identical figures, so the change comes from the different
netlist around those paths, not from run-to-run noise.
