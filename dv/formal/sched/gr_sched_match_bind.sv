// Match and admission checker in every scheduler of a simulation.
bind gr_sched gr_sched_match_check #(
    .CFG      (CFG),
    .ann_t    (ann_t),
    .deq_t    (deq_t),
    .ob_free_t(ob_free_t),
    .fl_cmd_t (fl_cmd_t)
) u_match_check (
    .clk      (clk),
    .rst_n    (rst_n),
    .ann      (ann),
    .deq      (deq),
    .ob_free  (ob_free),
    .ob_fence (ob_fence),
    .fl_cmd   (fl_cmd),
    .adm_count(adm_count),
    .rules_met(),
    .holds    ()
);
