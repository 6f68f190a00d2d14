-f rtl/gr_core.f
+incdir+dv/tb
dv/tb/gr_tb_pkg.sv
dv/tb/gr_tb.sv
