// Match and admission checker of the scheduler, bound to gr_sched or placed by a proof harness.
module gr_sched_match_check #(
    parameter gr_pkg::gr_cfg_t CFG = gr_pkg::GR_CFG_FULL,
    parameter type ann_t = logic,
    parameter type deq_t = logic,
    parameter type ob_free_t = logic,
    parameter type fl_cmd_t = logic,
    localparam int unsigned P = CFG.ports,
    localparam int unsigned V = gr_pkg::gr_vcs(CFG),
    localparam int unsigned OCW = gr_pkg::gr_obuf_count_w(CFG)
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  ann_t     [P-1:0]                 ann,
    input  deq_t     [P-1:0]                 deq,
    input  ob_free_t [P-1:0]                 ob_free,
    input  logic     [P-1:0][V-1:0]          ob_fence,
    input  fl_cmd_t                          fl_cmd,
    input  logic     [P-1:0][V-1:0][OCW-1:0] adm_count,
    output logic                             rules_met,  // neighbour rules, assumed by the proof
    output logic     [  4:0]                 holds       // the properties, asserted by the proof
);

  localparam int unsigned D = CFG.ann_depth;
  localparam int unsigned PW = gr_pkg::gr_port_w(CFG);
  localparam int unsigned VIW = gr_pkg::gr_clog2(V);
  localparam int unsigned CW = gr_pkg::gr_cells_w(CFG);
  localparam int unsigned DW = $clog2(D + 1);
  localparam int unsigned AW = OCW + 1;
  localparam int unsigned RESERVE = CFG.vc_reserve;
  localparam int unsigned POOL = CFG.obuf_cells - V * RESERVE;
  localparam int unsigned SUM_W = AW + $clog2(V + 1);

  // SHADOW VOQS
  // Announced packets in order, the cells taken from the head packet, and per output VC
  // the cells admitted at the dequeue of a first cell less the cells freed.
  logic [P-1:0][P-1:0][ V-1:0][DW-1:0]         packets_q;
  logic [P-1:0][P-1:0][ V-1:0][ D-1:0][CW-1:0] cells_q;
  logic [P-1:0][P-1:0][ V-1:0][CW-1:0]         taken_q;
  logic [P-1:0][V-1:0][AW-1:0]                 admitted_q;
  logic [P-1:0][V-1:0][AW-1:0]                 admitted_late;  // admitted_q a cycle late
  logic [P-1:0]                                unchecked_q;  // fenced or flushed output

  logic [P-1:0][P-1:0][ V-1:0][DW-1:0]         packets_d;
  logic [P-1:0][P-1:0][ V-1:0][ D-1:0][CW-1:0] cells_d;
  logic [P-1:0][P-1:0][ V-1:0][CW-1:0]         taken_d;
  logic [P-1:0][V-1:0][AW-1:0]                 admitted_d;
  logic [P-1:0]                                unchecked_d;

  always_comb begin
    packets_d   = packets_q;
    cells_d     = cells_q;
    taken_d     = taken_q;
    admitted_d  = admitted_q;
    unchecked_d = unchecked_q;

    // dequeues
    // The port is tested before the VCs, which keeps large simulations fast.
    for (int in = 0; in < P; in++) begin
      for (int out = 0; out < P; out++) begin
        for (int v = 0; v < V && deq[in].valid && (deq[in].port == PW'(out)); v++) begin
          if ((deq[in].vc == 4'(v)) && (packets_q[in][out][v] != '0)) begin
            if (taken_q[in][out][v] == '0) begin
              admitted_d[out][v] = admitted_d[out][v] + AW'(cells_q[in][out][v][0]);
            end
            if (taken_q[in][out][v] + 1'b1 == cells_q[in][out][v][0]) begin
              taken_d[in][out][v]   = '0;
              packets_d[in][out][v] = packets_q[in][out][v] - 1'b1;
              for (int k = 0; k + 1 < D; k++) begin
                cells_d[in][out][v][k] = cells_q[in][out][v][k+1];
              end
              cells_d[in][out][v][D-1] = '0;
            end else begin
              taken_d[in][out][v] = taken_q[in][out][v] + 1'b1;
            end
          end
        end
      end
    end

    // announcements, after the dequeues of the same cycle
    for (int in = 0; in < P; in++) begin
      for (int out = 0; out < P; out++) begin
        for (int v = 0; v < V && ann[in].valid && (ann[in].port == PW'(out)); v++) begin
          if (ann[in].vc == 4'(v)) begin
            for (int k = 0; k < D; k++) begin
              if (packets_d[in][out][v] == DW'(k)) begin
                cells_d[in][out][v][k] = ann[in].cells;
              end
            end
            if (packets_d[in][out][v] < DW'(D)) begin
              packets_d[in][out][v] = packets_d[in][out][v] + 1'b1;
            end
          end
        end
      end
    end

    // frees
    for (int out = 0; out < P; out++) begin
      for (int v = 0; v < V; v++) begin
        if (ob_free[out].valid && (ob_free[out].vc == 4'(v))) begin
          admitted_d[out][v] = (admitted_d[out][v] > AW'(ob_free[out].count)) ?
              admitted_d[out][v] - AW'(ob_free[out].count) : '0;
        end
        if (ob_fence[out][v]) begin
          unchecked_d[out] = 1'b1;
        end
      end
    end

    // A flush clears the VOQs of the port in both directions. The obufs then return cells
    // of the flushed port's packets, so the admission of every output is left unchecked.
    if (fl_cmd.valid) begin
      unchecked_d = '1;
      for (int in = 0; in < P; in++) begin
        for (int out = 0; out < P; out++) begin
          if ((fl_cmd.port == PW'(in)) || (fl_cmd.port == PW'(out))) begin
            packets_d[in][out] = '0;
            cells_d[in][out]   = '0;
            taken_d[in][out]   = '0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      packets_q     <= '0;
      cells_q       <= '0;
      taken_q       <= '0;
      admitted_q    <= '0;
      admitted_late <= '0;
      unchecked_q   <= '0;
    end else begin
      packets_q     <= packets_d;
      cells_q       <= cells_d;
      taken_q       <= taken_d;
      admitted_q    <= admitted_d;
      admitted_late <= admitted_q;
      unchecked_q   <= unchecked_d;
    end
  end

  // SUMS
  // The scheduler's counts take a packet a cycle after its first cell is dequeued at one
  // iteration, so they are held against the cells admitted up to the cycle before.
  logic [P-1:0][SUM_W-1:0] shared_admitted;
  logic [P-1:0][SUM_W-1:0] shared_counted;
  logic [P-1:0]            counts_cover;
  logic [P-1:0][    P-1:0] takers;
  logic [P-1:0]            taken_twice;
  logic [P-1:0]            empty_taken;
  logic [P-1:0]            ann_ok;
  logic [P-1:0]            free_ok;
  logic [P-1:0]            admitted_fits;
  logic [P-1:0]            counted_fits;

  always_comb begin
    logic taken_once;
    for (int out = 0; out < P; out++) begin
      shared_admitted[out] = '0;
      shared_counted[out]  = '0;
      counts_cover[out]    = 1'b1;
      for (int v = 0; v < V; v++) begin
        if (admitted_q[out][v] > AW'(RESERVE)) begin
          shared_admitted[out] = shared_admitted[out] + SUM_W'(admitted_q[out][v] - AW'(RESERVE));
        end
        if (adm_count[out][v] > OCW'(RESERVE)) begin
          shared_counted[out] = shared_counted[out] + SUM_W'(adm_count[out][v] - OCW'(RESERVE));
        end
        counts_cover[out] = counts_cover[out] && (AW'(adm_count[out][v]) >= admitted_late[out][v]);
      end
      admitted_fits[out] = unchecked_q[out] || (shared_admitted[out] <= SUM_W'(POOL));
      counted_fits[out]  = unchecked_q[out] || (shared_counted[out] <= SUM_W'(POOL));
    end

    for (int out = 0; out < P; out++) begin
      for (int in = 0; in < P; in++) begin
        takers[out][in] = deq[in].valid && (deq[in].port == PW'(out));
      end
      taken_twice[out] = 1'b0;
      taken_once       = 1'b0;
      for (int in = 0; in < P; in++) begin
        taken_twice[out] = taken_twice[out] || (taken_once && takers[out][in]);
        taken_once       = taken_once || takers[out][in];
      end
    end

    for (int in = 0; in < P; in++) begin
      empty_taken[in] = deq[in].valid && ((32'(deq[in].vc) >= V) ||
          (packets_q[in][deq[in].port][VIW'(deq[in].vc)] == '0));
      ann_ok[in] = !ann[in].valid || ((32'(ann[in].vc) < V) && (ann[in].cells != '0) &&
          (32'(ann[in].cells) <= CFG.max_pkt_cells) &&
          (packets_q[in][ann[in].port][VIW'(ann[in].vc)] < DW'(D)));
    end

    for (int out = 0; out < P; out++) begin
      free_ok[out] = !ob_free[out].valid || unchecked_q[out] || ((32'(ob_free[out].vc) < V) &&
          (AW'(ob_free[out].count) <= admitted_q[out][VIW'(ob_free[out].vc)]));
    end
  end

  // PROPERTY BITS
  // The proof reads these bits, because its front end takes no implication.
  assign rules_met = (&ann_ok) && (&free_ok);
  assign holds[0]  = !(|taken_twice);
  assign holds[1]  = !(|empty_taken);
  assign holds[2]  = &admitted_fits;
  assign holds[3]  = &counted_fits;
  assign holds[4]  = &(unchecked_q | counts_cover);

  // ASSERTIONS
  for (genvar port = 0; port < P; port++) begin : g_assert
    a_ann_rule :
    assert property (@(posedge clk) !rst_n || ann_ok[port])
    else $error("gr_sched_match_check: input %0d announced past the VOQ depth", port);

    a_free_rule :
    assert property (@(posedge clk) !rst_n || free_ok[port])
    else $error("gr_sched_match_check: output %0d freed more cells than were admitted", port);

    a_output_once :
    assert property (@(posedge clk) !rst_n || !taken_twice[port])
    else $error("gr_sched_match_check: output %0d matched to two inputs", port);

    a_voq_holds_cell :
    assert property (@(posedge clk) !rst_n || !empty_taken[port])
    else $error("gr_sched_match_check: input %0d dequeued an empty VOQ", port);

    a_admitted_fits :
    assert property (@(posedge clk) !rst_n || admitted_fits[port])
    else $error("gr_sched_match_check: output %0d admitted past its shared pool", port);

    a_counted_fits :
    assert property (@(posedge clk) !rst_n || counted_fits[port])
    else $error("gr_sched_match_check: output %0d counts past its shared pool", port);

    a_counts_cover :
    assert property (@(posedge clk) !rst_n || unchecked_q[port] || counts_cover[port])
    else $error("gr_sched_match_check: output %0d counts fewer cells than were admitted", port);
  end

endmodule
