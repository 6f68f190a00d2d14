Memory protection and error collection
======================================

Every RAM of the core sits behind one of two wrappers, ``gr_ram_sp`` and
``gr_ram_1r1w``. With ``ECC`` set (the default) a wrapper encodes each word on
write with an extended Hamming code and decodes and corrects it on read, in
the same cycle as the read data, so the one-cycle read latency is unchanged.
The stored word is ``{check bits, data}`` with the data in the low bits, and
it is held in the array ``mem`` of the storage module ``u_mem``. The storage
module only sees a wider word.

``gr_ecc`` counts the errors that the ibufs and obufs report and raises the
interrupt causes.

SECDED code
-----------

For ``WIDTH`` data bits we use ``r`` Hamming bits, the smallest ``r`` with
2^r >= ``WIDTH`` + r + 1, and one parity bit over the whole word. Data bit
``i`` takes the ``i``-th code position (counting from 1) that is not a power
of two, and Hamming bit ``j`` is the parity of the data bits whose position
has bit ``j`` set. The stored word is ``{parity, hamming[r-1:0], data}``.

Both wrappers use the same codec in ``rtl/ecc``. The package
``gr_secded_pkg`` holds the two constant functions of the code,
``hamming_bits`` (``r`` for a data width) and ``data_position`` (the code
position of a data bit). The encoder ``gr_secded_enc`` and the decoder
``gr_secded_dec`` are purely combinational modules with a ``WIDTH``
parameter, and the decoder recomputes the Hamming bits of the stored data
through an encoder of its own.

.. list-table::
   :header-rows: 1

   * - Module
     - Port
     - Direction
     - Use
   * - ``gr_secded_enc``
     - ``data[WIDTH-1:0]``
     - in
     - word to be written
   * - ``gr_secded_enc``
     - ``check[r:0]``
     - out
     - ``{parity, hamming}``, stored above the data
   * - ``gr_secded_dec``
     - ``word[WIDTH+r:0]``
     - in
     - stored word ``{parity, hamming, data}``
   * - ``gr_secded_dec``
     - ``data[WIDTH-1:0]``
     - out
     - data with a single flipped data bit corrected
   * - ``gr_secded_dec``
     - ``flip[WIDTH+r:0]``
     - out
     - the one bit to flip back in the stored word, zero unless corrected
   * - ``gr_secded_dec``
     - ``err[1:0]``
     - out
     - ``{uncorrectable, corrected}``, not gated by a read

The wrapper gates ``err`` with the cycle after a read to form ``rd_err``. Only
the scrubber of ``gr_ram_1r1w`` uses ``flip``, to build its write-back word.

The encoder takes the parity bit straight from the data bits whose position
has an even number of ones. That is the parity of the whole word, because a
data bit enters it once directly and once for every Hamming bit that covers
it. Each check bit is then one flat XOR of data bits, and no check bit waits
for another. The decoder compares the syndrome with each data position to
find the bit to flip. Every position up to ``WIDTH + r`` holds a data or check
bit, so a single compare against that bound tells a correctable word from an
uncorrectable one.

.. list-table::
   :header-rows: 1

   * - Syndrome
     - Word parity
     - ``rd_err``
     - Data returned
   * - zero
     - good
     - ``00``
     - as stored
   * - zero or a power of two
     - bad
     - ``01`` (corrected)
     - as stored (a check bit flipped)
   * - a data position
     - bad
     - ``01`` (corrected)
     - that bit flipped back
   * - past the last data position
     - bad
     - ``10`` (uncorrectable)
     - as stored
   * - nonzero
     - good
     - ``10`` (uncorrectable)
     - as stored

``rd_err`` is high for one cycle, the cycle after the read, while ``rdata``
holds the word until the next read. A cell word of the full build carries 12
check bits.

Write port
----------

``gr_ram_1r1w`` has three writers: the owner, the initialization walk and the
scrubber's write-back. Each is encoded on its own before the select, and the
owner's ``wr_en`` drives only the last level of the select, because it comes
late from the owner's logic. The walk writes encoded zero, which is all zeros,
and the write-back word is a whole code word held in a register (see
Scrubber). The only encoder on a write path is therefore the one on
``wr_data``. An owner write during the walk would win over the walk, and an
assertion forbids it.

Read hold
---------

The macros give a defined output only in the cycle after a read, but several
owners take the read data later than that. For example, the output buffer
sends beat 1 of a cell from the cell RAM output two cycles after the read, and
the input buffer writes a word of its tail RAM as a link address some cycles
after reading it. With the read data of both wrappers forced to X outside the
cycle after each read, ``obuf_r8``, ``ibuf_r8`` and ``top_smoke`` failed, and
``ibuf_r8`` failed with only the 1R1W wrapper forced. The last word read is
therefore still held in flops:

.. list-table::
   :header-rows: 1

   * - Wrapper
     - Where the word is held
   * - ``gr_ram_sp``
     - in ``gr_mem_sp``, before the decoder
   * - ``gr_ram_sp`` with ``READ_STAGE``
     - in ``gr_mem_sp``, before the decoder, and in the wrapper after it
   * - ``gr_ram_sp`` with ``ARRAY_STAGE``
     - in the wrapper, before the decoder (``HOLD`` of ``gr_mem_sp`` is 0)
   * - ``gr_ram_1r1w`` without the scrubber
     - in ``gr_mem_1r1w``, before the decoder
   * - ``gr_ram_1r1w`` with the scrubber
     - in the wrapper, after the decoder (``HOLD`` of ``gr_mem_1r1w`` is 0)

A scrubbed wrapper must hold the corrected word anyway, because a scrub read
replaces the array output. Its storage module keeps no second copy, and an
assertion checks that the wrapper takes the array word only in the cycle
after a read. An owner that takes the read data only in that cycle would let
the other two forms drop their hold as well.

Registered decode
-----------------

In the default wrapper the decoder sits between the macro output and the
owner's logic in the cycle after the read, and it takes about 600 ps of the
slice paths that still fail before repair (the link RAM reads of both
buffers). With ``READ_STAGE`` set, the corrected word and ``rd_err`` are
registered after the decoder and appear two cycles after the read. The
register holds the word until the next read, and in the two-port wrapper it
is the only hold. An owner must move its use of the read data one cycle
later. The input buffer's free list RAM (with the scrubber) and the output
buffer's cell RAM set it, and the input buffer and output buffer notes
describe how each absorbs the cycle.

``ARRAY_STAGE`` of ``gr_ram_sp`` registers the array word ahead of the
decoder instead. The data and ``rd_err`` also come two cycles after the
read, but the decode starts at flops and ends at the owner's logic. It suits
an owner that takes the word a cycle after it leaves the array anyway, as
the input buffer's dequeue does with its cell RAM. There the register takes
the place of the storage's read hold, and the flop count stays the same.

On the macros, the storage module behind an array stage keeps no hold
(``HOLD`` 0). ``gr_ram_sp`` passes ``HOLD`` only in the macro-mapped build,
because the storage stand-ins of the SECDED proof have no such parameter and
the flop array holds its word anyway. Behind ``READ_STAGE`` the storage keeps
its hold. Without it the output slice had 1,077 fewer flops but +2.5 ps
instead of +7.1 ps in the layout estimate, with the macro row select at the
head of the decode path (the output buffer note gives the run).

Wrapper ports
-------------

Both wrappers keep their earlier ports and behaviour. The new ones are:

.. list-table::
   :header-rows: 1

   * - Port or parameter
     - Wrapper
     - Use
   * - ``ECC`` (parameter, 1)
     - both
     - SECDED on. With 0 the word is stored bare and ``rd_err`` is 0.
   * - ``SCRUB`` (parameter, 0)
     - 1r1w
     - scrubber on
   * - ``INIT`` (parameter, ``SCRUB``)
     - 1r1w
     - initialization walk on
   * - ``READ_STAGE`` (parameter, 0)
     - both
     - register after the decoder, read data and ``rd_err`` two cycles after
       the read
   * - ``ARRAY_STAGE`` (parameter, 0)
     - sp
     - register ahead of the decoder, read data and ``rd_err`` two cycles
       after the read. Not with ``READ_STAGE``.
   * - ``rd_err[1:0]``
     - both
     - ``{uncorrectable, corrected}`` of the read, with the read data
   * - ``scrub_en``, ``scrub_interval``
     - 1r1w
     - ``cfg.scrub_enable`` and ``cfg.scrub_interval``
   * - ``scrub_err[1:0]``
     - 1r1w
     - ``{uncorrectable, corrected}`` of a scrub read, one cycle
   * - ``scrub_hold``
     - 1r1w
     - the owner must keep ``rd_en`` low in the next cycle
   * - ``init_done``
     - 1r1w
     - the walk has written every word. High from reset when ``INIT`` is 0.

Tied to zero, ``scrub_en`` turns the scrubber off. A ``scrub_interval``
below 2 acts as 2.

Initialization walk
-------------------

With ``INIT`` set, the wrapper owns the write port after reset and writes an
encoded zero into one word per cycle, so ``init_done`` rises ``DEPTH`` cycles
after reset. The deepest pointer RAM (the ibuf link RAM, 1,024 words in the
full build) just fits the 1,024-cycle budget. The owner must not write before
``init_done``, which an assertion checks. Cell RAMs are not walked, because
every cell word is written before it is read.

Scrubber
--------

With ``SCRUB`` set and ``scrub_en`` high, the scrubber walks the addresses in
order. It reads a word in a cycle where the owner does not read, checks it in
the next cycle and reports the result on ``scrub_err``. An idle RAM is swept
once every 2 ``DEPTH`` cycles. A corrected word is written back
when the write port is free. The write-back word is the stored word with its
one bad bit flipped back, which is already a valid code word, so it needs no
encoder. Two races are handled:

- A scrub read that meets a write to the same address (owner or write-back)
  is discarded, because the macros leave that read undefined.
- The write-back is dropped when the owner writes the address between the
  scrub read and the write-back, so old data never overwrites a new word.

The scrubber does not read while a write-back waits. An uncorrectable word is
reported and left alone.

When the owner reads in every cycle, the scrubber counts the owner reads that
took a cycle it wanted. Once the count reaches ``scrub_interval`` it raises
``scrub_hold`` for one cycle, and the owner must leave the read port free in
the next cycle. An owner that never reads in two cycles in a row never sees
``scrub_hold``.

Same-address bypass
-------------------

A read of the address being written in the same cycle returns the written
word. The bypass keeps the encoded word of whichever source wrote (owner,
walk or write-back) and decodes it like an array word, so it reports no error.
The address compare only sets ``bypass_sel_q``, and ``bypass_q`` loads the
encoded write word on every read (on every cycle in a scrubbed wrapper), so
the compare is not in front of the encoder.

Error counters
--------------

``gr_ecc`` forms eight event bits per port from ``ib_ecc`` and ``ob_ecc`` in
``ECC_COUNT`` order (input cell corrected and uncorrectable, input pointer,
output cell, output pointer) and keeps the 32-bit saturating counters in a
RAM of ``CFG.ports`` words of eight counters (``u_count_ram``).

We chose a RAM over flops because 64 ports of eight 32-bit counters are
16,384 flops with 512 incrementers, while the RAM needs one row of eight
saturating adders. Each port keeps a small pending count per kind instead,
``$clog2(2P + 1)`` bits wide (8 bits in the full build). A walker takes one
port a cycle. In stage 0 it reads the port's word and takes its pending
counts, and in stage 1 it adds them and writes the word back. A register
request takes the walker's slot for its port, so a port is visited at least
every 2P cycles (register requests are at least three cycles apart), and the
pending counts never saturate at one event per kind per cycle. An assertion
checks this. The counter words carry no check bits (``ECC`` = 0), because the
adders sit in the loop from the RAM output back to its input.

Register access
---------------

``reg_req`` for ``0x2000 + 32p + 4k`` is decoded inside ``gr_ecc``. A read
returns the RAM word plus the pending count, so it sees every event before
the cycle its port entered stage 0. A write clears the counter. Events of
that same cycle stay pending, so a clear that meets an event leaves 1.
Addresses outside the window or past the last port answer ``err`` with data
0. The answer comes three cycles after the request once the counter RAM is
initialized (``P`` cycles after reset), and requests are held until then.

``irq_corr`` and ``irq_uncorr`` are registered ORs of the corrected and
uncorrectable events of all ports, one cycle after the events.

Verification
------------

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``ecc_ram``, ``ecc_ram_vl``
     - single and double flips in ``u_mem.mem`` of both wrappers (every single
       and every pair on one 57-bit word), the stored
       layout against a textbook encoder, the bypass, the walk, scrub
       correction and write-back, the write-back races, ``scrub_hold``
       under a read every cycle, random traffic with flips
   * - ``dv/formal/secded/wrappers/secded.sby``
     - a proof, for every data word, that both wrappers correct every single
       flip and report every double flip, at 11 data bits (tasks ``sp_11``
       and ``tp_11``, four to seven minutes each, ``make formal-long``). The
       storage module is replaced by one that flips the bits named by the
       read address. The codec alone is proved at every ECC width by
       ``make formal`` (``doc/arch/formal.rst``).
   * - ``mem_macros``, ``mem_flops``
     - the storage modules on macro tiles and on flops against a reference
       array, including a tiled 1R1W array without the read hold, which is
       checked only in the cycle after each read
   * - ``ecc_count_r8``, ``ecc_count_full``, ``ecc_count_formal_vl``
     - counts against a model at low rates and at every event every cycle,
       reads and clears back to back, a clear meeting an event, saturation,
       unmapped addresses, interrupt pulses

The move of the code into ``rtl/ecc`` left the logic of the wrappers as it
was. We synthesized six wrapper configurations from the old and the new
sources with the storage modules as black boxes: single-port at 554 bits, at
57 bits with ``READ_STAGE`` and at 57 bits without ``ECC``, and two-port at
57 bits with the scrubber, at 57 bits with ``READ_STAGE`` and at 554 bits.

.. list-table::
   :header-rows: 1

   * - Check on the new sources
     - Result
   * - ``ecc_ram``
     - 46,469 passed, 0 failed, as before the move
   * - ``ecc_ram_vl``
     - 46,638 passed, 0 failed
   * - ``secded.sby`` tasks ``sp_11`` and ``tp_11``
     - proved
   * - ``mem_macros``, ``mem_flops``
     - 35,100 and 36,166 passed, 0 failed
   * - ``ibuf_r8``, ``obuf_r8``, ``stats_r8``, ``ecc_count_r8``
     - passed
   * - ``top_ecc_cells``, ``top_ecc_pointers``
     - 18,561 and 18,854 passed, 0 failed
   * - synthesis of the six configurations
     - the same netlist from the old and the new sources
   * - equivalence of the new netlist with the old RTL, from reset
     - equivalent
