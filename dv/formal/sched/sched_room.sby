[tasks]
column
counts
start
eligible
vc
vc_spec

[options]
mode prove
column: depth 6
start: depth 4
vc: depth 4
vc_spec: mode bmc
vc_spec: depth 8
eligible: depth 3
counts: depth 1

[engines]
column: smtbmc bitwuzla
counts: smtbmc yices
start: smtbmc yices
eligible: smtbmc yices
vc: smtbmc yices
vc_spec: smtbmc yices

[script]
column: read_slang --ignore-assertions -I rtl/pkg rtl/pkg/gr_pkg.sv rtl/common/gr_rr_arb.sv rtl/sched/gr_sched_admit.sv rtl/sched/gr_sched_class_pick.sv rtl/sched/gr_sched_out.sv gr_sched_room_check.sv gr_sched_link_check.sv gr_sched_room_formal.sv --top gr_sched_room_formal
column: read_verilog -formal gr_sched_room_prove.v
column: prep -top gr_sched_room_prove
counts: read_slang --ignore-assertions -I rtl/pkg rtl/pkg/gr_pkg.sv rtl/common/gr_rr_arb.sv rtl/sched/gr_sched_admit.sv rtl/sched/gr_sched_class_pick.sv rtl/sched/gr_sched_out.sv gr_sched_room_check.sv gr_sched_link_check.sv gr_sched_room_formal.sv --top gr_sched_room_formal
counts: read_verilog -formal gr_sched_counts_prove.v
counts: prep -top gr_sched_counts_prove
eligible: read_slang --ignore-assertions -I rtl/pkg rtl/pkg/gr_pkg.sv rtl/common/gr_rr_arb.sv rtl/sched/gr_sched_admit.sv rtl/sched/gr_sched_class_pick.sv rtl/sched/gr_sched_out.sv gr_sched_room_check.sv gr_sched_link_check.sv gr_sched_room_formal.sv --top gr_sched_room_formal
eligible: read_verilog -formal gr_sched_link_prove.v
eligible: prep -top gr_sched_link_prove
vc_spec: read_slang --ignore-assertions -I rtl/pkg rtl/pkg/gr_pkg.sv rtl/sched/gr_sched_xpoint.sv gr_sched_start_check.sv gr_sched_vc_check.sv gr_sched_start_formal.sv --top gr_sched_start_formal -G VCS_PER_CLASS=2 -G VC_LIMIT=2
vc_spec: read_verilog -formal gr_sched_vc_prove.v
vc_spec: prep -top gr_sched_vc_prove
vc: read_slang --ignore-assertions -I rtl/pkg rtl/pkg/gr_pkg.sv rtl/sched/gr_sched_xpoint.sv gr_sched_start_check.sv gr_sched_vc_check.sv gr_sched_start_formal.sv --top gr_sched_start_formal -G VCS_PER_CLASS=2
vc: read_verilog -formal gr_sched_vc_prove.v
vc: prep -top gr_sched_vc_prove
start: read_slang --ignore-assertions -I rtl/pkg rtl/pkg/gr_pkg.sv rtl/sched/gr_sched_xpoint.sv gr_sched_start_check.sv gr_sched_vc_check.sv gr_sched_start_formal.sv --top gr_sched_start_formal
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
gr_sched_link_check.sv
gr_sched_link_prove.v
gr_sched_start_check.sv
gr_sched_start_formal.sv
gr_sched_start_prove.v
gr_sched_vc_check.sv
gr_sched_vc_prove.v
gr_sched_counts_prove.v
