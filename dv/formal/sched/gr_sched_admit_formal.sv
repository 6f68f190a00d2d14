// Proof harness of one output's admission counters at the FORMAL build.
module gr_sched_admit_formal (
    input  logic          clk,
    input  logic [1023:0] free,       // a free value in every cycle
    output logic          started,
    output logic          rules_met,
    output logic          holds
);

  localparam gr_pkg::gr_cfg_t CFG = gr_pkg::GR_CFG_FORMAL;
  localparam int unsigned V = gr_pkg::gr_vcs(CFG);
  localparam int unsigned C = CFG.classes;
  localparam int unsigned NE = CFG.max_iter;
  localparam int unsigned VIW = gr_pkg::gr_clog2(V);
  localparam int unsigned CW = gr_pkg::gr_cells_w(CFG);
  localparam int unsigned OCW = gr_pkg::gr_obuf_count_w(CFG);
  localparam int unsigned FREE_W = OCW + 5;
  localparam int unsigned SHARED = CFG.obuf_cells - V * CFG.vc_reserve;

  // RESET
  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q;

  // FREE INPUTS
  typedef struct packed {
    logic [C-1:0][gr_pkg::GR_ALPHA_W-1:0] alpha;
    logic [V-1:0]                         fence;
    logic                                 clear;
    logic [NE-1:0]                        reserve_valid;
    logic [NE-1:0][VIW-1:0]               reserve_vc;
    logic [NE-1:0][CW-1:0]                reserve_cells;
    logic                                 free_valid;
    logic [VIW-1:0]                       free_vc;
    logic [CW-1:0]                        free_cells;
    logic                                 load;
    logic [NE-1:0][2*NE-1:0]              rank;
  } inputs_t;

  inputs_t in;

  assign in = free[$bits(inputs_t)-1:0];

  // DESIGN
  logic [V-1:0][OCW-1:0]        count;
  logic [V-1:0]                 room_first;
  logic [  0:0][ NE-1:0][V-1:0] room;

  gr_sched_admit #(
      .CFG   (CFG),
      .COPIES(1)
  ) u_admit (
      .clk          (clk),
      .rst_n        (rst_n),
      .alpha        (in.alpha),
      .fence        (in.fence),
      .clear        (in.clear),
      .reserve_valid(in.reserve_valid),
      .reserve_vc   (in.reserve_vc),
      .reserve_cells(in.reserve_cells),
      .free_valid   (in.free_valid),
      .free_vc      (in.free_vc),
      .free_cells   (in.free_cells),
      .load         (in.load),
      .rank         (in.rank),
      .count        (count),
      .room_first   (room_first),
      .room         (room)
  );

  // NEIGHBOUR RULES
  // A packet has 1 to 4 cells, a free returns no more cells than its VC counts, and the
  // reserves of a cycle leave every count within its width. The unit registers the free
  // and the reserves at its input and applies them a cycle later, so the rules are stated
  // for the registered values, against the counts they change.
  always_comb begin
    rules_met = !u_admit.free_valid_q || (u_admit.free_cells_q <= count[u_admit.free_vc_q]);
    for (int v = 0; v < V; v++) begin
      logic [OCW+2:0] total;
      total = (OCW + 3)'(count[v]);
      for (int e = 0; e < NE; e++) begin
        if (u_admit.reserve_valid_q[e] && (u_admit.reserve_vc_q[e] == VIW'(v))) begin
          total = total + (OCW + 3)'(u_admit.reserve_cells_q[e]);
        end
      end
      if (total > (OCW + 3)'((1 << OCW) - 1)) begin
        rules_met = 1'b0;
      end
    end
    for (int e = 0; e < NE; e++) begin
      if (u_admit.reserve_valid_q[e] && ((u_admit.reserve_cells_q[e] == '0) ||
          (u_admit.reserve_cells_q[e] > CW'(CFG.max_pkt_cells)))) begin
        rules_met = 1'b0;
      end
    end
  end

  // PROPERTY
  // The free shared pool register equals the pool less the shared parts of the counts, and
  // the registered reserve left and shared part of every VC are those of its count.
  always_comb begin
    logic signed [FREE_W-1:0] shared_total;
    shared_total = '0;
    holds        = 1'b1;
    for (int v = 0; v < V; v++) begin
      if (count[v] > OCW'(CFG.vc_reserve)) begin
        shared_total = shared_total + FREE_W'(count[v] - OCW'(CFG.vc_reserve));
      end
      holds = holds && (u_admit.gap[v] == u_admit.gap_of(count[v])) &&
          (u_admit.shared_small[v] == u_admit.shared_small_of(count[v]));
    end
    holds = holds && (u_admit.free_pool_q == FREE_W'(SHARED) - shared_total);

    // The decoded VC of the free record and the cells of the registered reserves agree
    // with the record and the valid flags.
    for (int v = 0; v < V; v++) begin
      holds = holds && (u_admit.free_hot_q[v] ==
                        (u_admit.free_valid_q && (u_admit.free_vc_q == VIW'(v))));
    end
    for (int e = 0; e < NE; e++) begin
      holds = holds && (u_admit.reserve_valid_q[e] || (u_admit.reserve_cells_q[e] == '0));
    end
  end

  assign started = started_q;

endmodule
