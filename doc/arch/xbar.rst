Crossbar (gr_xbar)
==================

``gr_xbar`` moves one beat per cycle from every input slice to every output
slice. Each output owns a multiplexer tree over all inputs (``gr_xbar_out``),
built by hand from 2:1 muxes (``gr_xbar_tree``), so synthesis sees the same
structure we time and never turns the select into a shifter. The output trees
are identical modules, so synthesis can take one at full parameters and reuse
it. The tree covers the whole ``cell_beat_t`` (data, sideband, ``valid`` and
``beat``). The select for an output arrives with the beat it names and travels
down the pipeline with it.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Signal
     - Direction
     - Use
   * - ``in_beat[P]``
     - in
     - beat from each input slice (``cell_beat_t``)
   * - ``sel[P]``
     - in
     - per output, the input to take (``xb_sel_t``), aligned with that input's beat
   * - ``out_beat[P]``
     - out
     - beat to each output slice, ``GR_XBAR_LAT`` (3) cycles after it entered

Pipeline
--------

The select is split in two. The low ``LOW_W = ceil(log2(P) / 2)`` bits pick a
member within a group of ``2**LOW_W`` inputs, and the remaining high bits pick
the group. The low half gets the extra bit when the select width is odd.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Register
     - Logic in front of it
   * - t
     - ``in_q``, ``in_valid_q``, ``sel_valid_q``, ``sel_src_q``
     - none (input buses and selects)
   * - t+1
     - ``mid_q[group]``, ``mid_valid_q``, ``mid_group_q`` in each ``gr_xbar_out``
     - one tree per group, over the group's members
   * - t+2
     - ``out_q``, ``out_valid_q`` in each ``gr_xbar_out``
     - one tree over the group winners

A beat on ``in_beat`` in cycle t is on ``out_beat`` in cycle t+3.

At full size (64 ports) both halves are 8:1 trees of three mux levels, so the
two register-to-register stages have the same logic depth and differ only in
wire. In the layout build (8 ports) the split is 4:1 then 2:1.

Payload flops have no reset. Every valid bit and select is reset, and each
stage's valid is the AND of the previous stage's reset flops and the muxed
input valid, so a stale or X payload never shows as valid after reset.

Cost at full size
-----------------

A ``cell_beat_t`` is 554 bits at full size (512 data, 40 sideband, valid and
beat).

.. list-table::
   :header-rows: 1

   * - Item
     - Count
   * - 2:1 mux bits (64 outputs x 63 muxes x 554 bits)
     - 2,233,728
   * - stage 1 flops (64 beats, 64 valids, 64 selects of 7 bits)
     - 35,968
   * - stage 2 flops (64 outputs x 8 groups x 554, plus valid and group select)
     - 283,904
   * - stage 3 flops (64 beats and valids)
     - 35,520

One output (``gr_xbar_out`` at 64 ports, 554-bit beats) was synthesized alone
for the slow ASAP7 corner at 2,083 ps. It came to 25,664 cells, 4,990 of them
registers, with an area of 4,136 um2 and 516 ps of slack by the synthesis
estimate. That estimate has no wire from the input registers across the
array, which is the part the middle register is there to absorb. The whole
crossbar is 64 of these plus the stage 1 registers, about 0.27 mm2.

The middle register holds eight group winners per output, which is most of the
flop count. We keep it because it is the only way to cut a 64:1 tree halfway
with equal depth on both sides. A cheaper alternative is to register the input
buses a second time halfway across the array and put the whole tree in the last
stage. That saves about 250,000 flops but leaves six mux levels plus the
longest wire in one cycle. The slack above suggests the logic would fit, but the wire has not
been measured, so we have not made the change.

Assertions
----------

- Select valid is never X, and a valid select has a known source in range.
- A valid select names an input whose beat is valid.
- A select seen on beat 0 is held, with the same source, for beat 1.
- No input is selected by two outputs in one cycle.
- A valid output beat had a valid select three cycles earlier.

Verification
------------

The unit testbench (``dv/unit/xbar``) drives a random permutation every slot,
with random input load and idle outputs, and slots that start at either clock
phase. A delay-line model gives each output the selected input's beat three
cycles later, and every output is compared in every cycle, idle outputs
included. Random payload on idle inputs checks that nothing leaks through.

.. list-table::
   :header-rows: 1

   * - Config
     - Simulator checks
     - Verilator checks
   * - R8
     - 148,041 passed, 0 failed
     - 148,041 passed, 0 failed
   * - FULL
     - 1,184,321 passed, 0 failed
     - 1,184,321 passed, 0 failed

The LAYOUT, R16 and FORMAL configurations also pass in the simulator.

Not built yet
-------------

- Placement and timing of the whole crossbar with its wires have not been run.
- Port disable needs nothing here, because the scheduler masks a disabled port.
