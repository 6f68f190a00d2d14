# RESET TIMING
# Placement has buffered the reset net, so the false path of the constraints
# is taken back here and the tree is timed from the clock tree on.
unset_path_exceptions -from [get_ports rst_n]

# CLOCK LATENCY
# The ideal latency of clk only stood for the tree until it is built. It is
# taken back here so that the built tree alone sets the arrival at every flop.
unset_clock_latency [get_clocks clk]
