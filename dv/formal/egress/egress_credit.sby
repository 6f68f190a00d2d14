[tasks]
kind

[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang --ignore-assertions -I rtl/pkg rtl/pkg/gr_pkg.sv rtl/egress/gr_egress_credit.sv gr_egress_credit_check.sv gr_egress_formal.sv --top gr_egress_formal
read_verilog -formal gr_egress_prove.v
prep -top gr_egress_prove
async2sync

[files]
rtl/pkg/gr_pkg.sv ../../../rtl/pkg/gr_pkg.sv
rtl/pkg/gr_typedef.svh ../../../rtl/pkg/gr_typedef.svh
rtl/egress/gr_egress_credit.sv ../../../rtl/egress/gr_egress_credit.sv
gr_egress_credit_check.sv
gr_egress_formal.sv
gr_egress_prove.v
