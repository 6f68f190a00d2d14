# RESET TIMING
# Placement has buffered the reset net, so the false path of the constraints
# is taken back here and the tree is timed from the clock tree on.
unset_path_exceptions -from [get_ports rst_n]
