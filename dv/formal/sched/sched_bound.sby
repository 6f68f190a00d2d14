[tasks]
accept
grant

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
accept: read_slang --ignore-assertions -I rtl/pkg rtl/pkg/gr_pkg.sv rtl/common/gr_rr_arb.sv rtl/sched/gr_sched_xpoint.sv rtl/sched/gr_sched_row.sv gr_sched_accept_check.sv gr_sched_accept_formal.sv --top gr_sched_accept_formal
accept: read_verilog -formal gr_sched_accept_prove.v
accept: prep -top gr_sched_accept_prove
grant: read_slang --ignore-assertions -I rtl/pkg rtl/pkg/gr_pkg.sv rtl/common/gr_rr_arb.sv rtl/sched/gr_sched_admit.sv rtl/sched/gr_sched_class_pick.sv rtl/sched/gr_sched_out.sv gr_sched_grant_check.sv gr_sched_grant_formal.sv --top gr_sched_grant_formal
grant: read_verilog -formal gr_sched_grant_prove.v
grant: prep -top gr_sched_grant_prove
async2sync

[files]
rtl/pkg/gr_pkg.sv ../../../rtl/pkg/gr_pkg.sv
rtl/common/gr_rr_arb.sv ../../../rtl/common/gr_rr_arb.sv
rtl/sched/gr_sched_xpoint.sv ../../../rtl/sched/gr_sched_xpoint.sv
rtl/sched/gr_sched_row.sv ../../../rtl/sched/gr_sched_row.sv
rtl/sched/gr_sched_admit.sv ../../../rtl/sched/gr_sched_admit.sv
rtl/sched/gr_sched_class_pick.sv ../../../rtl/sched/gr_sched_class_pick.sv
rtl/sched/gr_sched_out.sv ../../../rtl/sched/gr_sched_out.sv
gr_sched_accept_check.sv
gr_sched_accept_formal.sv
gr_sched_accept_prove.v
gr_sched_grant_check.sv
gr_sched_grant_formal.sv
gr_sched_grant_prove.v

