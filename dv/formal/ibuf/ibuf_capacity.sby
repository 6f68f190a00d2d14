[tasks]
sum
pool
kind

[options]
sum: mode bmc
sum: depth 7
pool: mode bmc
pool: depth 10
kind: mode prove
kind: depth 4

[engines]
smtbmc yices

[script]
read_slang --ignore-assertions -I rtl/pkg rtl/pkg/gr_pkg.sv rtl/common/gr_rr_arb.sv rtl/ibuf/gr_ibuf_credit.sv gr_ibuf_capacity_check.sv gr_ibuf_capacity_formal.sv --top gr_ibuf_capacity_formal
~pool: read_verilog -formal gr_ibuf_capacity_prove.v
pool: read_verilog -formal -DPOOL gr_ibuf_capacity_prove.v
prep -top gr_ibuf_capacity_prove
flatten
~pool: cutpoint w:u_harness.u_credit.limit_q w:u_harness.u_credit.shared_open_q w:u_harness.u_credit.overdrawn_q w:u_harness.u_credit.shrink_recent_q
async2sync

[files]
rtl/pkg/gr_pkg.sv ../../../rtl/pkg/gr_pkg.sv
rtl/pkg/gr_typedef.svh ../../../rtl/pkg/gr_typedef.svh
rtl/common/gr_rr_arb.sv ../../../rtl/common/gr_rr_arb.sv
rtl/ibuf/gr_ibuf_credit.sv ../../../rtl/ibuf/gr_ibuf_credit.sv
gr_ibuf_capacity_check.sv
gr_ibuf_capacity_formal.sv
gr_ibuf_capacity_prove.v
