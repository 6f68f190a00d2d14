dv/cover/gr_cover_core.sv
dv/cover/gr_cover_route.sv
dv/cover/gr_cover_xpoint.sv
dv/cover/gr_cover_admit.sv
dv/cover/gr_cover_class_pick.sv
dv/cover/gr_cover_sched_out.sv
dv/cover/gr_cover_context.sv
dv/cover/gr_cover_bind.sv
