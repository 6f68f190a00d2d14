[tasks]
pool

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang --ignore-assertions -I rtl/pkg rtl/pkg/gr_pkg.sv rtl/sched/gr_sched_admit.sv gr_sched_admit_formal.sv --top gr_sched_admit_formal
read_verilog -formal gr_sched_admit_prove.v
prep -top gr_sched_admit_prove
async2sync

[files]
rtl/pkg/gr_pkg.sv ../../../rtl/pkg/gr_pkg.sv
rtl/sched/gr_sched_admit.sv ../../../rtl/sched/gr_sched_admit.sv
gr_sched_admit_formal.sv
gr_sched_admit_prove.v
