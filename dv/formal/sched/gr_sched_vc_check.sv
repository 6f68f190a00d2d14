// VC pointer checker of one crosspoint: accepts of other VCs of a class ahead of a waiting VC.
module gr_sched_vc_check #(
    parameter gr_pkg::gr_cfg_t CFG = gr_pkg::GR_CFG_FULL,
    parameter int unsigned LIMIT = 2 * CFG.vcs_per_class - 1,  // accepts of the pair
    localparam int unsigned V = gr_pkg::gr_vcs(CFG),
    localparam int unsigned NE = CFG.max_iter,
    localparam int unsigned VPC = CFG.vcs_per_class,
    localparam int unsigned VIW = gr_pkg::gr_clog2(V),
    localparam int unsigned VOQ_W = CFG.ann_depth * gr_pkg::gr_cells_w(CFG) + 1,
    localparam int unsigned KW = $clog2(2 * CFG.vcs_per_class)
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     accept_phase,
    input  logic                     flush,
    input  logic                     port_ok,
    input  logic [ V-1:0]            room_first,
    input  logic [ V-1:0][VOQ_W-1:0] voq,           // request state: started flag, then the counts
    input  logic [NE-1:0]            accept,
    input  logic [NE-1:0][  VIW-1:0] claim_vc,
    output logic [ V-1:0][     KW:0] passed,        // accepts of other VCs of the class
    output logic                     holds
);

  // ACCEPTS AHEAD OF A VC
  // A VC waits while the pair's ports are up and it has an unscheduled cell that continues
  // a packet or has rank-1 room, judged in every accept cycle, when the request loads. In
  // each accept cycle with an accept of another VC of its class and none of its own, its
  // count rises by one. The count restarts whenever the VC does not wait or is accepted.
  logic [V-1:0]       waiting;
  logic [V-1:0]       taken;
  logic [V-1:0]       others;  // another VC of the class taken
  logic [V-1:0][KW:0] passed_q;

  always_comb begin
    taken = '0;
    for (int e = 0; e < NE; e++) begin
      if (accept[e]) begin
        taken[claim_vc[e]] = 1'b1;
      end
    end
    for (int v = 0; v < V; v++) begin
      waiting[v] = port_ok && (voq[v][gr_pkg::gr_cells_w(CFG)-1:0] != '0) &&
          (voq[v][VOQ_W-1] || room_first[v]);
      others[v] = 1'b0;
      for (int w = 0; w < V; w++) begin
        others[v] = others[v] || ((w != v) && (w / VPC == v / VPC) && taken[w]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      passed_q <= '0;
    end else if (accept_phase) begin
      for (int v = 0; v < V; v++) begin
        if (!waiting[v] || taken[v]) begin
          passed_q[v] <= '0;
        end else if (others[v] && (passed_q[v] != '1)) begin
          passed_q[v] <= passed_q[v] + 1'b1;
        end
      end
    end
  end

  logic flushed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flushed_q <= 1'b0;
    end else begin
      flushed_q <= flushed_q || flush;
    end
  end

  always_comb begin
    holds = 1'b1;
    for (int v = 0; v < V; v++) begin
      holds = holds && (int'(passed_q[v]) + 1 < LIMIT + 1);
    end
  end

  assign passed = passed_q;

  // ASSERTIONS
  a_vc_limit :
  assert property (@(posedge clk) disable iff (!rst_n) flushed_q || holds)
  else $error("gr_sched_vc_check: a waiting VC passed over by K accepts of its class");

endmodule
