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

  // The free is taken from the count beside the reserves, which arrive late from the fold.
  // The reserves of one cycle are added to the low bits only, and the carry out selects
  // between the high bits as they are and plus one, both formed early. The result is the
  // same modulo 2 ** OCW.
  localparam int unsigned SUM_W = (CW + $clog2(NE + 1) < OCW) ? CW + $clog2(NE + 1) : OCW;

  always_comb begin
    for (int v = 0; v < V; v++) begin
      logic [OCW-1:0]            base;
      logic [OCW-1:0]            base_up;
      logic [ NE-1:0][SUM_W-1:0] term;
      logic [SUM_W:0]            low;
      base = count_q[v];
      if (free_valid && (free_vc == VIW'(v))) begin
        base = base - OCW'(free_cells);
      end
      base_up = base + (OCW'(1) << SUM_W);
      for (int e = 0; e < NE; e++) begin
        term[e] = '0;
        if (reserve_valid[e] && (reserve_vc[e] == VIW'(v))) begin
          term[e] = SUM_W'(reserve_cells[e]);
        end
      end
      for (int step = 1; step < NE; step = step * 2) begin
        for (int k = 0; k + step < NE; k = k + 2 * step) begin
          term[k] = term[k] + term[k+step];
        end
      end
      low                   = (SUM_W + 1)'(base[SUM_W-1:0]) + (SUM_W + 1)'(term[0]);
      count_d[v]            = low[SUM_W] ? base_up : base;
      count_d[v][SUM_W-1:0] = low[SUM_W-1:0];
      if (clear) begin
        count_d[v] = '0;
      end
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
  logic [   V-1:0][WIDE-1:0] shared_part;
  logic [WIDE-1:0]           shared_used;

  always_comb begin
    shared_used = '0;
    for (int v = 0; v < V; v++) begin
      shared_part[v] = (count_q[v] >= OCW'(RESERVE)) ? WIDE'(count_q[v]) - WIDE'(RESERVE) : '0;
      shared_used    = shared_used + shared_part[v];
    end
  end

  // RANKED ROOM
  // Rank r needs room for r largest packets. Whatever the VC reserve cannot hold comes from
  // the shared pool, which must cover it, and the VC's shared use with it must stay within
  // the class's dynamic threshold, 8 * (s + need) <= SF << code, so that
  // alpha = 2 ** (code - 3) needs no multiply. A fenced VC has room at every rank.
  //
  // The sum of the shared parts is the slow term. Both rules are turned into limits on it,
  // used <= S - need and used <= S - ceil(8 * (s + need) / 2 ** code), which are formed
  // from each VC's own count and the alpha beside the sum. Where the free pool would be 0
  // the limits give the same answer, because need is then 0 or the rule fails either way.
  // Whenever need is above 0, s + need is the count plus r * M - R, one constant add, and
  // need is r * M above the reserve and s + need below it.
  localparam int unsigned LIMIT_W = WIDE + 5;

  logic [V-1:0][RANKS-1:0] room_d;

  always_comb begin
    for (int v = 0; v < V; v++) begin
      logic [gr_pkg::GR_ALPHA_W-1:0] code;
      code = '0;
      for (int c = 0; c < C; c++) begin
        if (v / VPC == c) begin
          code = alpha[c];
        end
      end
      for (int r = 1; r <= RANKS; r++) begin
        logic               need_zero;
        logic [LIMIT_W-1:0] excess;  // s + need
        logic [LIMIT_W-1:0] pool_limit;
        logic [LIMIT_W-1:0] scaled_use;
        logic               round_up;
        logic [LIMIT_W-1:0] threshold_limit;
        logic               pool_ok;
        logic               threshold_ok;
        need_zero = (LIMIT_W'(count_q[v]) + LIMIT_W'(r * MAX_PKT)) <= LIMIT_W'(RESERVE);
        excess = LIMIT_W'(count_q[v]) + LIMIT_W'(r * MAX_PKT) - LIMIT_W'(RESERVE);
        pool_limit = (count_q[v] >= OCW'(RESERVE)) ? LIMIT_W'(SHARED) - LIMIT_W'(r * MAX_PKT) :
            LIMIT_W'(SHARED) - excess;
        scaled_use = excess << 3;
        round_up = (scaled_use & ~({LIMIT_W{1'b1}} << code)) != '0;
        threshold_limit = LIMIT_W'(SHARED) - LIMIT_W'(round_up) - (scaled_use >> code);
        pool_ok = !pool_limit[LIMIT_W-1] && (LIMIT_W'(shared_used) <= pool_limit);
        threshold_ok = !threshold_limit[LIMIT_W-1] && (LIMIT_W'(shared_used) <= threshold_limit);
        room_d[v][r-1] = fence[v] || need_zero || (pool_ok && threshold_ok);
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
