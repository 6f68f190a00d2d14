-f rtl/gr_core.f
+incdir+dv/tb
dv/tb/gr_tb_pkg.sv
dv/tb/gr_tb.sv
dv/formal/egress/gr_egress_credit_check.sv
dv/formal/egress/gr_egress_credit_bind.sv
dv/formal/sched/gr_sched_match_check.sv
dv/formal/sched/gr_sched_match_bind.sv
dv/formal/sched/gr_sched_class_check.sv
dv/formal/sched/gr_sched_class_bind.sv
dv/formal/sched/gr_sched_accept_check.sv
dv/formal/sched/gr_sched_accept_bind.sv
dv/formal/sched/gr_sched_grant_check.sv
dv/formal/sched/gr_sched_grant_bind.sv
dv/formal/ibuf/gr_ibuf_capacity_check.sv
dv/formal/ibuf/gr_ibuf_capacity_bind.sv
dv/formal/obuf/gr_obuf_capacity_check.sv
dv/formal/obuf/gr_obuf_capacity_bind.sv
