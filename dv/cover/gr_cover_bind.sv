// Cover modules bound into the core and its units.
bind gr_core gr_cover_core #(
    .CFG      (CFG),
    .drop_t   (drop_t),
    .ecc_evt_t(ecc_evt_t),
    .st_upd_t (st_upd_t),
    .deq_t    (deq_t),
    .csr_cfg_t(csr_cfg_t)
) u_cover (
    .clk         (clk),
    .rst_n       (core_rst_n),
    .cfg         (cfg),
    .rx_tvalid   (rx_tvalid),
    .rx_tready   (rx_tready),
    .tx_tvalid   (tx_tvalid),
    .tx_tready   (tx_tready),
    .rt_swap     (rt_swap),
    .disable_busy(disable_busy),
    .drop        (drop),
    .ib_drop     (ib_drop),
    .ob_drop     (ob_drop),
    .eg_drop     (eg_drop),
    .ib_ecc      (ib_ecc),
    .ob_ecc      (ob_ecc),
    .in_upd      (in_upd),
    .out_upd     (out_upd),
    .deq         (deq)
);

bind gr_route gr_cover_route u_cover (
    .clk      (clk),
    .rst_n    (rst_n),
    .req_valid(req.valid),
    .cls      (hdr.cls),
    .profile  (profile),
    .ugal     (ugal),
    .s1_ugal  (s1_valid_q && s1_ugal_q),
    .s2_ugal  (s2_valid_q && s2_ugal_q),
    .swap     (swap)
);

bind gr_sched_xpoint gr_cover_xpoint #(
    .C (C),
    .NE(NE)
) u_cover (
    .clk       (clk),
    .rst_n     (rst_n),
    .req_loaded(req_q),
    .req_spent (req_spent_q),
    .grant     (grant),
    .grant_room(grant_room),
    .claim_ok  (claim_ok)
);

bind gr_sched_admit gr_cover_admit #(
    .V    (V),
    .NE   (NE),
    .VIW  (VIW),
    .RANKS(RANKS)
) u_cover (
    .clk          (clk),
    .rst_n        (rst_n),
    .reserve_valid(reserve_valid),
    .reserve_vc   (reserve_vc),
    .room         (room)
);

bind gr_sched_class_pick gr_cover_class_pick #(
    .C  (C),
    .CLW(CLW),
    .NW (NW)
) u_cover (
    .clk         (clk),
    .rst_n       (rst_n),
    .strict      (strict),
    .accept_class(accept_class),
    .accept_count(accept_count)
);

bind gr_sched_out gr_cover_sched_out #(
    .P(P),
    .C(C)
) u_cover (
    .clk     (clk),
    .rst_n   (rst_n),
    .req_next(req_next)
);

bind gr_obuf_context gr_cover_context u_cover (
    .clk         (clk),
    .rst_n       (rst_n),
    .splice_valid(splice_valid),
    .splice_flush(splice_flush)
);
