// Admission and first-iteration link checker of the whole scheduler, across its rows and outputs.
module gr_sched_total_check #(
    parameter gr_pkg::gr_cfg_t CFG = gr_pkg::GR_CFG_FULL,
    parameter type deq_t = logic,
    parameter type ob_free_t = logic,
    localparam int unsigned P = CFG.ports,
    localparam int unsigned V = gr_pkg::gr_vcs(CFG),
    localparam int unsigned C = CFG.classes,
    localparam int unsigned NE = CFG.max_iter,
    localparam int unsigned D = CFG.ann_depth,
    localparam int unsigned PW = gr_pkg::gr_port_w(CFG),
    localparam int unsigned VIW = gr_pkg::gr_clog2(V),
    localparam int unsigned CW = gr_pkg::gr_cells_w(CFG),
    localparam int unsigned DW = $clog2(D + 1),
    localparam int unsigned OCW = gr_pkg::gr_obuf_count_w(CFG),
    localparam int unsigned AW = OCW + 1
) (
    input logic                                        clk,
    input logic                                        rst_n,
    input deq_t     [P-1:0]                            deq,
    input ob_free_t [P-1:0]                            ob_free,
    input logic     [P-1:0][P-1:0][ NE-1:0]            fold_first,     // of each row, by output
    input logic     [P-1:0][P-1:0][ NE-1:0][ CW-1:0]   fold_cells,
    input logic     [P-1:0][P-1:0][ NE-1:0][VIW-1:0]   fold_vc,
    input logic     [P-1:0][V-1:0][OCW-1:0]            count,
    input logic     [P-1:0]                            applied_valid,  // returns the counts take
    input logic     [P-1:0][VIW-1:0]                   applied_vc,
    input logic     [P-1:0][ CW-1:0]                   applied_cells,

    // MATCH CHECKER STATE
    input logic [P-1:0][P-1:0][V-1:0][DW-1:0]         packets,
    input logic [P-1:0][P-1:0][V-1:0][ D-1:0][CW-1:0] cells,
    input logic [P-1:0][P-1:0][V-1:0][CW-1:0]         taken,
    input logic [P-1:0][V-1:0][AW-1:0]                admitted,
    input logic [P-1:0][V-1:0][AW-1:0]                admitted_late,
    input logic [P-1:0]                               unchecked,

    // ROWS
    input logic [P-1:0][P-1:0]        row_phase,    // slot phase copy of each crosspoint
    input logic [P-1:0][P-1:0]        port_ok,
    input logic [P-1:0][P-1:0][V-1:0] head,         // a cell at the head of the crosspoint's VOQ
    input logic [P-1:0][P-1:0][V-1:0] accepted,     // taken by an accept of this cycle
    input logic [P-1:0][P-1:0][V-1:0] flying,       // in a row's matches or issue register

    // OUTPUTS
    input logic [P-1:0]                        out_phase,
    input logic [P-1:0][NE-1:0]                first_active,  // active first-iteration engine
    input logic [P-1:0][NE-1:0][C-1:0][P-1:0] eligible,
    input logic [P-1:0][V-1:0]                room_spec,     // room for 2 * I + 1 packets
    input logic [P-1:0][P-1:0]                in_enabled,    // as each output registered it
    input logic [P-1:0]                        out_enabled,
    input logic [P-1:0]                        bound_rules,   // engine rules of the bound

    output logic       pending_met,  // pending cells within the announced ones
    output logic       head_met,     // a VOQ that holds a cell has it at the head or in flight
    output logic [5:0] holds
);

  localparam int unsigned VPC = CFG.vcs_per_class;
  localparam int unsigned MAX_PKT = CFG.max_pkt_cells;
  localparam int unsigned PEND_W = AW + 3;
  localparam int unsigned WIDE = AW + $clog2(P) + 4;

  // ADMITTED AT THE FOLD
  // Per crosspoint and VC, the cells of the packets whose first cell the row folded, less
  // the cells the match checker admits at the dequeue of a first cell.
  logic [P-1:0][P-1:0][V-1:0][PEND_W-1:0] pend_q;
  logic [P-1:0][P-1:0][V-1:0][PEND_W-1:0] pend_late;
  logic [P-1:0][P-1:0][V-1:0][PEND_W-1:0] pend_d;

  always_comb begin
    pend_d = pend_q;
    for (int in = 0; in < P; in++) begin
      for (int out = 0; out < P; out++) begin
        for (int v = 0; v < V; v++) begin
          for (int e = 0; e < NE; e++) begin
            if (fold_first[in][out][e] && (fold_vc[in][out][e] == VIW'(v))) begin
              pend_d[in][out][v] = pend_d[in][out][v] + PEND_W'(fold_cells[in][out][e]);
            end
          end
        end
      end
      // The dequeue is decoded as the match checker decodes it.
      for (int out = 0; out < P; out++) begin
        for (int v = 0; v < V && deq[in].valid && (deq[in].port == PW'(out)); v++) begin
          if ((deq[in].vc == 4'(v)) && (packets[in][out][v] != '0) &&
              (taken[in][out][v] == '0)) begin
            pend_d[in][out][v] = pend_d[in][out][v] - PEND_W'(cells[in][out][v][0]);
          end
        end
      end
    end
  end

  // The booked cells take the folds at full width, so their sum never wraps.
  logic [P-1:0][V-1:0][WIDE-1:0] booked_folds;

  always_comb begin
    booked_folds = '0;
    for (int in = 0; in < P; in++) begin
      for (int out = 0; out < P; out++) begin
        for (int v = 0; v < V; v++) begin
          for (int e = 0; e < NE; e++) begin
            if (fold_first[in][out][e] && (fold_vc[in][out][e] == VIW'(v))) begin
              booked_folds[out][v] = booked_folds[out][v] + WIDE'(fold_cells[in][out][e]);
            end
          end
        end
      end
    end
  end

  // FOLDS AND RETURNS OF THE LAST CYCLE
  logic [P-1:0][V-1:0][OCW-1:0] folded_q;
  logic [P-1:0][V-1:0][OCW-1:0] returned_q;
  logic [P-1:0][V-1:0][WIDE-1:0] booked_q;  // cells of first-cell folds less the returns

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_q     <= '0;
      pend_late  <= '0;
      folded_q   <= '0;
      returned_q <= '0;
      booked_q   <= '0;
    end else begin
      pend_q     <= pend_d;
      pend_late  <= pend_q;
      folded_q   <= '0;
      returned_q <= '0;
      for (int out = 0; out < P; out++) begin
        for (int v = 0; v < V; v++) begin
          logic [OCW-1:0] folds;
          folds = '0;
          for (int in = 0; in < P; in++) begin
            for (int e = 0; e < NE; e++) begin
              if (fold_first[in][out][e] && (fold_vc[in][out][e] == VIW'(v))) begin
                folds = folds + OCW'(fold_cells[in][out][e]);
              end
            end
          end
          folded_q[out][v] <= folds;
          if (ob_free[out].valid && (ob_free[out].vc == 4'(v))) begin
            returned_q[out][v] <= OCW'(ob_free[out].count);
            booked_q[out][v]   <= booked_q[out][v] + booked_folds[out][v] -
                WIDE'(ob_free[out].count);
          end else begin
            booked_q[out][v] <= booked_q[out][v] + booked_folds[out][v];
          end
        end
      end
    end
  end

  // COUNTS AGAINST THE DEQUEUED PACKETS
  // Exactly and without wrap, per output VC: the booked cells are the admitted ones plus
  // the pending ones, the booked cells with the last return are the count with the last
  // folds, and so the count is the cells admitted at the dequeues up to the cycle before
  // plus the pending ones of the cycle before. The count therefore covers the admitted
  // cells, and it covers the cells admitted in the cycle before it. A return taken by the
  // counts is within its VC's count.
  logic [P-1:0] count_exact;
  logic [P-1:0] count_step;
  logic [P-1:0] count_booked;
  logic [P-1:0] booked_sum;
  logic [P-1:0] free_within;

  always_comb begin
    pending_met = 1'b1;
    for (int in = 0; in < P; in++) begin
      for (int out = 0; out < P; out++) begin
        for (int v = 0; v < V; v++) begin
          if (!unchecked[out] && (pend_q[in][out][v] > PEND_W'(D * MAX_PKT))) begin
            pending_met = 1'b0;
          end
        end
      end
    end
    for (int out = 0; out < P; out++) begin
      count_exact[out]  = 1'b1;
      count_step[out]   = 1'b1;
      count_booked[out] = 1'b1;
      booked_sum[out]   = 1'b1;
      for (int v = 0; v < V; v++) begin
        logic [WIDE-1:0] pending;
        logic [WIDE-1:0] pending_late;
        pending      = '0;
        pending_late = '0;
        for (int in = 0; in < P; in++) begin
          pending      = pending + WIDE'(pend_q[in][out][v]);
          pending_late = pending_late + WIDE'(pend_late[in][out][v]);
        end
        if (WIDE'(count[out][v]) != WIDE'(admitted_late[out][v]) + pending_late) begin
          count_exact[out] = 1'b0;
        end
        if (WIDE'(admitted[out][v]) + pending + WIDE'(returned_q[out][v]) !=
            WIDE'(count[out][v]) + WIDE'(folded_q[out][v])) begin
          count_step[out] = 1'b0;
        end
        if (booked_q[out][v] + WIDE'(returned_q[out][v]) !=
            WIDE'(count[out][v]) + WIDE'(folded_q[out][v])) begin
          count_booked[out] = 1'b0;
        end
        if (booked_q[out][v] != WIDE'(admitted[out][v]) + pending) begin
          booked_sum[out] = 1'b0;
        end
      end
      free_within[out] = !applied_valid[out] ||
          (32'(applied_cells[out]) <= 32'(count[out][applied_vc[out]]));
    end
  end

  // CONDITIONS TO A FIRST-ITERATION REQUEST
  // A VOQ that holds a cell, with both ports enabled and room for 2 * I + 1 largest packets
  // on its VC from the cycle before the accept cycle, is eligible for the first-iteration
  // engine of its output in the next grant cycle, unless a cell of it is in flight or was
  // accepted in that accept cycle. Checked at one VC per class, as the request check of
  // the first-cell checker, because with more the request may name another VC of the class.
  logic [P-1:0][P-1:0][V-1:0] holds_cell;
  logic [P-1:0][P-1:0][V-1:0] waiting_q;

  always_comb begin
    head_met = 1'b1;
    for (int in = 0; in < P; in++) begin
      for (int out = 0; out < P; out++) begin
        for (int v = 0; v < V; v++) begin
          holds_cell[in][out][v] = packets[in][out][v] != '0;
          if (!unchecked[out] && row_phase[in][out] && holds_cell[in][out][v] &&
              !flying[in][out][v] && !head[in][out][v]) begin
            head_met = 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting_q <= '0;
    end else begin
      for (int in = 0; in < P; in++) begin
        for (int out = 0; out < P; out++) begin
          for (int v = 0; v < V; v++) begin
            waiting_q[in][out][v] <= row_phase[in][out] && port_ok[in][out] &&
                holds_cell[in][out][v] && room_spec[out][v] && !flying[in][out][v] &&
                !accepted[in][out][v];
          end
        end
      end
    end
  end

  logic [P-1:0] served;

  always_comb begin
    for (int out = 0; out < P; out++) begin
      served[out] = 1'b1;
      for (int e = 0; e < NE; e++) begin
        for (int in = 0; in < P; in++) begin
          for (int v = 0; v < V; v++) begin
            if ((VPC == 1) && !unchecked[out] && bound_rules[out] && !out_phase[out] &&
                first_active[out][e] && out_enabled[out] && in_enabled[out][in] &&
                waiting_q[in][out][v] && room_spec[out][v] && !eligible[out][e][v/VPC][in]) begin
              served[out] = 1'b0;
            end
          end
        end
      end
    end
  end

  // The proof reads these bits, because its front end takes no implication.
  assign holds = {&(unchecked | booked_sum), &(unchecked | count_booked), &served,
                  &(unchecked | free_within), &(unchecked | count_step), &(unchecked | count_exact)};

  // ASSERTIONS
  a_pending_within :
  assert property (@(posedge clk) disable iff (!rst_n) pending_met)
  else $error("gr_sched_total_check: folded first cells below the dequeued ones");

  a_head_or_flight :
  assert property (@(posedge clk) disable iff (!rst_n) head_met)
  else $error("gr_sched_total_check: a VOQ cell neither at its crosspoint nor in flight");

  for (genvar out = 0; out < P; out++) begin : g_assert
    a_count_exact :
    assert property (@(posedge clk) disable iff (!rst_n) unchecked[out] || count_exact[out])
    else $error("gr_sched_total_check: output %0d counts differ from the dequeued cells", out);

    a_count_step :
    assert property (@(posedge clk) disable iff (!rst_n) unchecked[out] || count_step[out])
    else $error("gr_sched_total_check: output %0d counts differ from the next dequeues", out);

    a_count_booked :
    assert property (@(posedge clk) disable iff (!rst_n) unchecked[out] || count_booked[out])
    else $error("gr_sched_total_check: output %0d counts differ from the booked cells", out);

    a_booked_sum :
    assert property (@(posedge clk) disable iff (!rst_n) unchecked[out] || booked_sum[out])
    else $error("gr_sched_total_check: output %0d booked cells differ from the admitted", out);

    a_free_within :
    assert property (@(posedge clk) disable iff (!rst_n) unchecked[out] || free_within[out])
    else $error("gr_sched_total_check: output %0d returned more cells than it counts", out);

    a_first_eligible :
    assert property (@(posedge clk) disable iff (!rst_n) served[out])
    else $error("gr_sched_total_check: waiting VOQ at output %0d not eligible", out);
  end

endmodule
