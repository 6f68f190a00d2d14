// Proof harness of the scheduler at the FORMAL build, with the ibufs and obufs as free inputs.
`include "gr_typedef.svh"

module gr_sched_formal (
    input  logic          clk,
    input  logic [1023:0] free,       // a free value in every cycle
    output logic          started,
    output logic          rules_met,
    output logic [   4:0] holds,
    output logic [   6:0] pairing     // helper invariants of the match state
);

  localparam gr_pkg::gr_cfg_t CFG = gr_pkg::GR_CFG_FORMAL;
  localparam int unsigned P = CFG.ports;
  localparam int unsigned V = gr_pkg::gr_vcs(CFG);

  `GR_TYPEDEF_ALL(CFG)

  localparam int unsigned SETUP_W = $bits(csr_cfg_t) + $bits(csr_shadow_t);
  localparam int unsigned PORT_W = $bits(ann_t) + $bits(ob_free_t);
  localparam int unsigned FREE_W = SETUP_W + P * PORT_W;

  // RESET
  // The first cycle is in reset, every later one out of it.
  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q;

  // FREE INPUTS
  csr_cfg_t            cfg;
  csr_shadow_t         profile;
  ann_t        [P-1:0] ann;
  ob_free_t    [P-1:0] ob_free;

  assign {cfg, profile, ann, ob_free} = free[FREE_W-1:0];

  csr_cfg_t    cfg_q;
  csr_shadow_t profile_q;

  always_ff @(posedge clk) begin
    cfg_q     <= cfg;
    profile_q <= profile;
  end

  // Configuration is held and every port is enabled. Nothing is fenced or flushed.
  logic setup_met;

  assign setup_met = (!started_q || ((cfg == cfg_q) && (profile == profile_q))) &&
      (cfg.port_en == '1);

  // DESIGN
  deq_t    [P-1:0]        deq;
  xb_sel_t [P-1:0]        xb_sel;
  logic                   fl_busy;
  fl_cmd_t                fl_cmd;
  logic    [P-1:0][V-1:0] ob_fence;

  assign fl_cmd   = '0;
  assign ob_fence = '0;

  gr_sched #(
      .CFG         (CFG),
      .ann_t       (ann_t),
      .deq_t       (deq_t),
      .xb_sel_t    (xb_sel_t),
      .ob_free_t   (ob_free_t),
      .csr_cfg_t   (csr_cfg_t),
      .csr_shadow_t(csr_shadow_t),
      .fl_cmd_t    (fl_cmd_t)
  ) u_sched (
      .clk     (clk),
      .rst_n   (rst_n),
      .cfg     (cfg),
      .ann     (ann),
      .deq     (deq),
      .xb_sel  (xb_sel),
      .ob_free (ob_free),
      .profile (profile),
      .ob_fence(ob_fence),
      .fl_cmd  (fl_cmd),
      .fl_busy (fl_busy)
  );

  // CHECKER
  logic check_rules_met;

  gr_sched_match_check #(
      .CFG      (CFG),
      .ann_t    (ann_t),
      .deq_t    (deq_t),
      .ob_free_t(ob_free_t),
      .fl_cmd_t (fl_cmd_t)
  ) u_check (
      .clk      (clk),
      .rst_n    (rst_n),
      .ann      (ann),
      .deq      (deq),
      .ob_free  (ob_free),
      .ob_fence (ob_fence),
      .fl_cmd   (fl_cmd),
      .adm_count(u_sched.adm_count),
      .rules_met(check_rules_met),
      .holds    (holds)
  );

  assign started   = started_q;
  assign rules_met = setup_met && check_rules_met;

  // MATCH STATE HELPERS
  // Invariants that the induction of the pairing needs. The phase and engine copies agree,
  // every row match has its output match in the same engine and the other way round, and a
  // grant is one-hot with one class, held only in the accept cycle and only between
  // unmatched ports. The issue registers of the rows and outputs name the same pairs. The
  // engines in flight are due in distinct slots, so at most one issues, the decodes
  // registered for the rows are those of the engine state in the accept cycle, and the
  // claim orders are permutations (the copies in the rows are all zero until the first
  // accept cycle). The engines of the next slot have distinct ranks, the first-iteration
  // one rank 0, the copies of the active and issuing engines agree with the glue, an idle
  // engine holds no match, and in the grant cycle no row has a match in
  // the first-iteration engine.
  localparam int unsigned NE = CFG.max_iter;
  localparam int unsigned PW = gr_pkg::gr_port_w(CFG);
  localparam int unsigned C = CFG.classes;
  localparam int unsigned CLW = gr_pkg::gr_clog2(C);

  logic [P-1:0]                  row_phase;
  logic [P-1:0]                  out_phase;
  logic [P-1:0][NE-1:0]          row_first;
  logic [P-1:0][NE-1:0]          row_issue;
  logic [P-1:0][NE-1:0]          out_first;
  logic [P-1:0][NE-1:0]          out_issue;
  logic [P-1:0][NE-1:0]          out_active;
  logic [P-1:0][NE-1:0][ NE-1:0] row_young;
  logic [P-1:0][NE-1:0][ NE-1:0] row_old;
  logic [P-1:0][NE-1:0]          row_match_valid;
  logic [P-1:0][NE-1:0][ PW-1:0] row_match_port;
  logic [P-1:0][NE-1:0]          out_match_valid;
  logic [P-1:0][NE-1:0][ PW-1:0] out_match_src;
  logic [P-1:0][NE-1:0][  P-1:0] out_grant;
  logic [P-1:0][NE-1:0][ PW-1:0] out_grant_index;
  logic [P-1:0][NE-1:0][  C-1:0] out_grant_class_hot;
  logic [P-1:0][NE-1:0][CLW-1:0] out_grant_class;
  logic [P-1:0]                  row_issue_valid;
  logic [P-1:0][PW-1:0]          row_issue_port;
  logic [P-1:0]                  out_sel_valid;
  logic [P-1:0][PW-1:0]          out_sel_src;
  logic [P-1:0][NE-1:0]          out_issue_last;
  logic [P-1:0][NE-1:0]          out_first_last;
  logic [P-1:0][NE-1:0]          out_next_valid;
  logic [P-1:0][NE-1:0][ PW-1:0] out_next_src;
  logic [P-1:0][NE-1:0][  P-1:0] out_sent;
  logic [P-1:0]                  out_issue_valid;
  logic [P-1:0][PW-1:0]          out_issue_src;

  for (genvar p = 0; p < P; p++) begin : g_tap
    assign row_phase[p]       = u_sched.g_row[p].u_row.accept_cycle;
    assign out_phase[p]       = u_sched.g_col[p].u_out.accept_cycle;
    assign row_first[p]       = u_sched.g_row[p].u_row.engine_first;
    assign row_issue[p]       = u_sched.g_row[p].u_row.engine_issue;
    assign out_first[p]       = u_sched.g_col[p].u_out.engine_first;
    assign out_issue[p]       = u_sched.g_col[p].u_out.engine_issue;
    assign out_active[p]      = u_sched.g_col[p].u_out.engine_active;
    assign row_young[p]       = u_sched.g_row[p].u_row.order_young;
    assign row_old[p]         = u_sched.g_row[p].u_row.order_old;
    assign row_issue_valid[p] = u_sched.g_row[p].u_row.issue_q.valid;
    assign row_issue_port[p]  = u_sched.g_row[p].u_row.issue_q.port;
    assign out_sel_valid[p]   = u_sched.g_col[p].u_out.sel_q.valid;
    assign out_sel_src[p]     = u_sched.g_col[p].u_out.sel_q.src;
    assign out_issue_last[p]  = u_sched.g_col[p].u_out.engine_issue_last;
    assign out_first_last[p]  = u_sched.g_col[p].u_out.engine_first_last;
    assign out_issue_valid[p] = u_sched.g_col[p].u_out.issue_d.valid;
    assign out_issue_src[p]   = u_sched.g_col[p].u_out.issue_d.src;
    for (genvar e = 0; e < NE; e++) begin : g_engine
      assign row_match_valid[p][e]     = u_sched.g_row[p].u_row.match_q[e].valid;
      assign row_match_port[p][e]      = u_sched.g_row[p].u_row.match_q[e].port;
      assign out_match_valid[p][e]     = u_sched.g_col[p].u_out.match_q[e].valid;
      assign out_match_src[p][e]       = u_sched.g_col[p].u_out.match_q[e].src;
      assign out_grant[p][e]           = u_sched.g_col[p].u_out.grant_q[e];
      assign out_sent[p][e]            = u_sched.g_col[p].u_out.grant_sent[e];
      assign out_next_valid[p][e]      = u_sched.g_col[p].u_out.match_next[e].valid;
      assign out_next_src[p][e]        = u_sched.g_col[p].u_out.match_next[e].src;
      assign out_grant_index[p][e]     = u_sched.g_col[p].u_out.grant_index_q[e];
      assign out_grant_class_hot[p][e] = u_sched.g_col[p].u_out.grant_class_hot_q[e];
      assign out_grant_class[p][e]     = u_sched.g_col[p].u_out.grant_class_q[e];
    end
  end

  // The outputs apply the accepts of a slot in the grant cycle of the next one, under the
  // decodes of their own slot, which the harness keeps here as well.
  logic [NE-1:0] issue_before_q;
  logic [NE-1:0] first_before_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_before_q <= '0;
      first_before_q <= '0;
    end else if (u_sched.accept_phase) begin
      issue_before_q <= u_sched.engine_issue;
      first_before_q <= row_first[0];
    end
  end

  function automatic logic [PW-1:0] index_of(logic [P-1:0] bits);
    logic [PW-1:0] index;
    index = '0;
    for (int in = 0; in < P; in++) begin
      if (bits[in]) begin
        index = index | PW'(in);
      end
    end
    return index;
  endfunction

  always_comb begin
    logic phase;
    phase   = u_sched.accept_phase;
    pairing = '1;
    for (int p = 0; p < P; p++) begin
      if ((row_phase[p] != phase) || (out_phase[p] != phase)) begin
        pairing[0] = 1'b0;
      end
      if ((row_first[p] != row_first[0]) || (row_issue[p] != row_issue[0]) ||
          (out_first[p] != row_first[0]) || (out_issue[p] != row_issue[0])) begin
        pairing[1] = 1'b0;
      end
    end
    for (int in = 0; in < P; in++) begin
      for (int out = 0; out < P; out++) begin
        for (int e = 0; e < NE; e++) begin
          if ((row_match_valid[in][e] && (row_match_port[in][e] == PW'(out))) != (phase ?
              (out_match_valid[out][e] && (out_match_src[out][e] == PW'(in))) :
              (!out_issue_last[out][e] && out_next_valid[out][e] &&
               (out_next_src[out][e] == PW'(in))))) begin
            pairing[2] = 1'b0;
          end
        end
        if (phase ? row_issue_valid[in] :
            ((row_issue_valid[in] && (row_issue_port[in] == PW'(out))) !=
             (out_issue_valid[out] && (out_issue_src[out] == PW'(in))))) begin
          pairing[4] = 1'b0;
        end
      end
    end
    if (((row_issue[0] & (row_issue[0] - 1'b1)) != '0) ||
        (phase && ((u_sched.engine_issue_next != u_sched.engine_issue_d) ||
                   (u_sched.engine_first_next != u_sched.engine_first_d) ||
                   (u_sched.order_young_next != u_sched.order_young_d) ||
                   (u_sched.order_old_next != u_sched.order_old_d))) ||
        (u_sched.iterations_q == '0) || (int'(u_sched.iterations_q) > NE)) begin
      pairing[5] = 1'b0;
    end
    for (int p = 0; p < P; p++) begin
      for (int k = 0; k < NE; k++) begin
        int young_engines;
        int old_engines;
        int young_ranks;
        int old_ranks;
        young_engines = 0;
        old_engines   = 0;
        young_ranks   = 0;
        old_ranks     = 0;
        for (int j = 0; j < NE; j++) begin
          young_engines += int'(row_young[p][k][j]);
          old_engines += int'(row_old[p][k][j]);
          young_ranks += int'(row_young[p][j][k]);
          old_ranks += int'(row_old[p][j][k]);
          if ((j != k) && ((u_sched.order_young_d[j] == u_sched.order_young_d[k]) ||
              (u_sched.order_old_d[j] == u_sched.order_old_d[k]))) begin
            pairing[5] = 1'b0;
          end
        end
        if (((row_young[p] != '0) && ((young_engines != 1) || (young_ranks != 1))) ||
            ((row_old[p] != '0) && ((old_engines != 1) || (old_ranks != 1))) ||
            (int'(u_sched.order_young_d[k]) >= NE) || (int'(u_sched.order_old_d[k]) >= NE)) begin
          pairing[5] = 1'b0;
        end
      end
    end
    for (int e = 0; e < NE; e++) begin
      if (u_sched.engine_active_q[e] ? ((u_sched.engine_left_q[e] == '0) ||
          (int'(u_sched.engine_left_q[e]) > NE)) : (u_sched.engine_left_q[e] != '0)) begin
        pairing[5] = 1'b0;
      end
      for (int f = e + 1; f < NE; f++) begin
        if (u_sched.engine_active_q[e] && u_sched.engine_active_q[f] &&
            (u_sched.engine_left_q[e] == u_sched.engine_left_q[f])) begin
          pairing[5] = 1'b0;
        end
      end
    end
    if (phase && (row_issue[0] != u_sched.engine_issue)) begin
      pairing[6] = 1'b0;
    end
    for (int e = 0; e < NE; e++) begin
      if (u_sched.engine_first_next[e] && (!u_sched.engine_active_next[e] ||
          (u_sched.engine_rank_next[e] != '0))) begin
        pairing[6] = 1'b0;
      end
      if (u_sched.engine_active_next[e] && (int'(u_sched.engine_rank_next[e]) >= NE)) begin
        pairing[6] = 1'b0;
      end
      for (int f = e + 1; f < NE; f++) begin
        if (u_sched.engine_active_next[e] && u_sched.engine_active_next[f] &&
            (u_sched.engine_rank_next[e] == u_sched.engine_rank_next[f])) begin
          pairing[6] = 1'b0;
        end
      end
      for (int p = 0; p < P; p++) begin
        if ((out_active[p][e] != u_sched.engine_active_q[e]) ||
            (out_issue_last[p][e] != issue_before_q[e]) ||
            (out_first_last[p][e] != first_before_q[e]) ||
            (!phase && row_first[p][e] && row_match_valid[p][e]) ||
            (!u_sched.engine_active_q[e] && (row_match_valid[p][e] || (out_match_valid[p][e] &&
                                              (phase || !out_issue_last[p][e])))))
        begin
          pairing[6] = 1'b0;
        end
      end
    end
    for (int out = 0; out < P; out++) begin
      for (int e = 0; e < NE; e++) begin
        if ((out_grant[out][e] != '0) &&
            (out_grant_class_hot[out][e] != (C'(1) << out_grant_class[out][e]))) begin
          pairing[3] = 1'b0;
        end
        if ((out_grant[out][e] != '0) && (!phase ||
            ((out_grant[out][e] & (out_grant[out][e] - 1'b1)) != '0))) begin
          pairing[3] = 1'b0;
        end
        if ((out_sent[out][e] != '0) && row_match_valid[index_of(out_sent[out][e])][e]) begin
          pairing[3] = 1'b0;
        end
      end
    end
  end

endmodule
