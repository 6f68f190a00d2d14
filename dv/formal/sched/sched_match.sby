[tasks]
bmc
pairing

[options]
bmc: mode bmc
bmc: depth 8
pairing: mode prove
pairing: depth 2

[engines]
smtbmc yices

[script]
read_slang --ignore-assertions -I rtl/pkg rtl/pkg/gr_pkg.sv rtl/common/gr_rr_arb.sv rtl/common/gr_delay.sv rtl/sched/gr_sched_xpoint.sv rtl/sched/gr_sched_row.sv rtl/sched/gr_sched_admit.sv rtl/sched/gr_sched_class_pick.sv rtl/sched/gr_sched_out.sv rtl/sched/gr_sched.sv gr_sched_match_check.sv gr_sched_formal.sv --top gr_sched_formal
bmc: read_verilog -formal gr_sched_prove.v
bmc: prep -top gr_sched_prove
pairing: read_verilog -formal gr_sched_pairing_prove.v
pairing: prep -top gr_sched_pairing_prove
async2sync

[files]
rtl/pkg/gr_pkg.sv ../../../rtl/pkg/gr_pkg.sv
rtl/pkg/gr_typedef.svh ../../../rtl/pkg/gr_typedef.svh
rtl/common/gr_rr_arb.sv ../../../rtl/common/gr_rr_arb.sv
rtl/common/gr_delay.sv ../../../rtl/common/gr_delay.sv
rtl/sched/gr_sched_xpoint.sv ../../../rtl/sched/gr_sched_xpoint.sv
rtl/sched/gr_sched_row.sv ../../../rtl/sched/gr_sched_row.sv
rtl/sched/gr_sched_admit.sv ../../../rtl/sched/gr_sched_admit.sv
rtl/sched/gr_sched_class_pick.sv ../../../rtl/sched/gr_sched_class_pick.sv
rtl/sched/gr_sched_out.sv ../../../rtl/sched/gr_sched_out.sv
rtl/sched/gr_sched.sv ../../../rtl/sched/gr_sched.sv
gr_sched_match_check.sv
gr_sched_formal.sv
gr_sched_prove.v
gr_sched_pairing_prove.v
