// First-cell and VC pointer checkers in every crosspoint of a scheduler simulation.
bind gr_sched_xpoint gr_sched_start_check #(
    .CFG(CFG)
) u_start_check (
    .clk          (clk),
    .rst_n        (rst_n),
    .accept_phase (accept_phase),
    .flush        (clear),
    .port_ok      (port_ok),
    .room_first   (room_first),
    .voq          (voq_q),
    .req          (req),
    .req_first    (req_first),
    .req_ending   (req_ending),
    .req_vc_offset(req_vc_offset),
    .grant        (grant),
    .grant_room   (grant_room),
    .order_young  (order_young),
    .order_old    (order_old),
    .claim_ok     (claim_ok),
    .claim_first  (claim_first),
    .claim_vc     (claim_vc),
    .accept       (accept),
    .fold_valid   (fold_valid),
    .fold_first   (fold_first),
    .fold_cells   (fold_cells),
    .fold_vc      (fold_vc),
    .rules_met    (),
    .holds        ()
);

bind gr_sched_xpoint gr_sched_vc_check #(
    .CFG(CFG)
) u_vc_check (
    .clk         (clk),
    .rst_n       (rst_n),
    .accept_phase(accept_phase),
    .flush       (clear),
    .port_ok     (port_ok),
    .room_first  (room_first),
    .voq         (voq_q),
    .accept      (accept),
    .claim_vc    (claim_vc),
    .passed      (),
    .holds       ()
);
