# CLOCK
set period 2083
create_clock -name clk -period $period [get_ports clk]

# PORT BUDGETS
# Each unit is synthesized alone, so the wires and logic on the far side of
# its ports are charged as a fifth of the period at every input and output.
# The budget holds where an inter-unit wire has a register at each end, as
# the slice to crossbar beats and selects and the statistics updates do. The
# crossbar outputs, the depth broadcast and the grants have a register at the
# sending end only and the accepts at neither end (see the architecture
# note), so their paths are judged with the unit on the other side. The
# minimum delays stand for a flop next to the port, for the hold checks after
# placement.
set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk -max [expr {0.2 * $period}] $data_inputs
set_input_delay -clock clk -min 20 $data_inputs
set_output_delay -clock clk -max [expr {0.2 * $period}] [all_outputs]
set_output_delay -clock clk -min 20 [all_outputs]

# RESET
# The asynchronous reset has no buffer tree before placement, so its recovery
# and removal checks are left to the layout, where the tree is built.
set_false_path -from [get_ports rst_n]

# CELLS
# The layout platform bars its smallest drive strengths and the scan and clock
# gate cells, so synthesis must not count on them either.
set_dont_use [get_lib_cells {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}]
