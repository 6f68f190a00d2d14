// First-cell checker of one crosspoint: the claims that start a packet and the fold after them.
module gr_sched_start_check #(
    parameter gr_pkg::gr_cfg_t CFG = gr_pkg::GR_CFG_FULL,
    localparam int unsigned V = gr_pkg::gr_vcs(CFG),
    localparam int unsigned C = CFG.classes,
    localparam int unsigned NE = CFG.max_iter,
    localparam int unsigned VIW = gr_pkg::gr_clog2(V),
    localparam int unsigned VPW = gr_pkg::gr_clog2(CFG.vcs_per_class),
    localparam int unsigned CW = gr_pkg::gr_cells_w(CFG),
    localparam int unsigned VOQ_W = CFG.ann_depth * gr_pkg::gr_cells_w(CFG) + 1
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     accept_phase,
    input  logic                     flush,
    input  logic                     port_ok,
    input  logic [ V-1:0]            room_first,
    input  logic [ V-1:0][VOQ_W-1:0] voq,            // request state: started flag, then the counts
    input  logic [ C-1:0]            req,
    input  logic [ C-1:0]            req_first,
    input  logic [ C-1:0]            req_ending,
    input  logic [ C-1:0][  VPW-1:0] req_vc_offset,
    input  logic [NE-1:0][    C-1:0] grant,
    input  logic [NE-1:0]            grant_room,
    input  logic [NE-1:0][   NE-1:0] order_young,
    input  logic [NE-1:0][   NE-1:0] order_old,
    input  logic [NE-1:0]            claim_ok,
    input  logic [NE-1:0]            claim_first,
    input  logic [NE-1:0][  VIW-1:0] claim_vc,
    input  logic [NE-1:0]            accept,
    input  logic [NE-1:0]            fold_valid,
    input  logic [NE-1:0]            fold_first,
    input  logic [NE-1:0][   CW-1:0] fold_cells,
    input  logic [NE-1:0][  VIW-1:0] fold_vc,
    output logic                     rules_met,      // output and row rules
    output logic [   3:0]            holds
);

  localparam int unsigned VPC = CFG.vcs_per_class;
  localparam int unsigned MAX_PKT = CFG.max_pkt_cells;
  localparam int unsigned NW = $clog2(NE + 1);

  // ACCEPTS OF THE LAST ACCEPT CYCLE
  logic [NE-1:0]          taken_q;
  logic [NE-1:0][VIW-1:0] taken_vc_q;
  logic [ V-1:0][ NW-1:0] starts_q;
  logic                   took_q;  // taken in the slot before
  logic [ V-1:0][ NW-1:0] starts_d;

  always_comb begin
    starts_d = '0;
    for (int e = 0; e < NE; e++) begin
      if (accept_phase && accept[e] && claim_first[e]) begin
        starts_d[claim_vc[e]] = starts_d[claim_vc[e]] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_q    <= '0;
      taken_vc_q <= '0;
      starts_q   <= '0;
      took_q     <= 1'b0;
    end else begin
      taken_q    <= accept_phase ? accept : '0;
      taken_vc_q <= claim_vc;
      starts_q   <= starts_d;
      if (accept_phase) begin
        took_q <= accept != '0;
      end
    end
  end

  // OUTPUT AND ROW RULES
  // A grant carries one class of a request, in the accept cycle. The claim orders are
  // permutations, and an accept takes a granted valid claim.
  function automatic logic permutation(logic [NE-1:0][NE-1:0] order);
    logic result;
    result = 1'b1;
    for (int k = 0; k < NE; k++) begin
      logic [NE-1:0] column;
      for (int j = 0; j < NE; j++) begin
        column[j] = order[j][k];
      end
      result = result && (order[k] != '0) && ((order[k] & (order[k] - 1'b1)) == '0) &&
          (column != '0) && ((column & (column - 1'b1)) == '0);
    end
    return result;
  endfunction

  always_comb begin
    rules_met = permutation(order_young) && permutation(order_old);
    for (int e = 0; e < NE; e++) begin
      if (((grant[e] & (grant[e] - 1'b1)) != '0) || ((grant[e] != '0) && !accept_phase) ||
          ((grant[e] & ~req) != '0) || (accept[e] && ((grant[e] == '0) || !claim_ok[e]))) begin
        rules_met = 1'b0;
      end
    end
  end

  // FIRST CELLS
  // A claim that may start a packet had room, and its request's next cell started one, or
  // another engine granted the pair, or the pair was taken in the slot before and its head
  // packet was within NE cells of its end. The fold reports exactly the accepts, on their
  // VCs, with no more first cells per VC than there were such claims, each of 1 to M cells.
  logic start_ok;
  logic fold_ok;
  logic vc_ok;

  always_comb begin
    start_ok = 1'b1;
    fold_ok  = 1'b1;
    vc_ok    = 1'b1;
    for (int c = 0; c < C; c++) begin
      vc_ok = vc_ok && (int'(req_vc_offset[c]) < VPC);
    end
    for (int e = 0; e < NE; e++) begin
      logic shared;
      shared = 1'b0;
      for (int f = 0; f < NE; f++) begin
        shared = shared || ((f != e) && (grant[f] != '0));
      end
      if (accept[e] && claim_first[e] && !(grant_room[e] && ((|(grant[e] & req_first)) ||
          shared || (took_q && (|(grant[e] & req_ending)))))) begin
        start_ok = 1'b0;
      end
      for (int c = 0; c < C; c++) begin
        if (accept[e] && grant[e][c] &&
            (claim_vc[e] != VIW'(c) * VIW'(VPC) + VIW'(req_vc_offset[c]))) begin
          fold_ok = 1'b0;
        end
      end
      if ((fold_valid[e] != taken_q[e]) || (fold_valid[e] && (fold_vc[e] != taken_vc_q[e])) ||
          (fold_first[e] && (!fold_valid[e] || (fold_cells[e] == '0) ||
                             (fold_cells[e] > CW'(MAX_PKT))))) begin
        fold_ok = 1'b0;
      end
    end
    for (int v = 0; v < V; v++) begin
      logic [NW-1:0] firsts;
      firsts = '0;
      for (int e = 0; e < NE; e++) begin
        firsts = firsts + NW'(fold_first[e] && (fold_vc[e] == VIW'(v)));
      end
      if (firsts > starts_q[v]) begin
        fold_ok = 1'b0;
      end
    end
  end

  // WAITING VOQS
  // A VC that has an unscheduled cell that continues a packet or has rank-1 room, while
  // the ports are up, in the accept cycle when the request loads, is requested for its
  // class in the grant cycle that follows, unless an accept of that cycle took the VC.
  // Checked at one VC per class, because with more the request may name another VC of
  // the class whose cells that cycle's accepts took.
  logic [C-1:0] wanted_q;
  logic         requested;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wanted_q <= '0;
    end else begin
      wanted_q <= '0;
      for (int v = 0; v < V; v++) begin
        logic taken;
        taken = 1'b0;
        for (int e = 0; e < NE; e++) begin
          taken = taken || (accept[e] && (claim_vc[e] == VIW'(v)));
        end
        if (accept_phase && port_ok && (voq[v][CW-1:0] != '0) &&
            (voq[v][VOQ_W-1] || room_first[v]) && !taken) begin
          wanted_q[v/VPC] <= 1'b1;
        end
      end
    end
  end

  assign requested = (VPC > 1) || ((wanted_q & ~req) == '0);

  // A flush clears the request state under a loaded request register, so the checks stop
  // after it. The port is masked before a flush and grants nothing then.
  logic flushed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flushed_q <= 1'b0;
    end else begin
      flushed_q <= flushed_q || flush;
    end
  end

  // The proof reads these bits, because its front end takes no implication.
  assign holds = {flushed_q || requested, vc_ok, flushed_q || fold_ok, flushed_q || start_ok};

  // ASSERTIONS
  a_start_charged :
  assert property (@(posedge clk) disable iff (!rst_n) holds[0])
  else $error("gr_sched_start_check: first-cell claim without room or charge");

  a_fold_starts :
  assert property (@(posedge clk) disable iff (!rst_n) holds[1])
  else $error("gr_sched_start_check: fold reports more first cells than were claimed");

  a_requested :
  assert property (@(posedge clk) disable iff (!rst_n) holds[3])
  else $error("gr_sched_start_check: waiting VC of a class not requested");

  a_request_vc :
  assert property (@(posedge clk) disable iff (!rst_n) vc_ok)
  else $error("gr_sched_start_check: request names a VC outside its class");

endmodule
