# The gate optimization of Verilator took about 400 s of CPU on the output buffer bench and
# 170 s on the input buffer bench, whose test process is one long function. Without it the
# output buffer bench verilates in 25 s.
-fno-gate
