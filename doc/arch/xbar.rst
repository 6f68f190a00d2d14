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

The three register stages follow the architecture: the input buses, the same
buses again half way across the array, and the outputs. No stage holds
per-output partial results, so the flop count grows with the ports rather
than with ports times groups.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Register
     - Logic in front of it
   * - t
     - ``in_q``, ``in_valid_q``, ``sel_valid_q``, ``sel_src_q``
     - none (input buses and selects)
   * - t+1
     - ``bus_q``, ``bus_valid_q``, ``mid_sel_valid_q``, ``mid_sel_src_q``
     - none (wire from the array edge to its middle)
   * - t+2
     - ``out_q``, ``out_valid_q`` in each ``gr_xbar_out``
     - one full tree per output over all input buses

A beat on ``in_beat`` in cycle t is on ``out_beat`` in cycle t+3. The last
stage holds the six mux levels of a 64:1 tree plus the wire from the middle
of the array to the far edge.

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
   * - stage 2 flops (the same again, half way across)
     - 35,968
   * - stage 3 flops (64 beats and valids)
     - 35,520

``make synth`` times the whole crossbar (``xbar``) and one output tree with
its register (``xbar_out``) at full parameters. Both meet 480 MHz before
repair and in the layout estimate, and the figures are in the Synthesis
section of the results. Placement and the wires across the array are not in
those figures.

The output register has no register behind it in the output buffer, which
forms the context index from the beat in its arrival cycle. The flat
synthesis of the layout build (``make pnr-netlist`` on ``11014f0``) is the
only run that times this wire. There the path from an output's valid flop
to the context RAM's read register misses the clock by 11.0 ps before
repair, on 2 endpoints, and the layout estimate of the whole netlist meets
the clock.

Assertions
----------

- Select valid is never X, and a valid select has a known source in range.
- A valid select names an input whose beat is valid.
- A select seen on beat 0 is held, with the same source, for beat 1.
- No input is selected by two outputs in one cycle.
- A valid output beat had a valid select three cycles earlier.

Each output tree checks its own select:

- In ``gr_xbar_out``, a valid select is known (and in range in a build whose
  port count is not a power of two), and a valid output register was loaded
  from a valid select of a valid input. The selected input's valid is read
  apart from the tree for this.
- In ``gr_xbar_tree``, the result equals the leaf that the select names,
  compared every cycle. The tree takes the clock and reset for this check
  alone.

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

- Placement and timing of the whole crossbar with its wires have not been
  run.
- Port disable needs nothing here, because the scheduler masks a disabled port.
