// Capacity checker in every input buffer credit module of a simulation.
bind gr_ibuf_credit gr_ibuf_capacity_check #(
    .CFG  (CFG),
    .crd_t(crd_t)
) u_capacity_check (
    .clk           (clk),
    .rst_n         (rst_n),
    .crd_enable    (crd_enable),
    .crd_grant     (crd_grant),
    .crd_release   (crd_release),
    .take_valid    (take_valid),
    .take_vc       (take_vc),
    .release_valid (release_valid),
    .release_vc    (release_vc),
    .recycle_valid (recycle_valid),
    .recycle_vc    (recycle_vc),
    .fence_valid   (fence_valid),
    .fence_vc      (fence_vc),
    .fence_cells   (fence_cells),
    .lost_free     (lost_free),
    .restore       (restore),
    .free_count    (free_count),
    .debt_count    (debt_count),
    .credit_count  (credit_count),
    .occupied_count(occupied_count),
    .upstream      (),
    .held          (),
    .out_of_use    (),
    .unpaid        (),
    .rules_met     (),
    .holds         ()
);
