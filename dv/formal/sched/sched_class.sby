[tasks]
kind

[options]
mode prove
depth 12

[engines]
smtbmc yices

[script]
read_slang --ignore-assertions -I rtl/pkg rtl/pkg/gr_pkg.sv rtl/common/gr_rr_arb.sv rtl/sched/gr_sched_class_pick.sv gr_sched_class_check.sv gr_sched_class_formal.sv --top gr_sched_class_formal
read_verilog -formal gr_sched_class_prove.v
prep -top gr_sched_class_prove
async2sync

[files]
rtl/pkg/gr_pkg.sv ../../../rtl/pkg/gr_pkg.sv
rtl/common/gr_rr_arb.sv ../../../rtl/common/gr_rr_arb.sv
rtl/sched/gr_sched_class_pick.sv ../../../rtl/sched/gr_sched_class_pick.sv
gr_sched_class_check.sv
gr_sched_class_formal.sv
gr_sched_class_prove.v
