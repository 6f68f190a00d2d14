// Proof harness of the scheduler admission and the bound's first-iteration link, on the whole scheduler.
`include "gr_typedef.svh"

module gr_sched_total_formal #(
    parameter int unsigned WATCH = 4  // the output whose properties are checked, all from P on
) (
    input  logic          clk,
    input  logic [1023:0] free,            // a free value in every cycle
    output logic          started,
    output logic          rules_met,
    output logic          units_met,       // properties proved on the units, for the admission
    output logic [   3:0] holds,
    output logic          helpers_met,
    output logic          quiet_met,       // nothing fenced or flushed
    output logic          sum_met,         // booked cells against the admitted and pending
    output logic          booked_met,      // booked cells within the counts and a cycle of folds
    output logic          pending_met,     // per-crosspoint counts within the announced cells
    output logic          link_units_met,  // properties proved on the units, for the link
    output logic          link_holds
);

  localparam gr_pkg::gr_cfg_t CFG = gr_pkg::GR_CFG_FORMAL;
  localparam int unsigned P = CFG.ports;
  localparam int unsigned V = gr_pkg::gr_vcs(CFG);
  localparam int unsigned C = CFG.classes;
  localparam int unsigned NE = CFG.max_iter;
  localparam int unsigned D = CFG.ann_depth;
  localparam int unsigned PW = gr_pkg::gr_port_w(CFG);
  localparam int unsigned VIW = gr_pkg::gr_clog2(V);
  localparam int unsigned CW = gr_pkg::gr_cells_w(CFG);
  localparam int unsigned OCW = gr_pkg::gr_obuf_count_w(CFG);
  localparam int unsigned VOQ_W = D * CW + 1;

  `GR_TYPEDEF_ALL(CFG)

  // SCHEDULER AND MATCH CHECKER
  logic       base_rules_met;
  logic [4:0] match_holds;
  logic [6:0] pairing;

  gr_sched_formal u_base (
      .clk      (clk),
      .free     (free),
      .started  (started),
      .rules_met(base_rules_met),
      .holds    (match_holds),
      .pairing  (pairing)
  );

  logic rst_n;

  assign rst_n = started;

  // OUTPUT CHECKERS
  // The link checker of the counts and eligible tasks and the room checker of the column
  // task, on the signals of each output of the scheduler.
  logic [P-1:0][V-1:0][OCW-1:0] link_folded;
  logic [P-1:0][V-1:0][OCW-1:0] link_returned;
  logic [P-1:0]                 counts_match;
  logic [P-1:0]                 link_served;
  logic [P-1:0]                 link_room;
  logic [P-1:0]                 link_rules;
  logic [P-1:0]                 link_quiet;
  logic [P-1:0]                 row_rules;
  logic [P-1:0]                 grants_single;
  logic [P-1:0][V-1:0]          room_spec;
  logic [P-1:0][P-1:0]          in_enabled;
  logic [P-1:0]                 out_enabled;
  logic [P-1:0]                 out_phase;
  logic [P-1:0][NE-1:0]         first_active;
  logic [P-1:0][NE-1:0][C-1:0][P-1:0] eligible;
  logic [P-1:0]                 applied_valid;
  logic [P-1:0][VIW-1:0]        applied_vc;
  logic [P-1:0][CW-1:0]         applied_cells;

  for (genvar out = 0; out < P; out++) begin : g_out
    logic [2:0] link_holds;

    gr_sched_link_check #(
        .CFG       (CFG),
        .RETURN_LAG(2)
    ) u_link (
        .clk(clk),
        .rst_n(rst_n),
        .accept_cycle(u_base.u_sched.g_col[out].u_out.accept_cycle),
        .flush(1'b0),
        .iterations(u_base.u_sched.iterations_q),
        .in_enable(u_base.u_sched.g_col[out].u_out.in_enable),
        .out_enable(u_base.u_sched.g_col[out].u_out.out_enable),
        .alpha(u_base.u_sched.g_col[out].u_out.alpha),
        .engine_active(u_base.u_sched.g_col[out].u_out.engine_active),
        .engine_first(u_base.u_sched.g_col[out].u_out.engine_first),
        .in_matched(u_base.u_sched.g_col[out].u_out.in_matched),
        .req(u_base.u_sched.g_col[out].u_out.req),
        .req_first(u_base.u_sched.g_col[out].u_out.req_first),
        .req_vc_offset(u_base.u_sched.g_col[out].u_out.req_vc_offset),
        .eligible(eligible[out]),
        .fold_first(u_base.u_sched.g_col[out].u_out.fold_first),
        .fold_cells(u_base.u_sched.g_col[out].u_out.fold_cells),
        .fold_vc(u_base.u_sched.g_col[out].u_out.fold_vc),
        .free_valid(u_base.u_sched.g_col[out].u_out.free_valid),
        .free_vc(u_base.u_sched.g_col[out].u_out.free_vc),
        .free_cells(u_base.u_sched.g_col[out].u_out.free_cells),
        .count(u_base.u_sched.g_col[out].u_out.count),
        .applied_valid(u_base.u_sched.g_col[out].u_out.u_admit.free_valid_q),
        .applied_vc(u_base.u_sched.g_col[out].u_out.u_admit.free_vc_q),
        .applied_cells(u_base.u_sched.g_col[out].u_out.u_admit.free_cells_q),
        .pending_valid(u_base.u_sched.g_col[out].u_out.u_admit.reserve_valid_q),
        .pending_vc(u_base.u_sched.g_col[out].u_out.u_admit.reserve_vc_q),
        .pending_cells(u_base.u_sched.g_col[out].u_out.u_admit.reserve_cells_q),
        .room_first(u_base.u_sched.g_col[out].u_out.room_first),
        .rules_met(link_rules[out]),
        .holds(link_holds)
    );

    gr_sched_room_check #(
        .CFG(CFG)
    ) u_room (
        .clk               (clk),
        .rst_n             (rst_n),
        .accept_cycle      (u_base.u_sched.g_col[out].u_out.accept_cycle),
        .fence             (u_base.u_sched.g_col[out].u_out.fence),
        .flush             (u_base.u_sched.g_col[out].u_out.flush_q),
        .engine_active_next(u_base.u_sched.g_col[out].u_out.engine_active_next),
        .engine_rank_next  (u_base.u_sched.g_col[out].u_out.engine_rank_next),
        .req_first         (u_base.u_sched.g_col[out].u_out.req_first),
        .req_ending        (u_base.u_sched.g_col[out].u_out.req_ending),
        .req_vc_offset     (u_base.u_sched.g_col[out].u_out.req_vc_offset),
        .grant             (u_base.u_sched.g_col[out].u_out.grant_sent_q),
        .grant_class       (u_base.u_sched.g_col[out].u_out.grant_class_q),
        .grant_room        (u_base.u_sched.g_col[out].u_out.grant_room_q),
        .accept            (u_base.u_sched.g_col[out].u_out.accept),
        .accept_start      (u_base.u_sched.g_col[out].u_out.accept_start),
        .fold_valid        (u_base.u_sched.g_col[out].u_out.fold_valid),
        .fold_first        (u_base.u_sched.g_col[out].u_out.fold_first),
        .fold_cells        (u_base.u_sched.g_col[out].u_out.fold_cells),
        .fold_vc           (u_base.u_sched.g_col[out].u_out.fold_vc),
        .free_valid        (u_base.u_sched.g_col[out].u_out.u_admit.free_valid_q),
        .free_vc           (u_base.u_sched.g_col[out].u_out.u_admit.free_vc_q),
        .free_cells        (u_base.u_sched.g_col[out].u_out.u_admit.free_cells_q),
        .count             (u_base.u_sched.g_col[out].u_out.count),
        .free_pool         (u_base.u_sched.g_col[out].u_out.u_admit.free_pool_q),
        .rules_met         (),
        .holds             ()
    );

    assign link_folded[out]   = u_link.folded_q;
    assign link_returned[out] = u_link.lagged_q[0];
    assign counts_match[out]  = link_holds[1];
    assign link_served[out]   = link_holds[0];
    assign link_room[out]     = link_holds[2];
    assign link_quiet[out]    = !u_link.flushed_q && !u_base.u_sched.g_col[out].u_out.flush_q && !u_room.fenced_q;
    assign row_rules[out]     = u_room.row_met;
    assign room_spec[out]     = u_link.room_spec_q;
    assign in_enabled[out]    = u_link.in_enable_q;
    assign out_enabled[out]   = u_link.out_enable_q;
    assign out_phase[out]     = u_base.u_sched.g_col[out].u_out.accept_cycle;
    assign first_active[out]  = u_base.u_sched.g_col[out].u_out.engine_active & u_base.u_sched.g_col[out].u_out.engine_first;
    assign applied_valid[out] = u_base.u_sched.g_col[out].u_out.u_admit.free_valid_q;
    assign applied_vc[out]    = u_base.u_sched.g_col[out].u_out.u_admit.free_vc_q;
    assign applied_cells[out] = u_base.u_sched.g_col[out].u_out.u_admit.free_cells_q;

    for (genvar e = 0; e < NE; e++) begin : g_engine
      assign eligible[out][e] = u_base.u_sched.g_col[out].u_out.g_engine[e].eligible;
    end

    always_comb begin
      grants_single[out] = 1'b1;
      for (int e = 0; e < NE; e++) begin
        if ((u_base.u_sched.g_col[out].u_out.grant_sent_q[e] & (u_base.u_sched.g_col[out].u_out.grant_sent_q[e] - 1'b1)) != '0) begin
          grants_single[out] = 1'b0;
        end
      end
    end
  end

  // CROSSPOINT CHECKERS
  // The first-cell checker of the start task in every crosspoint, for its request check.
  logic [P-1:0][P-1:0]        requested;
  logic [P-1:0][P-1:0]        request_vc;
  logic [P-1:0][P-1:0]        xp_quiet;
  logic [P-1:0][P-1:0]        row_phase;
  logic [P-1:0][P-1:0]        port_ok;
  logic [P-1:0][P-1:0][V-1:0] head;
  logic [P-1:0][P-1:0][V-1:0] accepted;
  logic [P-1:0][P-1:0][V-1:0] flying;

  for (genvar in = 0; in < P; in++) begin : g_row
    for (genvar out = 0; out < P; out++) begin : g_xpoint
      logic [3:0]              start_holds;
      logic [V-1:0][VOQ_W-1:0] voq;

      for (genvar v = 0; v < V; v++) begin : g_vc
        assign voq[v]             = u_base.u_sched.g_row[in].u_row.g_xpoint[out].u_xpoint.voq_q[v];
        assign head[in][out][v] = u_base.u_sched.g_row[in].u_row.g_xpoint[out].u_xpoint.voq_q[v].cells[0] != '0;
      end

      gr_sched_start_check #(
          .CFG(CFG)
      ) u_start (
          .clk          (clk),
          .rst_n        (rst_n),
          .accept_phase (u_base.u_sched.g_row[in].u_row.g_xpoint[out].u_xpoint.accept_phase),
          .flush        (u_base.u_sched.g_row[in].u_row.g_xpoint[out].u_xpoint.clear),
          .port_ok      (u_base.u_sched.g_row[in].u_row.g_xpoint[out].u_xpoint.port_ok),
          .room_first   (u_base.u_sched.g_row[in].u_row.g_xpoint[out].u_xpoint.room_first),
          .voq          (voq),
          .req          (u_base.u_sched.g_row[in].u_row.g_xpoint[out].u_xpoint.req),
          .req_first    (u_base.u_sched.g_row[in].u_row.g_xpoint[out].u_xpoint.req_first),
          .req_ending   (u_base.u_sched.g_row[in].u_row.g_xpoint[out].u_xpoint.req_ending),
          .req_vc_offset(u_base.u_sched.g_row[in].u_row.g_xpoint[out].u_xpoint.req_vc_offset),
          .grant        (u_base.u_sched.g_row[in].u_row.g_xpoint[out].u_xpoint.grant),
          .grant_room   (u_base.u_sched.g_row[in].u_row.g_xpoint[out].u_xpoint.grant_room),
          .order_young  (u_base.u_sched.g_row[in].u_row.g_xpoint[out].u_xpoint.order_young),
          .order_old    (u_base.u_sched.g_row[in].u_row.g_xpoint[out].u_xpoint.order_old),
          .claim_ok     (u_base.u_sched.g_row[in].u_row.g_xpoint[out].u_xpoint.claim_ok),
          .claim_first  (u_base.u_sched.g_row[in].u_row.g_xpoint[out].u_xpoint.claim_first),
          .claim_vc     (u_base.u_sched.g_row[in].u_row.g_xpoint[out].u_xpoint.claim_vc),
          .accept       (u_base.u_sched.g_row[in].u_row.g_xpoint[out].u_xpoint.accept),
          .fold_valid   (u_base.u_sched.g_row[in].u_row.g_xpoint[out].u_xpoint.fold_valid),
          .fold_first   (u_base.u_sched.g_row[in].u_row.g_xpoint[out].u_xpoint.fold_first),
          .fold_cells   (u_base.u_sched.g_row[in].u_row.g_xpoint[out].u_xpoint.fold_cells),
          .fold_vc      (u_base.u_sched.g_row[in].u_row.g_xpoint[out].u_xpoint.fold_vc),
          .rules_met    (),
          .holds        (start_holds)
      );

      assign requested[in][out]  = start_holds[3];
      assign request_vc[in][out] = start_holds[2];
      assign xp_quiet[in][out]  = !u_start.flushed_q && !u_base.u_sched.g_row[in].u_row.g_xpoint[out].u_xpoint.clear;
      assign row_phase[in][out] = u_base.u_sched.g_row[in].u_row.g_xpoint[out].u_xpoint.accept_phase;
      assign port_ok[in][out]   = u_base.u_sched.g_row[in].u_row.g_xpoint[out].u_xpoint.port_ok;

      always_comb begin
        accepted[in][out] = '0;
        for (int e = 0; e < NE; e++) begin
          if (u_base.u_sched.g_row[in].u_row.g_xpoint[out].u_xpoint.accept[e]) begin
            accepted[in][out][u_base.u_sched.g_row[in].u_row.g_xpoint[out].u_xpoint.claim_vc[e]] = 1'b1;
          end
        end
      end
    end

    always_comb begin
      for (int out = 0; out < P; out++) begin
        for (int v = 0; v < V; v++) begin
          flying[in][out][v] = u_base.u_sched.g_row[in].u_row.issue_q.valid && (u_base.u_sched.g_row[in].u_row.issue_q.port == PW'(out)) &&
              (u_base.u_sched.g_row[in].u_row.issue_q.vc == VIW'(v));
          for (int e = 0; e < NE; e++) begin
            if (u_base.u_sched.g_row[in].u_row.match_q[e].valid && (u_base.u_sched.g_row[in].u_row.match_q[e].port == PW'(out)) &&
                (u_base.u_sched.g_row[in].u_row.match_q[e].vc == VIW'(v))) begin
              flying[in][out][v] = 1'b1;
            end
          end
        end
      end
    end
  end

  // CHECKER
  logic       head_met;
  logic [5:0] total_holds;

  gr_sched_total_check #(
      .CFG      (CFG),
      .deq_t    (deq_t),
      .ob_free_t(ob_free_t)
  ) u_check (
      .clk          (clk),
      .rst_n        (rst_n),
      .deq          (u_base.deq),
      .ob_free      (u_base.ob_free),
      .fold_first   (u_base.u_sched.row_fold_first),
      .fold_cells   (u_base.u_sched.row_fold_cells),
      .fold_vc      (u_base.u_sched.row_fold_vc),
      .count        (u_base.u_sched.adm_count),
      .applied_valid(applied_valid),
      .applied_vc   (applied_vc),
      .applied_cells(applied_cells),
      .packets      (u_base.u_check.packets_q),
      .cells        (u_base.u_check.cells_q),
      .taken        (u_base.u_check.taken_q),
      .admitted     (u_base.u_check.admitted_q),
      .admitted_late(u_base.u_check.admitted_late),
      .unchecked    (u_base.u_check.unchecked_q),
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
      .bound_rules  (link_rules),
      .pending_met  (),
      .head_met     (head_met),
      .holds        (total_holds)
  );

  // UNIT PROPERTIES
  // Only those of the watched outputs are assumed, which keeps the others out of the proof.
  // The counts task proves the count equality, the column task the shared parts within
  // the pool and a grant sent that is one-hot, the start and accept tasks the row rules,
  // and the admitted task a pending count of at most the cells of the VOQ's announced
  // packets.
  localparam int unsigned MAX_PKT = CFG.max_pkt_cells;
  localparam int unsigned PEND_W = OCW + 4;  // as the checker's

  logic [P-1:0] watched;

  always_comb begin
    for (int out = 0; out < P; out++) begin
      watched[out] = (WATCH >= P) || (out == WATCH);
    end
  end

  always_comb begin
    units_met   = 1'b1;
    pending_met = 1'b1;
    for (int out = 0; out < P; out++) begin
      if (watched[out] && (!counts_match[out] || !u_base.u_check.counted_fits[out] ||
                           !row_rules[out] || !grants_single[out])) begin
        units_met = 1'b0;
      end
      for (int in = 0; in < P; in++) begin
        for (int v = 0; v < V; v++) begin
          if (watched[out] && (u_check.pend_q[in][out][v] > PEND_W'(D * MAX_PKT))) begin
            pending_met = 1'b0;
          end
        end
      end
    end
    units_met = units_met && pending_met;
  end

  // The queues task proves that in the accept cycle the checker's cells of a VOQ are the
  // crosspoint's plus those in flight, packed from the head. The eligible task proves the
  // first-iteration eligibility and the rank-1 room under the bound's engine rules, which
  // are conditions of the bound here, the start task the request and its VC in every
  // crosspoint, and the pairing task the phase copies.
  always_comb begin
    link_units_met = pairing[0];
    for (int out = 0; out < P; out++) begin
      if (watched[out] && (!link_served[out] || !link_room[out] || !link_rules[out])) begin
        link_units_met = 1'b0;
      end
      for (int in = 0; in < P; in++) begin
        if (watched[out] && (!requested[in][out] || !request_vc[in][out])) begin
          link_units_met = 1'b0;
        end
        for (int v = 0; v < V; v++) begin
          if (watched[out] && row_phase[in][out] && (u_base.u_check.packets_q[in][out][v] != '0) &&
              !flying[in][out][v] && !head[in][out][v]) begin
            link_units_met = 1'b0;
          end
        end
      end
    end
  end

  // HELPERS
  // Nothing is fenced or flushed, the booked cells with the last return equal the count
  // with the last folds, and the checker's copies of the last folds and returns equal the
  // link checker's. Apart from them, the booked cells equal the admitted and pending ones.
  always_comb begin
    quiet_met   = 1'b1;
    helpers_met = 1'b1;
    for (int out = 0; out < P; out++) begin
      if (watched[out] && (u_base.u_check.unchecked_q[out] || !link_quiet[out])) begin
        quiet_met = 1'b0;
      end
      for (int in = 0; in < P; in++) begin
        if (watched[out] && !xp_quiet[in][out]) begin
          quiet_met = 1'b0;
        end
      end
      if (watched[out] && (!u_check.count_booked[out] ||
                           (u_check.folded_q[out] != link_folded[out]) ||
                           (u_check.returned_q[out] != link_returned[out]))) begin
        helpers_met = 1'b0;
      end
    end
    helpers_met = helpers_met && quiet_met;
  end

  assign sum_met = &(~watched | u_check.booked_sum);

  // The step relation and the column bound give at most the reserve and the pool plus one
  // largest packet per engine.
  localparam int unsigned BOOKED_MAX = CFG.obuf_cells - (V - 1) * CFG.vc_reserve +
      NE * MAX_PKT;

  always_comb begin
    booked_met = 1'b1;
    for (int out = 0; out < P; out++) begin
      for (int v = 0; v < V; v++) begin
        if (watched[out] && (32'(u_check.booked_q[out][v]) > 32'(BOOKED_MAX))) begin
          booked_met = 1'b0;
        end
      end
    end
  end

  // PROPERTIES
  // The admitted cells of a cycle are within the counts of the next one, so their shared
  // parts are checked a cycle late.
  logic admitted_fits_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      admitted_fits_q <= 1'b1;
    end else begin
      admitted_fits_q <= &(~watched | u_base.u_check.admitted_fits);
    end
  end

  assign rules_met  = base_rules_met;
  assign holds      = {&(~watched | u_check.count_exact), &(~watched | u_check.free_within),
                       admitted_fits_q, &(~watched | u_base.u_check.counts_cover)};
  assign link_holds = &(~watched | u_check.served);

endmodule
