Route unit (gr_route)
=====================

Each input port has its own ``gr_route``. It looks up the output port and output
VC of every packet header that the ingress sends, from three tables held in two
banks (active and shadow). Software writes the shadow bank, and a swap makes it
active at a slot boundary. The unit answers one request per slot at a fixed
latency of four cycles and never stalls.

Tables and RAMs
---------------

Each table lives in one ``gr_ram_1r1w`` whose address is ``{bank, index}``, so
both banks share one read port and one write port per table. Every word is a
``gr_route_entry_t`` (valid, alternate, primary), 17 bits.

.. list-table::
   :header-rows: 1

   * - Table
     - Entries per bank
     - RAM words
     - Index
   * - group
     - 256
     - 512
     - target group
   * - switch
     - 64
     - 128
     - ``dst_switch``
   * - endpoint
     - 64
     - 128
     - ``dst_endpoint``

The alternate field is only used in the group table. An index at or above the
table size is a miss on lookup, is ignored on write and reads back as zero.

After reset an initialization walk writes an all-zero word to every address of
both banks, one address per cycle in all three RAMs at once. It takes 512 cycles,
after which ``init_done`` rises. No lookup, write or swap is accepted before that.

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
build. UGAL is not built yet and routes as adaptive minimal. Ordered classes are
always deterministic. The profile is read from ``shadow[bank].class_profile``
of the bank the packet latched.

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
       ``hop_phase`` is past the last phase, or the class is not in the build
   * - ``GR_DROP_DISABLED``
     - ``cfg.port_en`` of the chosen port is clear

The last phase is ``GR_MAX_HOP_PHASE`` (2) when there are three VCs per class.
With fewer VCs per class it is ``vcs_per_class - 1``, so the output VC always
exists. ``rsp.nonmin`` and ``rsp.inter_group`` are the values the egress writes
into the header (``inter_group`` passes through unchanged). When ``rsp.drop`` is
set, ``rsp.port`` is zero for a miss and the other fields are still driven.

Pipeline
--------

.. list-table::
   :header-rows: 1

   * - Cycle
     - Work
   * - 0
     - ``req`` valid. Latch the bank (the new one if ``swap`` is high in the same
       cycle), pick the target group and the table, select the class profile,
       compute the output VC, and issue the read on all three table RAMs.
   * - 1
     - RAM data. Select the chosen table's entry, check the primary and
       alternate against the port count.
   * - 2
     - Read ``depth`` of the primary and the alternate and make the adaptive
       choice.
   * - 3
     - Read the port type and enable of the chosen port and form the cause.
   * - 4
     - ``rsp`` valid from its register.

``depth`` is sampled in cycle 2. Reading all three RAMs in cycle 0 keeps the
table choice off the address path, at the cost of two spare reads per lookup.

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
     - cycle 0 of a request, ``{latched bank, index}`` in all three RAMs
   * - read
     - 2
     - CSR read
     - first cycle without a lookup after ``rt_rd``, one RAM only
   * - read
     - 3
     - post-swap copy
     - any cycle without a lookup or CSR read, ``{active, copy index}`` in all
       three RAMs
   * - write
     - 1
     - initialization walk
     - every cycle until ``init_done``
   * - write
     - 2
     - post-swap copy
     - the cycle after each copy read, ``{shadow, copy index}``, data straight
       from the RAM output
   * - write
     - 3
     - ``rt_wr``
     - the cycle it arrives, ``{shadow, index}``

The copy and ``rt_wr`` never meet, because the CSR writes only while
``rt_swap_busy`` is low. A lookup and a copy write touch different banks, so the
RAM bypass is never needed between them.

Swap and copy
-------------

``swap`` flips the active bank at the end of its cycle. From the next cycle the
unit walks the 256 indexes of the new active bank and copies each one into the
new shadow bank, so the shadow again starts as a copy of the active tables.
``swap_busy`` is high from the cycle after ``swap`` until the copy has written
its last entry and no packet that latched the old bank is left in cycles 1 to 4.
The copy needs 256 read cycles, so under a request every slot it ends about 512
cycles after the swap. A packet latches its bank in cycle 0 and reads the RAM in
that cycle, so copy writes into the old active bank cannot reach it.

``swap_busy`` is registered, so the CSR must not issue ``rt_wr`` in the same
cycle as ``swap``. An assertion checks this, and that no swap arrives while busy.

CSR reads
---------

``rt_rd`` is held until a read cycle is free and answered on ``rt_rd_rsp`` three
or four cycles after it arrives. One read may be outstanding. While the copy
runs, the read is served from the active bank, because that is what the shadow
holds once the copy ends. A read during the initialization walk answers an
all-zero (invalid) entry, which is what the walk writes. Reads at other times
come from the shadow bank.

Assertions
----------

- Requests at least two cycles apart, only after ``init_done``.
- ``rsp`` exactly four cycles after each ``req``, with known drop, cause, port
  and VC, and an output VC inside the build when not dropped.
- ``rt_wr`` only while initialized, not busy and not in a swap cycle. ``swap``
  only while initialized and not busy.
- One CSR read outstanding, answered within 8 cycles.
- At most one user of the read port per cycle. No copy before ``init_done``.

Not built yet
-------------

- UGAL: the draw of an intermediate group from the software list by a per-port
  LFSR, the comparison of ``q_min`` with ``2 q_nonmin + bias(class)``, and the
  rule that only packets entering on an endpoint port and leaving the group are
  decided. UGAL classes route as adaptive minimal meanwhile.

Verification
------------

The testbench in ``dv/unit/route`` drives the unit alone and checks it against a
model of the lookup rule above, with its own copy of both banks and of the
class profiles. It covers the initialization walk (time and invalid entries),
table writes and reads of every table, a swap with reads during the copy and a
full read-back after it, swaps in the cycle of a request and between requests
while older requests are still in the pipeline (with every group entry different
between the banks), every route outcome and cause, the clearing of ``nonmin`` at
the intermediate group, the adaptive choice with its tie rule, ordered and UGAL
classes, and a random mix of requests, writes, reads, profile and configuration
changes and swaps, and a reset with requests in flight followed by a table read
in the first cycle after it. Each response is also checked for a constant
latency of at most four cycles.

.. list-table::
   :header-rows: 1

   * - Configuration
     - Seeds
     - Tool
     - Checks passed
     - Failed
   * - FULL
     - 1, 2, 3
     - simulator
     - 17,904 to 17,976
     - 0
   * - LAYOUT
     - 1, 2, 3
     - simulator
     - 17,867 to 18,062
     - 0
   * - FORMAL
     - 1, 2, 3
     - simulator
     - 16,736 to 17,139
     - 0
   * - FULL, random start state
     - 5, 6
     - simulator
     - 17,793 to 18,010
     - 0
   * - FULL, random start state
     - 1, 2
     - Verilator
     - 17,780 to 17,783
     - 0

These runs used the RAM wrapper with its address range assertions compared at
32 bits. As committed, those assertions compare against ``DEPTH`` truncated to
the address width, which is zero for the power-of-two depths used here, so every
table access trips them and the run exits with an error although no check
fails. Eight single-line faults (tie rule, ``nonmin`` clearing, bank latch at
swap, copy target bank, global-only phase drop, read bank during the copy,
ordered classes, busy during the copy) were each caught by seed 1.
