# CLOCK
set period 2083
create_clock -name clk -period $period [get_ports clk]

# PORT DELAYS
# A unit's ports face flops of the other units, on the same clock tree, so the
# port delays are set on a virtual clock whose source latency stands for that
# tree (80 ps, the low end of the units' trees at the slow corner). Against the
# clock's own source, the minimum input delays would meet every clock tree
# latency as a hold miss that no neighbour has.
# Before the tree is built, clk carries the same 80 ps as ideal latency, so
# that both ends of a port path see one edge. Without it, synthesis charges
# the 80 ps to every input path and gives it to every output path. The hook
# syn/pnr/cts.tcl takes this latency back before the clock tree is built.
# The neighbours get a fifth of the period on either side, and the minimum
# delays stand for a flop next to the port.
create_clock -name clk_io -period $period
set_clock_latency -source 80 [get_clocks clk_io]
set_clock_latency 80 [get_clocks clk]
set port_max [expr {0.2 * $period}]
set port_min 20
set inputs [all_inputs -no_clocks]
set outputs [all_outputs]
set_input_delay -clock clk_io -max $port_max $inputs
set_input_delay -clock clk_io -min $port_min $inputs
set_output_delay -clock clk_io -max $port_max $outputs
set_output_delay -clock clk_io -min $port_min $outputs

# PORT ELECTRICAL
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 2.0 $outputs

# RESET
# The reset net has no buffers before placement, so only data pins are timed
# until then. The hook syn/pnr/cts.tcl takes this exception back before the
# clock tree is built, and recovery and removal at every flop are timed and
# repaired from there to sign-off.
set_false_path -from [get_ports rst_n]
