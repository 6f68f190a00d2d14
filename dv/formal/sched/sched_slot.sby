[tasks]
kind
pdr

[options]
mode prove
kind: depth 4

[engines]
kind: smtbmc yices
pdr: abc pdr

[script]
read_slang --ignore-assertions -I rtl/pkg rtl/pkg/gr_pkg.sv rtl/common/gr_rr_arb.sv rtl/common/gr_delay.sv rtl/sched/gr_sched_xpoint.sv rtl/sched/gr_sched_row.sv rtl/sched/gr_sched_admit.sv rtl/sched/gr_sched_class_pick.sv rtl/sched/gr_sched_out.sv rtl/sched/gr_sched.sv gr_sched_match_check.sv gr_sched_formal.sv gr_sched_link_check.sv gr_sched_room_check.sv gr_sched_start_check.sv gr_sched_total_check.sv gr_sched_total_formal.sv gr_sched_slot_formal.sv --top gr_sched_slot_formal
read_verilog -formal gr_sched_slot_prove.v
prep -top gr_sched_slot_prove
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
gr_sched_queue_formal.sv
gr_sched_queue_prove.v
gr_sched_pend_prove.v
gr_sched_link_check.sv
gr_sched_total_formal.sv
gr_sched_total_prove.v
gr_sched_start_check.sv
gr_sched_link_total_prove.v
gr_sched_room_check.sv
gr_sched_total_check.sv
gr_sched_total_step_prove.v
gr_sched_total_sum_prove.v
gr_sched_slot_formal.sv
gr_sched_slot_prove.v
