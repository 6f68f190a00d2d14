Statistics and port disable
===========================

The 64-bit counters of the ``STATS`` window live in ``gr_stats``, in small
RAMs next to the register path. Each port slice holds a ``gr_stats_acc`` with
narrow accumulators, one per class and counter kind of its side, and flushes
one of them per cycle into ``gr_stats`` as an ``st_upd`` record. No 64-bit
adder sits in the slices. ``gr_stats`` also runs the port disable sequence.

Slice accumulators
------------------

The input slice counts packets received, bytes received and input drops. The
output slice counts packets sent, bytes sent, output drops, CE marks and
stall cycles. Each accumulator adds the increments of every cycle.

.. list-table::
   :header-rows: 1

   * - Side
     - Kinds
     - Accumulators (4 classes)
     - Flush period
   * - input
     - rx packets, rx bytes, rx drops (both drop inputs)
     - 12
     - 13 cycles
   * - output
     - tx packets, tx bytes, tx drops (both drop inputs), ECN marks, stall
     - 20
     - 21 cycles

A slot counter walks the accumulators in order and sends the one it points
at, then restarts that accumulator at the increment of the same cycle, so no
count is lost. The last slot of every round sends nothing. ``gr_stats`` uses
that gap to read a bank, as described below. A record is sent only when the
accumulator is not zero, and it leaves the slice through a register.

The accumulators are ``GR_STAT_ACC_W`` = 16 bits wide. At most one packet
record arrives per cycle, and a packet has at most
``gr_max_pkt_bytes(CFG)`` bytes (2,048 in the full build), so a byte
accumulator gathers at most 2,048 times 21, or 43,008 bytes, between two
flushes, below 2^16. The other kinds gain at most 2 per cycle. An elaboration check
refuses a configuration where the largest packet times the period does not
fit, and an assertion checks the packet length.

Counter banks
-------------

Every port has two banks in ``gr_stats``, one per side, each a
``gr_ram_1r1w`` of 64-bit words (12 words on the input side, 20 on the
output side). Word ``c * kinds + i`` holds class ``c`` and kind ``i`` of the
side, in the order of the table above. The two banks of all ports together
take one update from every slice in every cycle, which is the worst case of
every port counting every slot.

Each bank is a three-stage read-modify-write pipeline:

- stage 0 reads the word named by the update,
- stage 1 adds the accumulator value to the low 32 bits and registers the
  sum with its carry,
- stage 2 adds the carry to the high 32 bits and writes the word back.

A 64-bit add in one stage failed the 480 MHz clock of synthesis by 164 ps,
and split at bit 32 it meets it with 140 ps to spare. A counter is flushed
once per round of its slice, so a new update never reads a word whose
write-back is still in the pipeline, which an assertion checks. A register
read can still meet a write of its word, and the wrapper returns the word
being written. Statistics are not among the protected memories, so the
words carry no check bits (``ECC`` = 0).

Every bank is cleared by the wrapper's initialization walk, all banks at
once, so ``init_done`` rises 21 cycles after reset. Updates before
``init_done`` are dropped, and no traffic flows before it.

A counter shows an event within 26 cycles (one cycle into the
accumulator, at most 21 to its flush, the slice register and the three bank
stages), well inside the 256 cycles of the specification.

Register reads
--------------

``STATS[p][c][k]`` is at ``0x8000 + 8(16(4p + c) + k)``. Address bit 15
selects the window and bits 14 to 2 give the port, class, kind and word.
Kinds 8 to 15, ports past the last, classes past the last and every write
answer ``err`` with data 0.

A low-word read waits for a cycle in which the bank it needs gets no update
(at most one flush round, 21 cycles), reads the whole 64-bit word there, and
answers with the low 32 bits while latching the high 32 bits. A high-word
read answers the latched value at once, whatever its address. The 64-bit word
is read in one cycle, and a write of the same word in that cycle is passed
through by the wrapper bypass, so a low-then-high pair never tears.

Port disable sequence
---------------------

``port_active`` is what the datapath sees as ``cfg.port_en``. It is a
register, loaded with ``port_en`` and cleared for every port whose disable
sequence runs or waits, so it falls in the cycle after software clears the
enable and rises only after the sequence.

A sequence starts when an active port loses its enable. The port's
``disable_busy`` is set and it joins the queue. One sequence runs at a time,
and the lowest queued port goes next.

.. list-table::
   :header-rows: 1

   * - State
     - Action
     - Leaves when
   * - ``SEQ_IDLE``
     - takes the next queued port
     - a port is queued
   * - ``SEQ_DRAIN``
     - waits with the port masked
     - ``GR_DRAIN_CYCLES`` (64) have passed, then sends ``fl_cmd``
   * - ``SEQ_RISE``
     - waits for the units to raise busy
     - 4 cycles have passed
   * - ``SEQ_FLUSH``
     - waits for the flush
     - ``fl_busy`` is low, then sets ``disable_flushed``, clears
       ``disable_busy`` and pulses ``disable_done``

``fl_cmd`` leaves 65 cycles after the port was masked when no other sequence
runs. Every unit raises its busy within two cycles of the command and
``gr_core`` registers the OR, so ``fl_busy`` is first looked at four cycles
after the command. ``disable_flushed`` clears when the port is enabled again.
An enable written while the sequence runs takes effect when it ends.

Verification
------------

The unit test drives ``P`` input and ``P`` output accumulators into
``gr_stats``. It counts every event in a 64-bit model straight from the slice
inputs and checks every low-then-high read pair against the model value 40
cycles before the request and at the answer. Once traffic stops, every
counter must read exactly.

.. list-table::
   :header-rows: 1

   * - Test
     - Build
     - Covers
   * - ``stats_r8``
     - 8 ports
     - random rates with reads, worst case (every input every cycle, longest
       packets) with byte counters passing 2^32 and a packet counter wrapping
       at 2^64, latched high word, unmapped addresses, disable sequences with
       a fake ``fl_busy``, a second reset clearing full counters
   * - ``stats_full``
     - 64 ports
     - the same at full size
   * - ``stats_layout_vl``
     - layout build, second simulator
     - the same
