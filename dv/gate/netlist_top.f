+incdir+rtl/pkg
rtl/pkg/gr_pkg.sv
dv/gate/gr_core_netlist.sv
dv/tb/gr_tb_pkg.sv
dv/tb/gr_tb.sv
