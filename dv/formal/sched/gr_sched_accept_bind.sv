// Accept pointer checker in every row of a scheduler simulation.
bind gr_sched_row gr_sched_accept_check #(
    .P (P),
    .C (C),
    .NE(NE)
) u_accept_check (
    .clk         (clk),
    .rst_n       (rst_n),
    .accept_cycle(accept_cycle),
    .engine_first(engine_first),
    .class_strict(class_strict_q),
    .grant       (grant),
    .claim_ok    (claim_ok),
    .accept      (accept),
    .refused     (),
    .holds       ()
);
