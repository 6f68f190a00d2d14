rtl/pkg/gr_pkg.sv
+incdir+rtl/pkg
rtl/xbar/gr_xbar_tree.sv
rtl/xbar/gr_xbar_out.sv
rtl/xbar/gr_xbar.sv
dv/unit/xbar/tb.sv
