[tasks]
column
start

[options]
mode prove
column: depth 6
start: depth 4

[engines]
smtbmc yices

[script]
column: read_slang --ignore-assertions -I rtl/pkg rtl/pkg/gr_pkg.sv rtl/common/gr_rr_arb.sv rtl/sched/gr_sched_admit.sv rtl/sched/gr_sched_class_pick.sv rtl/sched/gr_sched_out.sv gr_sched_room_check.sv gr_sched_room_formal.sv --top gr_sched_room_formal
column: read_verilog -formal gr_sched_room_prove.v
column: prep -top gr_sched_room_prove
start: read_slang --ignore-assertions -I rtl/pkg rtl/pkg/gr_pkg.sv rtl/sched/gr_sched_xpoint.sv gr_sched_start_check.sv gr_sched_start_formal.sv --top gr_sched_start_formal
start: read_verilog -formal gr_sched_start_prove.v
start: prep -top gr_sched_start_prove
async2sync

[files]
rtl/pkg/gr_pkg.sv ../../../rtl/pkg/gr_pkg.sv
rtl/common/gr_rr_arb.sv ../../../rtl/common/gr_rr_arb.sv
rtl/sched/gr_sched_admit.sv ../../../rtl/sched/gr_sched_admit.sv
rtl/sched/gr_sched_class_pick.sv ../../../rtl/sched/gr_sched_class_pick.sv
rtl/sched/gr_sched_out.sv ../../../rtl/sched/gr_sched_out.sv
rtl/sched/gr_sched_xpoint.sv ../../../rtl/sched/gr_sched_xpoint.sv
gr_sched_room_check.sv
gr_sched_room_formal.sv
gr_sched_room_prove.v
gr_sched_start_check.sv
gr_sched_start_formal.sv
gr_sched_start_prove.v
