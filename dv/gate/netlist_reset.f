+incdir+rtl/pkg
rtl/pkg/gr_pkg.sv
dv/gate/gr_gate_tb.sv
