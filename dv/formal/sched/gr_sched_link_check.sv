// Bound condition checker of one scheduler output: a waiting request is eligible for the first iteration.
module gr_sched_link_check #(
    parameter gr_pkg::gr_cfg_t CFG = gr_pkg::GR_CFG_FULL,
    parameter int unsigned RETURN_LAG = 2,  // cycles a return stays counted
    localparam int unsigned P = CFG.ports,
    localparam int unsigned V = gr_pkg::gr_vcs(CFG),
    localparam int unsigned C = CFG.classes,
    localparam int unsigned NE = CFG.max_iter,
    localparam int unsigned VIW = gr_pkg::gr_clog2(V),
    localparam int unsigned VPW = gr_pkg::gr_clog2(CFG.vcs_per_class),
    localparam int unsigned CW = gr_pkg::gr_cells_w(CFG),
    localparam int unsigned OCW = gr_pkg::gr_obuf_count_w(CFG),
    localparam int unsigned LEFT_W = $clog2(CFG.max_iter + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic accept_cycle,
    input logic flush,
    input logic [LEFT_W-1:0] iterations,  // I in force
    input logic [P-1:0] in_enable,
    input logic out_enable,
    input logic [C-1:0][gr_pkg::GR_ALPHA_W-1:0] alpha,
    input logic [NE-1:0] engine_active,
    input logic [NE-1:0] engine_first,
    input logic [NE-1:0][P-1:0] in_matched,
    input logic [P-1:0][C-1:0] req,
    input logic [P-1:0][C-1:0] req_first,
    input logic [P-1:0][C-1:0][VPW-1:0] req_vc_offset,
    input logic [NE-1:0][C-1:0][P-1:0] eligible,
    input logic [P-1:0][NE-1:0] fold_first,
    input logic [P-1:0][NE-1:0][CW-1:0] fold_cells,
    input logic [P-1:0][NE-1:0][VIW-1:0] fold_vc,
    input logic free_valid,
    input logic [VIW-1:0] free_vc,
    input logic [CW-1:0] free_cells,
    input logic [V-1:0][OCW-1:0] count,
    input logic applied_valid,  // return the counts take
    input logic [VIW-1:0] applied_vc,
    input logic [CW-1:0] applied_cells,
    input logic [NE-1:0] pending_valid,  // folds not yet counted
    input logic [NE-1:0][VIW-1:0] pending_vc,
    input logic [NE-1:0][CW-1:0] pending_cells,
    input logic [V-1:0] room_first,
    output logic rules_met,  // engine and row rules
    output logic [2:0] holds
);

  localparam int unsigned VPC = CFG.vcs_per_class;
  localparam int unsigned RESERVE = CFG.vc_reserve;
  localparam int unsigned POOL = CFG.obuf_cells - V * RESERVE;
  localparam int unsigned MAX_PKT = CFG.max_pkt_cells;
  localparam int unsigned WIDE = OCW + 8;

  // COUNTS OF THE SPECIFICATION
  // Per VC, the cells of every packet whose first cell was folded, less every return older
  // than RETURN_LAG cycles, so a return stays counted for that long. The counts wrap like
  // the scheduler's, and the equality below keeps them within its width.
  localparam int unsigned LAG = (RETURN_LAG < 1) ? 1 : RETURN_LAG;

  logic [V-1:0][OCW-1:0] spec_q;
  logic [V-1:0][OCW-1:0] spec_d;
  logic [V-1:0][OCW-1:0] lagged_q [LAG];
  logic [V-1:0][OCW-1:0] returned;
  logic [V-1:0][OCW-1:0] folded;
  logic [V-1:0][OCW-1:0] folded_q;

  always_comb begin
    returned = '0;
    if (free_valid) begin
      returned[free_vc] = OCW'(free_cells);
    end
    folded = '0;
    for (int v = 0; v < V; v++) begin
      for (int in = 0; in < P; in++) begin
        for (int e = 0; e < NE; e++) begin
          if (fold_first[in][e] && (fold_vc[in][e] == VIW'(v))) begin
            folded[v] = folded[v] + OCW'(fold_cells[in][e]);
          end
        end
      end
    end
    for (int v = 0; v < V; v++) begin
      spec_d[v] = spec_q[v] + folded[v] - lagged_q[LAG-1][v];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spec_q   <= '0;
      folded_q <= '0;
      for (int k = 0; k < LAG; k++) begin
        lagged_q[k] <= '0;
      end
    end else begin
      spec_q      <= spec_d;
      folded_q    <= folded;
      lagged_q[0] <= returned;
      for (int k = 1; k < LAG; k++) begin
        lagged_q[k] <= lagged_q[k-1];
      end
    end
  end

  // The scheduler registers the folds and the returns before its counts take them, so its
  // count is the specification's less the folds of the last cycle and the returns that
  // the specification still counts from the cycle before the last on. The folds of the
  // last cycle are the reserves it holds for the next count, and the return of the last
  // cycle is the record it holds.
  logic counts_match;

  always_comb begin
    logic [V-1:0][OCW-1:0] expected;
    expected = spec_q;
    for (int v = 0; v < V; v++) begin
      expected[v] = expected[v] - folded_q[v];
      for (int k = 1; k < LAG; k++) begin
        expected[v] = expected[v] - lagged_q[k][v];
      end
    end
    counts_match = expected == count;
    for (int v = 0; v < V; v++) begin
      logic [OCW-1:0] pending;
      pending = '0;
      for (int e = 0; e < NE; e++) begin
        if (pending_valid[e] && (pending_vc[e] == VIW'(v))) begin
          pending = pending + OCW'(pending_cells[e]);
        end
      end
      counts_match = counts_match && (pending == folded_q[v]) &&
          (folded_q[v] <= OCW'(NE * MAX_PKT)) &&
          (lagged_q[0][v] == ((applied_valid && (applied_vc == VIW'(v))) ?
                              OCW'(applied_cells) : '0));
      for (int k = 0; k < LAG; k++) begin
        counts_match = counts_match && (lagged_q[k][v] < OCW'(1 << CW));
      end
    end
  end

  // ROOM FOR 2 * I + 1 LARGEST PACKETS
  // The admission rule of the specification on its own counts. The packets whose first
  // cell was folded in the last cycle are those accepted in the slot before the last, and
  // the rule counts their cells as held by the VC judged and as taken from the free shared
  // space.
  logic [V-1:0] room_spec;

  always_comb begin
    logic signed [WIDE-1:0] shared_free;
    logic        [WIDE-1:0] recent;
    shared_free = WIDE'(POOL);
    recent      = '0;
    for (int v = 0; v < V; v++) begin
      recent = recent + WIDE'(folded_q[v]);
      if (spec_q[v] > OCW'(RESERVE)) begin
        shared_free = shared_free - WIDE'(spec_q[v] - OCW'(RESERVE));
      end
    end
    shared_free = shared_free - WIDE'(recent);
    for (int v = 0; v < V; v++) begin
      logic        [WIDE-1:0] held;
      logic signed [WIDE-1:0] shared;
      logic signed [WIDE-1:0] part;  // beyond the reserve
      logic signed [WIDE-1:0] left;  // of the reserve
      held = WIDE'(spec_q[v]) + recent - WIDE'(folded_q[v]);
      shared = (held > WIDE'(RESERVE)) ? WIDE'(held - WIDE'(RESERVE)) : '0;
      left = (held < WIDE'(RESERVE)) ? WIDE'(WIDE'(RESERVE) - held) : '0;
      part = WIDE'((2 * int'(iterations) + 1) * MAX_PKT) - left;
      room_spec[v] = (part <= 0) || ((part <= shared_free) &&
          (((shared + part) <<< 3) <= (shared_free <<< alpha[v/VPC])));
    end
  end

  // WAITING REQUESTS
  // Judged in the grant cycle on its request, with the enables and the room as they stood
  // at the end of the accept cycle before, when the engine room loaded. A request waits
  // while both ports are enabled and, when its next cell starts a packet, its VC has room
  // for I + 1 packets.
  logic [P-1:0] in_enable_q;
  logic         out_enable_q;
  logic [V-1:0] room_spec_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_enable_q  <= '0;
      out_enable_q <= 1'b0;
      room_spec_q  <= '0;
    end else begin
      in_enable_q  <= in_enable;
      out_enable_q <= out_enable;
      room_spec_q  <= room_spec;
    end
  end

  logic served;

  always_comb begin
    served = 1'b1;
    for (int e = 0; e < NE; e++) begin
      for (int in = 0; in < P; in++) begin
        for (int c = 0; c < C; c++) begin
          if (!accept_cycle && engine_active[e] && engine_first[e] && out_enable_q &&
              in_enable_q[in] && req[in][c] &&
              (!req_first[in][c] || room_spec_q[c*VPC+int'(req_vc_offset[in][c])]) &&
              !eligible[e][c][in]) begin
            served = 1'b0;
          end
        end
      end
    end
  end

  // ENGINE AND ROW RULES
  // At most I engines are active and the first-iteration engine has matched no input.
  always_comb begin
    int active;
    active    = 0;
    rules_met = (iterations != '0) && (int'(iterations) <= NE);
    for (int e = 0; e < NE; e++) begin
      active += int'(engine_active[e]);
      if (engine_first[e] && !accept_cycle && (in_matched[e] != '0)) begin
        rules_met = 1'b0;
      end
    end
    if (active > int'(iterations)) begin
      rules_met = 1'b0;
    end
  end

  // A flush clears the scheduler's counts but not the packets still to fold or return, so
  // both checks stop after it. In simulation the first-iteration check also waits until
  // the rules have held for a whole slot, because an iteration change leaves more engines
  // in flight than the new count.
  logic flushed_q;
  logic rules_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flushed_q <= 1'b0;
      rules_q   <= 1'b0;
    end else begin
      flushed_q <= flushed_q || flush;
      rules_q   <= rules_met;
    end
  end

  // The proof reads these bits, because its front end takes no implication.
  // Room for 2 * I + 1 packets also gives the rank-1 room that the requests are formed from.
  assign holds = {
    flushed_q || ((room_spec_q & ~room_first) == '0), flushed_q || counts_match, flushed_q || served
  };

  // ASSERTIONS
  a_counts_match :
  assert property (@(posedge clk) disable iff (!rst_n) holds[1])
  else $error("gr_sched_link_check: admission counts differ from the folded packets");

  a_first_room :
  assert property (@(posedge clk) disable iff (!rst_n) rules_met && rules_q |-> holds[2])
  else $error("gr_sched_link_check: room for 2 * I + 1 packets without rank-1 room");

  a_first_eligible :
  assert property (@(posedge clk) disable iff (!rst_n) rules_met && rules_q |-> holds[0])
  else $error("gr_sched_link_check: waiting request not eligible for the first iteration");

endmodule
