+incdir+rtl/pkg
+incdir+dv/unit/sched
rtl/pkg/gr_pkg.sv
rtl/common/gr_rr_arb.sv
rtl/common/gr_delay.sv
rtl/sched/gr_sched_xpoint.sv
rtl/sched/gr_sched_row.sv
rtl/sched/gr_sched_admit.sv
rtl/sched/gr_sched_class_pick.sv
rtl/sched/gr_sched_out.sv
rtl/sched/gr_sched.sv
dv/unit/sched/tb_sched.sv
dv/formal/sched/gr_sched_match_check.sv
dv/formal/sched/gr_sched_match_bind.sv
dv/formal/sched/gr_sched_class_check.sv
dv/formal/sched/gr_sched_class_bind.sv
dv/formal/sched/gr_sched_accept_check.sv
dv/formal/sched/gr_sched_accept_bind.sv
dv/formal/sched/gr_sched_grant_check.sv
dv/formal/sched/gr_sched_grant_bind.sv
dv/formal/sched/gr_sched_room_check.sv
dv/formal/sched/gr_sched_link_check.sv
dv/formal/sched/gr_sched_room_bind.sv
dv/formal/sched/gr_sched_start_check.sv
dv/formal/sched/gr_sched_vc_check.sv
dv/formal/sched/gr_sched_start_bind.sv
dv/formal/sched/gr_sched_total_check.sv
dv/formal/sched/gr_sched_total_bind.sv
