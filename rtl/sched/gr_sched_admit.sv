// Output admission counters and ranked room of one output.
module gr_sched_admit #(
    parameter gr_pkg::gr_cfg_t CFG = gr_pkg::GR_CFG_FULL,
    localparam int unsigned V = gr_pkg::gr_vcs(CFG),
    localparam int unsigned C = CFG.classes,
    localparam int unsigned NE = CFG.max_iter,
    localparam int unsigned RANKS = 2 * NE,
    localparam int unsigned VIW = gr_pkg::gr_clog2(V),
    localparam int unsigned CW = gr_pkg::gr_cells_w(CFG),
    localparam int unsigned OCW = gr_pkg::gr_obuf_count_w(CFG)
) (
    input logic                                 clk,
    // rst_n also disables the assertions, which lint counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic                                 rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic [C-1:0][gr_pkg::GR_ALPHA_W-1:0] alpha,
    input logic [V-1:0]                         fence,
    input logic                                 clear,

    // RESERVE AND FREE
    input logic [ NE-1:0]          reserve_valid,
    input logic [ NE-1:0][VIW-1:0] reserve_vc,
    input logic [ NE-1:0][ CW-1:0] reserve_cells,
    input logic                    free_valid,
    input logic [VIW-1:0]          free_vc,
    input logic [ CW-1:0]          free_cells,

    // COUNT AND ROOM
    output logic [V-1:0][  OCW-1:0] count,
    output logic [V-1:0][RANKS-1:0] room    // [v][r-1]: room for r largest packets
);

  localparam int unsigned CAPACITY = CFG.obuf_cells;
  localparam int unsigned RESERVE = CFG.vc_reserve;
  localparam int unsigned SHARED = CAPACITY - V * RESERVE;
  localparam int unsigned MAX_PKT = CFG.max_pkt_cells;
  localparam int unsigned WIDE = OCW + 8;
  localparam int unsigned VPC = CFG.vcs_per_class;

  // COUNTERS
  // Occupied in the obuf plus reserved for admitted packets not yet arrived. A fenced VC
  // keeps counting, because the obuf returns every cell it frees there. A flush clears every
  // count and wins over a same-cycle change.
  logic [V-1:0][OCW-1:0] count_q;
  logic [V-1:0][OCW-1:0] count_d;

  always_comb begin
    for (int v = 0; v < V; v++) begin
      logic [OCW+1:0] next;
      next = (OCW + 2)'(count_q[v]);
      for (int e = 0; e < NE; e++) begin
        if (reserve_valid[e] && (reserve_vc[e] == VIW'(v))) begin
          next = next + (OCW + 2)'(reserve_cells[e]);
        end
      end
      if (free_valid && (free_vc == VIW'(v))) begin
        next = next - (OCW + 2)'(free_cells);
      end
      count_d[v] = clear ? '0 : OCW'(next);
    end
  end

  assign count = count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else begin
      count_q <= count_d;
    end
  end

  // SHARED POOL
  logic [   V-1:0][WIDE-1:0] reserve_free;
  logic [   V-1:0][WIDE-1:0] shared_part;
  logic [WIDE-1:0]           shared_used;
  logic [WIDE-1:0]           shared_free;

  always_comb begin
    shared_used = '0;
    for (int v = 0; v < V; v++) begin
      if (count_q[v] >= OCW'(RESERVE)) begin
        reserve_free[v] = '0;
        shared_part[v]  = WIDE'(count_q[v]) - WIDE'(RESERVE);
      end else begin
        reserve_free[v] = WIDE'(RESERVE) - WIDE'(count_q[v]);
        shared_part[v]  = '0;
      end
      shared_used = shared_used + shared_part[v];
    end
    shared_free = (shared_used >= WIDE'(SHARED)) ? '0 : WIDE'(SHARED) - shared_used;
  end

  // RANKED ROOM
  // Rank r needs room for r largest packets. Whatever the VC reserve cannot hold comes from
  // the shared pool, which must cover it, and the VC's shared use with it must stay within
  // the class's dynamic threshold, compared as 8 * (s + need) <= SF << code so that
  // alpha = 2 ** (code - 3) needs no multiply. A fenced VC has room at every rank.
  logic [V-1:0][RANKS-1:0] room_d;

  always_comb begin
    for (int v = 0; v < V; v++) begin
      logic [gr_pkg::GR_ALPHA_W-1:0] code;
      logic [              WIDE+7:0] scaled_free;
      code = '0;
      for (int c = 0; c < C; c++) begin
        if (v / VPC == c) begin
          code = alpha[c];
        end
      end
      scaled_free = (WIDE + 8)'(shared_free) << code;
      for (int r = 1; r <= RANKS; r++) begin
        logic [WIDE-1:0] want;
        logic [WIDE-1:0] need;
        logic [WIDE+7:0] scaled_use;
        want = WIDE'(r * MAX_PKT);
        need = (want > reserve_free[v]) ? want - reserve_free[v] : '0;
        scaled_use = ((WIDE + 8)'(shared_part[v]) + (WIDE + 8)'(need)) << 3;
        room_d[v][r-1] = fence[v] || (need == '0) ||
            ((need <= shared_free) && (scaled_use <= scaled_free));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      room <= '0;
    end else begin
      room <= room_d;
    end
  end

  // ASSERTIONS
  // A fenced VC is admitted without room, so the bounds hold only while no VC is fenced.
  logic [WIDE-1:0] total;

  always_comb begin
    total = '0;
    for (int v = 0; v < V; v++) begin
      total = total + WIDE'(count_q[v]);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) (fence == '0) |-> total <= WIDE'(CAPACITY))
  else $error("admission count above obuf capacity");

  assert property (@(posedge clk) disable iff (!rst_n)
      (fence == '0) |-> shared_used <= WIDE'(SHARED))
  else $error("shared parts above the shared pool");

  for (genvar v = 0; v < V; v++) begin : g_assert_free
    assert property (@(posedge clk) disable iff (!rst_n)
        (free_valid && (free_vc == VIW'(v)) && !clear) |->
        (WIDE'(free_cells) <= WIDE'(count_q[v])))
    else $error("obuf freed more cells than were admitted");
  end

endmodule
