// Admission checker of one scheduler output: the shared pool against the folded packets.
module gr_sched_room_check #(
    parameter gr_pkg::gr_cfg_t CFG = gr_pkg::GR_CFG_FULL,
    localparam int unsigned P = CFG.ports,
    localparam int unsigned V = gr_pkg::gr_vcs(CFG),
    localparam int unsigned C = CFG.classes,
    localparam int unsigned NE = CFG.max_iter,
    localparam int unsigned VIW = gr_pkg::gr_clog2(V),
    localparam int unsigned VPW = gr_pkg::gr_clog2(CFG.vcs_per_class),
    localparam int unsigned CLW = gr_pkg::gr_clog2(C),
    localparam int unsigned RKW = gr_pkg::gr_clog2(2 * CFG.max_iter),
    localparam int unsigned CW = gr_pkg::gr_cells_w(CFG),
    localparam int unsigned OCW = gr_pkg::gr_obuf_count_w(CFG),
    localparam int unsigned FREE_W = OCW + 5
) (
    input logic clk,
    input logic rst_n,
    input logic accept_cycle,
    input logic [V-1:0] fence,
    input logic flush,
    input logic [NE-1:0] engine_active_next,
    input logic [NE-1:0][RKW-1:0] engine_rank_next,
    input logic [P-1:0][C-1:0] req_first,
    input logic [P-1:0][C-1:0] req_ending,
    input logic [P-1:0][C-1:0][VPW-1:0] req_vc_offset,
    input logic [NE-1:0][P-1:0] grant,  // as sent in the accept cycle
    input logic [NE-1:0][CLW-1:0] grant_class,
    input logic [NE-1:0][P-1:0] grant_room,
    input logic [NE-1:0][P-1:0] accept,
    input logic [NE-1:0][P-1:0] accept_start,
    input logic [P-1:0][NE-1:0] fold_valid,
    input logic [P-1:0][NE-1:0] fold_first,
    input logic [P-1:0][NE-1:0][CW-1:0] fold_cells,
    input logic [P-1:0][NE-1:0][VIW-1:0] fold_vc,
    input logic free_valid,
    input logic [VIW-1:0] free_vc,
    input logic [CW-1:0] free_cells,
    input logic [V-1:0][OCW-1:0] count,
    input logic signed [FREE_W-1:0] free_pool,
    output logic rules_met,  // row and engine rules
    output logic [1:0] holds
);

  localparam int unsigned VPC = CFG.vcs_per_class;
  localparam int unsigned RESERVE = CFG.vc_reserve;
  localparam int unsigned POOL = CFG.obuf_cells - V * RESERVE;
  localparam int unsigned MAX_PKT = CFG.max_pkt_cells;
  localparam int unsigned SUM_W = OCW + $clog2(V + 1);
  localparam int unsigned NW = $clog2(NE + 1);

  // REQUESTS OF THE ACCEPT CYCLE
  // The rows register their accepts, so the accepts of an accept cycle arrive with their
  // folds in the grant cycle that follows. The request registers load at the end of the
  // accept cycle, so their values of that cycle are kept here, and so is whether each
  // input was taken in the slot before.
  logic [P-1:0][C-1:0]          req_first_q;
  logic [P-1:0][C-1:0]          req_ending_q;
  logic [P-1:0][C-1:0][VPW-1:0] req_vc_offset_q;
  logic [P-1:0]                 took_q;

  function automatic logic [VIW-1:0] vc_of(logic [CLW-1:0] class_index, logic [VPW-1:0] offset);
    return VIW'(class_index) * VIW'(VPC) + VIW'(offset);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_first_q     <= '0;
      req_ending_q    <= '0;
      req_vc_offset_q <= '0;
      took_q          <= '0;
    end else if (accept_cycle) begin
      req_first_q     <= req_first;
      req_ending_q    <= req_ending;
      req_vc_offset_q <= req_vc_offset;
    end else begin
      for (int in = 0; in < P; in++) begin
        took_q[in] <= 1'b0;
        for (int e = 0; e < NE; e++) begin
          if (accept[e][in]) begin
            took_q[in] <= 1'b1;
          end
        end
      end
    end
  end

  // ROW RULES
  // A request names a VC of its class. An accept arrives in the grant cycle for a grant
  // this output sent in the accept cycle before. A first-cell accept had room, and its
  // request's next cell started a packet, or another engine granted the same input, or the
  // input was taken in the slot before with its head packet within NE cells of its end.
  // The fold beside it reports exactly the accepts, on their VCs, and no more first cells
  // per input and VC than there are first-cell accepts, each of 1 to M cells.
  logic row_met;

  always_comb begin
    row_met = 1'b1;
    for (int in = 0; in < P; in++) begin
      for (int c = 0; c < C; c++) begin
        if (int'(req_vc_offset[in][c]) >= VPC) begin
          row_met = 1'b0;
        end
      end
      for (int e = 0; e < NE; e++) begin
        logic shared;
        shared = 1'b0;
        for (int f = 0; f < NE; f++) begin
          shared = shared || ((f != e) && grant[f][in]);
        end
        if (accept[e][in] && !(!accept_cycle && grant[e][in])) begin
          row_met = 1'b0;
        end
        if (accept[e][in] && accept_start[e][in] && !(grant_room[e][in] &&
            (req_first_q[in][grant_class[e]] || shared ||
             (took_q[in] && req_ending_q[in][grant_class[e]])))) begin
          row_met = 1'b0;
        end
        if ((fold_valid[in][e] != accept[e][in]) || (fold_valid[in][e] && (fold_vc[in][e] != vc_of(
                grant_class[e], req_vc_offset_q[in][grant_class[e]]
            ))) || (fold_first[in][e] && (!fold_valid[in][e] || (fold_cells[in][e] == '0) ||
                                          (fold_cells[in][e] > CW'(MAX_PKT))))) begin
          row_met = 1'b0;
        end
      end
      for (int v = 0; v < V; v++) begin
        logic [NW-1:0] firsts;
        logic [NW-1:0] starts;
        firsts = '0;
        starts = '0;
        for (int e = 0; e < NE; e++) begin
          firsts = firsts + NW'(fold_first[in][e] && (fold_vc[in][e] == VIW'(v)));
          starts = starts +
              NW'(accept[e][in] && accept_start[e][in] &&
                  (vc_of(grant_class[e], req_vc_offset_q[in][grant_class[e]]) == VIW'(v)));
        end
        if (firsts > starts) begin
          row_met = 1'b0;
        end
      end
    end
  end

  // ENGINE AND OBUF RULES
  // The engines active in the next slot have distinct ranks, and a free returns no more
  // cells than its VC counts when the counts take it.
  logic engine_met;
  logic free_met;
  logic fenced_q;

  always_comb begin
    engine_met = 1'b1;
    for (int e = 0; e < NE; e++) begin
      for (int f = e + 1; f < NE; f++) begin
        if (accept_cycle && engine_active_next[e] && engine_active_next[f] &&
            (engine_rank_next[e] == engine_rank_next[f])) begin
          engine_met = 1'b0;
        end
      end
      if (accept_cycle && engine_active_next[e] && (int'(engine_rank_next[e]) >= NE)) begin
        engine_met = 1'b0;
      end
    end
    free_met = !free_valid || fenced_q || flush ||
        ((int'(free_vc) < V) && (free_cells <= count[free_vc]));
  end

  // POOL
  // Checked until the first fence or flush, because a fenced VC is admitted without room
  // and the obuf returns the cells of a flushed port that the counts no longer hold.
  logic [SUM_W-1:0] shared_total;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fenced_q <= 1'b0;
    end else if ((fence != '0) || flush) begin
      fenced_q <= 1'b1;
    end
  end

  always_comb begin
    shared_total = '0;
    for (int v = 0; v < V; v++) begin
      if (count[v] > OCW'(RESERVE)) begin
        shared_total = shared_total + SUM_W'(count[v] - OCW'(RESERVE));
      end
    end
  end

  // The free rule is taken a cycle late, so the counts of a cycle rest only on the frees of
  // earlier cycles. The admission task proves the rule from those counts.
  logic free_met_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_met_q <= 1'b1;
    end else begin
      free_met_q <= free_met;
    end
  end

  // The proof reads these bits, because its front end takes no implication.
  assign rules_met = row_met && engine_met && free_met_q;
  assign holds[0]  = fenced_q || (fence != '0) || flush || (shared_total <= SUM_W'(POOL));
  assign holds[1]  = free_pool == FREE_W'(POOL) - FREE_W'(shared_total);

  // ASSERTIONS
  a_row_rule :
  assert property (@(posedge clk) disable iff (!rst_n) row_met)
  else $error("gr_sched_room_check: accept or fold breaks the row rules");

  a_engine_rule :
  assert property (@(posedge clk) disable iff (!rst_n) engine_met)
  else $error("gr_sched_room_check: engines in flight share a rank");

  a_shared_fits :
  assert property (@(posedge clk) disable iff (!rst_n) holds[0])
  else $error("gr_sched_room_check: shared parts above the shared pool");

endmodule
