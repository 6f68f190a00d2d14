-f rtl/gr_core.f
dv/tb/gr_tb_pkg.sv
dv/tb/gr_tb.sv
