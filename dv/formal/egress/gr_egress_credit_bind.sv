// Credit checker in every egress of a simulation.
bind gr_egress_credit gr_egress_credit_check #(
    .CFG  (CFG),
    .crd_t(crd_t)
) u_credit_check (
    .clk        (clk),
    .rst_n      (rst_n),
    .link_up    (link_up),
    .tx_crd     (tx_crd),
    .start_select(start_select),
    .take_cells  (head_cells_q),
    .tx_rls     (tx_rls),
    .credit_q   (credit_q),
    .outstanding(),
    .holds      ()
);
