// Grant pointer checker in every output of a scheduler simulation. Every build has three
// engines, so the eligible vectors of the engine blocks are listed by hand.
bind gr_sched_out gr_sched_grant_check #(
    .P (P),
    .C (C),
    .NE(NE)
) u_grant_check (
    .clk              (clk),
    .rst_n            (rst_n),
    .accept_cycle     (accept_cycle),
    .engine_first     (engine_first),
    .engine_first_last(engine_first_last),
    .eligible         ({g_engine[2].eligible, g_engine[1].eligible, g_engine[0].eligible}),
    .grant            (grant_sent_q),
    .grant_class      (grant_class_q),
    .accept           (accept),
    .watched          (),
    .passed           (),
    .holds            ()
);
