// Admission and bound condition checkers in every output of a scheduler simulation. Every
// build has three engines, so the eligible vectors of the engine blocks are listed by hand.
bind gr_sched_out gr_sched_room_check #(
    .CFG(CFG)
) u_room_check (
    .clk               (clk),
    .rst_n             (rst_n),
    .accept_cycle      (accept_cycle),
    .fence             (fence),
    .flush             (flush_q),
    .engine_active_next(engine_active_next),
    .engine_rank_next  (engine_rank_next),
    .req_first         (req_first),
    .req_ending        (req_ending),
    .req_vc_offset     (req_vc_offset),
    .grant             (grant_sent_q),
    .grant_class       (grant_class_q),
    .grant_room        (grant_room_q),
    .accept            (accept),
    .accept_start      (accept_start),
    .fold_valid        (fold_valid),
    .fold_first        (fold_first),
    .fold_cells        (fold_cells),
    .fold_vc           (fold_vc),
    .free_valid        (u_admit.free_valid_q),
    .free_vc           (u_admit.free_vc_q),
    .free_cells        (u_admit.free_cells_q),
    .count             (count),
    .free_pool         (u_admit.free_pool_q),
    .rules_met         (),
    .holds             ()
);

bind gr_sched_out gr_sched_link_check #(
    .CFG       (CFG),
    .RETURN_LAG(2)
) u_link_check (
    .clk          (clk),
    .rst_n        (rst_n),
    .accept_cycle (accept_cycle),
    .flush        (flush_q),
    .iterations   (gr_sched.iterations_q),
    .in_enable    (in_enable),
    .out_enable   (out_enable),
    .alpha        (alpha),
    .engine_active(engine_active),
    .engine_first (engine_first),
    .in_matched   (in_matched),
    .req          (req),
    .req_first    (req_first),
    .req_vc_offset(req_vc_offset),
    .eligible     ({g_engine[2].eligible, g_engine[1].eligible, g_engine[0].eligible}),
    .fold_first   (fold_first),
    .fold_cells   (fold_cells),
    .fold_vc      (fold_vc),
    .free_valid   (free_valid),
    .free_vc      (free_vc),
    .free_cells   (free_cells),
    .count        (count),
    .applied_valid(u_admit.free_valid_q),
    .applied_vc   (u_admit.free_vc_q),
    .applied_cells(u_admit.free_cells_q),
    .pending_valid(u_admit.reserve_valid_q),
    .pending_vc   (u_admit.reserve_vc_q),
    .pending_cells(u_admit.reserve_cells_q),
    .room_first   (room_first),
    .rules_met    (),
    .holds        ()
);
