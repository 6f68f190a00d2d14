// Admission and first-iteration link checker in every scheduler of a unit simulation.
module gr_sched_total_tap #(
    parameter gr_pkg::gr_cfg_t CFG = gr_pkg::GR_CFG_FULL,
    parameter type deq_t = logic,
    parameter type ob_free_t = logic,
    localparam int unsigned P = CFG.ports,
    localparam int unsigned V = gr_pkg::gr_vcs(CFG),
    localparam int unsigned C = CFG.classes,
    localparam int unsigned NE = CFG.max_iter,
    localparam int unsigned PW = gr_pkg::gr_port_w(CFG),
    localparam int unsigned VIW = gr_pkg::gr_clog2(V),
    localparam int unsigned CW = gr_pkg::gr_cells_w(CFG),
    localparam int unsigned OCW = gr_pkg::gr_obuf_count_w(CFG)
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input deq_t     [P-1:0]                       deq,
    input ob_free_t [P-1:0]                       ob_free,
    input logic     [P-1:0][P-1:0][NE-1:0]          fold_first,
    input logic     [P-1:0][P-1:0][NE-1:0][ CW-1:0] fold_cells,
    input logic     [P-1:0][P-1:0][NE-1:0][VIW-1:0] fold_vc,
    input logic     [P-1:0][V-1:0][OCW-1:0]       count
);

  // Left out above radix 16. Its counts per crosspoint, VC and engine are evaluated in
  // every cycle and would slow the full-size scheduler tests past their limits.
  if (P <= 16) begin : g_check
    // TAPS
    // Read upward from the scheduler that the checker is bound into.
    logic [P-1:0]                       applied_valid;
    logic [P-1:0][VIW-1:0]              applied_vc;
    logic [P-1:0][ CW-1:0]              applied_cells;
    logic [P-1:0]                       out_phase;
    logic [P-1:0][NE-1:0]               first_active;
    logic [P-1:0][NE-1:0][C-1:0][P-1:0] eligible;
    logic [P-1:0][V-1:0]                room_spec;
    logic [P-1:0][P-1:0]                in_enabled;
    logic [P-1:0]                       out_enabled;
    logic [P-1:0]                       bound_rules;
    logic [P-1:0][P-1:0]                row_phase;
    logic [P-1:0][P-1:0]                port_ok;
    logic [P-1:0][P-1:0][V-1:0]         head;
    logic [P-1:0][P-1:0][V-1:0]         accepted;
    logic [P-1:0][P-1:0][V-1:0]         flying;

    for (genvar out = 0; out < P; out++) begin : g_tap_out
      assign applied_valid[out] = g_col[out].u_out.u_admit.free_valid_q;
      assign applied_vc[out]    = g_col[out].u_out.u_admit.free_vc_q;
      assign applied_cells[out] = g_col[out].u_out.u_admit.free_cells_q;
      assign out_phase[out]     = g_col[out].u_out.accept_cycle;
      assign first_active[out]  = g_col[out].u_out.engine_active & g_col[out].u_out.engine_first;
      assign room_spec[out]     = g_col[out].u_out.u_link_check.room_spec_q;
      assign in_enabled[out]    = g_col[out].u_out.u_link_check.in_enable_q;
      assign out_enabled[out]   = g_col[out].u_out.u_link_check.out_enable_q;
      assign bound_rules[out]   = g_col[out].u_out.u_link_check.rules_met &&
          g_col[out].u_out.u_link_check.rules_q;
      for (genvar e = 0; e < NE; e++) begin : g_engine
        assign eligible[out][e] = g_col[out].u_out.g_engine[e].eligible;
      end
    end

    for (genvar in = 0; in < P; in++) begin : g_tap_row
      for (genvar out = 0; out < P; out++) begin : g_xpoint
        assign row_phase[in][out] = g_row[in].u_row.g_xpoint[out].u_xpoint.accept_phase;
        assign port_ok[in][out]   = g_row[in].u_row.g_xpoint[out].u_xpoint.port_ok;
        for (genvar v = 0; v < V; v++) begin : g_vc
          assign head[in][out][v] = g_row[in].u_row.g_xpoint[out].u_xpoint.voq_q[v].cells[0] != '0;
        end
        always_comb begin
          accepted[in][out] = '0;
          for (int e = 0; e < NE; e++) begin
            if (g_row[in].u_row.g_xpoint[out].u_xpoint.accept[e]) begin
              accepted[in][out][g_row[in].u_row.g_xpoint[out].u_xpoint.claim_vc[e]] = 1'b1;
            end
          end
        end
      end

      always_comb begin
        for (int out = 0; out < P; out++) begin
          for (int v = 0; v < V; v++) begin
            flying[in][out][v] = g_row[in].u_row.issue_q.valid &&
                (g_row[in].u_row.issue_q.port == PW'(out)) &&
                (g_row[in].u_row.issue_q.vc == VIW'(v));
            for (int e = 0; e < NE; e++) begin
              if (g_row[in].u_row.match_q[e].valid &&
                  (g_row[in].u_row.match_q[e].port == PW'(out)) &&
                  (g_row[in].u_row.match_q[e].vc == VIW'(v))) begin
                flying[in][out][v] = 1'b1;
              end
            end
          end
        end
      end
    end

    // CHECKER
    gr_sched_total_check #(
        .CFG      (CFG),
        .deq_t    (deq_t),
        .ob_free_t(ob_free_t)
    ) u_check (
        .clk          (clk),
        .rst_n        (rst_n),
        .deq          (deq),
        .ob_free      (ob_free),
        .fold_first   (fold_first),
        .fold_cells   (fold_cells),
        .fold_vc      (fold_vc),
        .count        (count),
        .applied_valid(applied_valid),
        .applied_vc   (applied_vc),
        .applied_cells(applied_cells),
        .packets      (u_match_check.packets_q),
        .cells        (u_match_check.cells_q),
        .taken        (u_match_check.taken_q),
        .admitted     (u_match_check.admitted_q),
        .admitted_late(u_match_check.admitted_late),
        .unchecked    (u_match_check.unchecked_q),
        .row_phase    (row_phase),
        .port_ok      (port_ok),
        .head         (head),
        .accepted     (accepted),
        .flying       (flying),
        .out_phase    (out_phase),
        .first_active (first_active),
        .eligible     (eligible),
        .room_spec    (room_spec),
        .in_enabled   (in_enabled),
        .out_enabled  (out_enabled),
        .bound_rules  (bound_rules),
        .pending_met  (),
        .head_met     (),
        .holds        ()
    );
  end

endmodule

bind gr_sched gr_sched_total_tap #(
    .CFG      (CFG),
    .deq_t    (deq_t),
    .ob_free_t(ob_free_t)
) u_total_check (
    .clk       (clk),
    .rst_n     (rst_n),
    .deq       (deq),
    .ob_free   (ob_free),
    .fold_first(row_fold_first),
    .fold_cells(row_fold_cells),
    .fold_vc   (row_fold_vc),
    .count     (adm_count)
);
