// Output admission counters and ranked room of one output.
module gr_sched_admit #(
    parameter gr_pkg::gr_cfg_t CFG = gr_pkg::GR_CFG_FULL,
    parameter int unsigned COPIES = 1,  // copies of the engine room flops
    localparam int unsigned V = gr_pkg::gr_vcs(CFG),
    localparam int unsigned C = CFG.classes,
    localparam int unsigned NE = CFG.max_iter,
    localparam int unsigned RANKS = 2 * NE,
    localparam int unsigned VIW = gr_pkg::gr_clog2(V),
    localparam int unsigned CW = gr_pkg::gr_cells_w(CFG),
    localparam int unsigned OCW = gr_pkg::gr_obuf_count_w(CFG),
    localparam int unsigned FREE_W = OCW + 5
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

    // ENGINE RANKS
    input logic                     load,  // end of the accept cycle
    input logic [NE-1:0][RANKS-1:0] rank,  // one-hot, empty past the last rank

    // COUNT AND ROOM
    output logic [     V-1:0][OCW-1:0]        count,
    output logic [     V-1:0]                 room_first,  // rank 1, without a charge
    output logic [COPIES-1:0][ NE-1:0][V-1:0] room         // each engine at its rank
);

  localparam int unsigned CAPACITY = CFG.obuf_cells;
  localparam int unsigned RESERVE = CFG.vc_reserve;
  localparam int unsigned SHARED = CAPACITY - V * RESERVE;
  localparam int unsigned MAX_PKT = CFG.max_pkt_cells;
  localparam int unsigned WIDE = OCW + 8;
  localparam int unsigned VPC = CFG.vcs_per_class;

  // FREE RECORD
  // The record is registered at the scheduler's input, so the wire from the obuf ends at a
  // flop, and the counts see it a cycle later. Its VC is also registered decoded, so the
  // pool update starts from one bit per VC. The flush clears the register with the counts,
  // so a record of the cycle after the command is dropped and never applied after the
  // clear.
  logic           free_valid_q;
  logic [VIW-1:0] free_vc_q;
  logic [ CW-1:0] free_cells_q;
  logic [  V-1:0] free_hot_q;  // VC of a valid record, one-hot

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_valid_q <= 1'b0;
      free_vc_q    <= '0;
      free_cells_q <= '0;
      free_hot_q   <= '0;
    end else begin
      free_valid_q <= free_valid && !clear;
      free_vc_q    <= free_vc;
      free_cells_q <= free_cells;
      for (int v = 0; v < V; v++) begin
        free_hot_q[v] <= free_valid && !clear && (free_vc == VIW'(v));
      end
    end
  end

  // RESERVES
  // The merge of the folds over the inputs is registered here, so the wires from the rows
  // end at the merge and the counts and the free shared pool start from flops. The
  // reserves reach the counts a cycle later, at the end of the accept cycle, so the room
  // that loads then charges them by their cells, summed from this register. The cells of
  // an engine without a reserve are registered as zero, and the flush drops the reserves
  // as it drops a free.
  localparam int unsigned PENDING_W = CW + $clog2(NE + 1);

  logic [NE-1:0]          reserve_valid_q;
  logic [NE-1:0][VIW-1:0] reserve_vc_q;
  logic [NE-1:0][ CW-1:0] reserve_cells_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserve_valid_q <= '0;
      reserve_vc_q    <= '0;
      reserve_cells_q <= '0;
    end else begin
      reserve_valid_q <= clear ? '0 : reserve_valid;
      reserve_vc_q    <= reserve_vc;
      for (int e = 0; e < NE; e++) begin
        reserve_cells_q[e] <= (reserve_valid[e] && !clear) ? reserve_cells[e] : '0;
      end
    end
  end

  // COUNTERS
  // Occupied in the obuf plus reserved for admitted packets not yet arrived. A fenced VC
  // keeps counting, because the obuf returns every cell it frees there. A flush clears every
  // count and wins over a same-cycle change.
  logic [V-1:0][OCW-1:0] count_q;
  logic [V-1:0][OCW-1:0] count_d;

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
      if (free_hot_q[v]) begin
        base = base - OCW'(free_cells_q);
      end
      base_up = base + (OCW'(1) << SUM_W);
      for (int e = 0; e < NE; e++) begin
        term[e] = '0;
        if (reserve_vc_q[e] == VIW'(v)) begin
          term[e] = SUM_W'(reserve_cells_q[e]);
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

  // FREE SHARED POOL
  // Kept as a register, so no cycle sums the shared parts. A free leaves the shared part
  // of its VC first and then its reserve. Each reserve fills what is left of its VC's
  // reserve after the free and after the reserves of lower engines on the same VC, and
  // only the rest is taken from the pool. The reserve left and the cells of one packet
  // fit in a few bits, so the reserves pass only a narrow select, add and compare, and a
  // sum over the engines. A fenced VC can take more than the pool, so the register is
  // signed.
  localparam int unsigned SMALL_W = ((CW > $clog2(RESERVE + 1)) ? CW : $clog2(RESERVE + 1)) + 1;
  localparam int unsigned TERM_W = SMALL_W + $clog2(NE + 1) + 1;

  logic signed [FREE_W-1:0] free_pool_q;
  logic signed [FREE_W-1:0] free_pool_d;

  function automatic logic [OCW-1:0] shared_of(logic [OCW-1:0] cells);
    return (cells >= OCW'(RESERVE)) ? cells - OCW'(RESERVE) : '0;
  endfunction

  function automatic logic [SMALL_W-1:0] gap_of(logic [OCW-1:0] cells);
    return (cells >= OCW'(RESERVE)) ? '0 : SMALL_W'(OCW'(RESERVE) - cells);
  endfunction

  function automatic logic [SMALL_W-1:0] shared_small_of(logic [OCW-1:0] cells);
    return (shared_of(cells) >= OCW'({SMALL_W{1'b1}})) ? '1 : SMALL_W'(shared_of(cells));
  endfunction

  // The reserve left and the saturated shared part of every VC are registered beside its
  // count, from the next count, so the pool update starts at flops.
  logic [V-1:0][SMALL_W-1:0] gap;  // reserve left
  logic [V-1:0][SMALL_W-1:0] shared_small;  // shared part, saturated

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int v = 0; v < V; v++) begin
        gap[v]          <= SMALL_W'(RESERVE);
        shared_small[v] <= '0;
      end
    end else begin
      for (int v = 0; v < V; v++) begin
        gap[v]          <= gap_of(count_d[v]);
        shared_small[v] <= shared_small_of(count_d[v]);
      end
    end
  end

  // Every VC forms its reserve left and returned shared cells as if the free were its own,
  // and the decoded free only selects, so the free passes no wide select before the sums.
  logic [SMALL_W-1:0] freed;  // shared cells the free returns
  logic [V-1:0][SMALL_W-1:0] gap_after_free;  // reserve left of every VC after the free

  always_comb begin
    logic [SMALL_W-1:0] free_here;
    free_here = SMALL_W'(free_cells_q);
    freed     = '0;
    for (int v = 0; v < V; v++) begin
      logic [SMALL_W-1:0] freed_here;
      freed_here = (free_here <= shared_small[v]) ? free_here : shared_small[v];
      gap_after_free[v] = gap[v];
      if (free_hot_q[v]) begin
        freed             = freed | freed_here;
        gap_after_free[v] = gap[v] + free_here - freed_here;
      end
    end
  end

  logic [NE-1:0][TERM_W-1:0] spill;  // reserve cells taken from the pool

  always_comb begin
    for (int e = 0; e < NE; e++) begin
      logic [SMALL_W-1:0] gap_here;
      logic [ TERM_W-1:0] prior;
      logic [ TERM_W-1:0] cells;
      gap_here = '0;
      for (int v = 0; v < V; v++) begin
        if (reserve_vc_q[e] == VIW'(v)) begin
          gap_here = gap_here | gap_after_free[v];
        end
      end
      prior = '0;
      for (int f = 0; f < e; f++) begin
        if (reserve_vc_q[f] == reserve_vc_q[e]) begin
          prior = prior + TERM_W'(reserve_cells_q[f]);
        end
      end
      cells = TERM_W'(reserve_cells_q[e]);
      if (prior >= TERM_W'(gap_here)) begin
        spill[e] = cells;
      end else if (cells + prior > TERM_W'(gap_here)) begin
        spill[e] = cells + prior - TERM_W'(gap_here);
      end else begin
        spill[e] = '0;
      end
    end
  end

  // The spills of a cycle come to at most NE largest packets. They are taken from the low
  // bits of the pool after the free, and the borrow selects between the high bits as they
  // are and less one, both formed early.
  localparam int unsigned LOW_W = $clog2(NE * MAX_PKT + 1);

  logic signed [FREE_W-1:0] freed_pool;
  logic [FREE_W-LOW_W-1:0] high_less;
  logic [LOW_W-1:0] spill_total;
  logic [LOW_W:0] low;

  always_comb begin
    freed_pool  = free_pool_q + FREE_W'(freed);
    high_less   = freed_pool[FREE_W-1:LOW_W] - 1'b1;
    spill_total = '0;
    for (int e = 0; e < NE; e++) begin
      spill_total = spill_total + LOW_W'(spill[e]);
    end
    low = {1'b0, freed_pool[LOW_W-1:0]} - {1'b0, spill_total};
    free_pool_d = {low[LOW_W] ? high_less : freed_pool[FREE_W-1:LOW_W], low[LOW_W-1:0]};
    if (clear) begin
      free_pool_d = FREE_W'(SHARED);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_pool_q <= FREE_W'(SHARED);
    end else begin
      free_pool_q <= free_pool_d;
    end
  end

  // ROOM
  // Rank r needs room for r largest packets. Whatever the VC reserve cannot hold comes from
  // the shared pool, which must cover it, and the VC's shared use with it must stay within
  // the class's dynamic threshold, 8 * (s + need) <= F << code, so that
  // alpha = 2 ** (code - 3) needs no multiply. Whenever need is above 0, s + need is the
  // count plus r * M - R, and need is r * M above the reserve. A fenced VC has room at
  // every rank.
  //
  // The cells of the registered reserves are not in the counts yet. They are taken as held
  // by every VC and as gone from the pool, which never admits more than the exact update
  // would. Their sum is formed here from the merge register, beside the count and pool
  // flops, and only enters terms shared by all VCs. The need limit and the zero test are
  // moved to the shared side of their compares, so each VC passes one constant add and one
  // compare per rank.
  localparam int unsigned LIMIT_W = FREE_W + 8;

  logic        [PENDING_W-1:0] pending;  // cells of the registered reserves
  logic signed [  LIMIT_W-1:0] pool_seen;  // F less the pending cells
  logic signed [  LIMIT_W-1:0] pool_twice;  // F less twice the pending cells
  logic signed [  LIMIT_W-1:0] pending_less;  // less the pending cells
  logic signed [  LIMIT_W-1:0] scaled_pool[C];  // pool_seen << code per class
  logic signed [  LIMIT_W-1:0] rank_offset[RANKS];  // r * M - R plus the pending cells
  logic        [    RANKS-1:0] rank_covered;  // r * M within pool_seen
  logic        [V-1:0][RANKS-1:0] room_d;

  always_comb begin
    pending = '0;
    for (int e = 0; e < NE; e++) begin
      pending = pending + PENDING_W'(reserve_cells_q[e]);
    end
    pool_seen    = LIMIT_W'(free_pool_q) - LIMIT_W'(pending);
    pool_twice   = LIMIT_W'(free_pool_q) - (LIMIT_W'(pending) <<< 1);
    pending_less = -LIMIT_W'(pending);
    for (int c = 0; c < C; c++) begin
      scaled_pool[c] = pool_seen <<< alpha[c];
    end
    for (int r = 1; r <= RANKS; r++) begin
      rank_offset[r-1]  = LIMIT_W'(r * MAX_PKT) - LIMIT_W'(RESERVE) + LIMIT_W'(pending);
      rank_covered[r-1] = LIMIT_W'(r * MAX_PKT) <= pool_seen;
    end
  end

  // With base = u + r * M - R and excess = base + pending, the tests below are those of
  // need = min(excess, r * M) against 0, pool_seen and the threshold.
  always_comb begin
    for (int v = 0; v < V; v++) begin
      logic signed [LIMIT_W-1:0] pool;
      pool = scaled_pool[0];
      for (int c = 1; c < C; c++) begin
        if (v / VPC == c) begin
          pool = scaled_pool[c];
        end
      end
      for (int r = 1; r <= RANKS; r++) begin
        logic signed [LIMIT_W-1:0] base;
        logic signed [LIMIT_W-1:0] excess;  // s + need
        logic                      need_zero;
        logic                      pool_ok;
        logic                      threshold_ok;
        base         = LIMIT_W'(count_q[v]) + (LIMIT_W'(r * MAX_PKT) - LIMIT_W'(RESERVE));
        excess       = LIMIT_W'(count_q[v]) + rank_offset[r-1];
        need_zero    = base <= pending_less;
        pool_ok      = (base <= pool_twice) || rank_covered[r-1];
        threshold_ok = (excess <<< 3) <= pool;
        room_d[v][r-1] = fence[v] || need_zero || (pool_ok && threshold_ok);
      end
    end
  end

  // Rank 1 for the request formation is loaded in every cycle. The room of each engine is
  // loaded at its rank at the end of the accept cycle for the grant cycle that follows. Its
  // copies each drive a share of the inputs.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      room_first <= '0;
    end else begin
      for (int v = 0; v < V; v++) begin
        room_first[v] <= room_d[v][0];
      end
    end
  end

  logic [NE-1:0][V-1:0] room_engine_d;

  always_comb begin
    for (int e = 0; e < NE; e++) begin
      for (int v = 0; v < V; v++) begin
        room_engine_d[e][v] = |(rank[e] & room_d[v]);
      end
    end
  end

  for (genvar copy = 0; copy < COPIES; copy++) begin : g_room_copy
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        room[copy] <= '0;
      end else if (load) begin
        room[copy] <= room_engine_d;
      end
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

  logic signed [FREE_W-1:0] shared_total;

  always_comb begin
    shared_total = '0;
    for (int v = 0; v < V; v++) begin
      shared_total = shared_total + FREE_W'(shared_of(count_q[v]));
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) free_pool_q == FREE_W'(SHARED) - shared_total)
  else $error("free shared pool differs from the pool less the shared parts");

  assert property (@(posedge clk) disable iff (!rst_n) (fence == '0) |-> free_pool_q >= 0)
  else $error("shared parts above the shared pool");

  // A first cell's packet leaves its output VC without rank-1 room.
  for (genvar v = 0; v < V; v++) begin : g_cover_fill
    logic reserved;

    always_comb begin
      reserved = 1'b0;
      for (int e = 0; e < NE; e++) begin
        reserved = reserved || (reserve_valid_q[e] && (reserve_vc_q[e] == VIW'(v)));
      end
    end

    cov_vc_fills :
    cover property (@(posedge clk) disable iff (!rst_n)
        (reserved && room_first[v] && !fence[v]) ##2 !room_first[v]);
  end

  logic [V-1:0] parts_agree;

  always_comb begin
    for (int v = 0; v < V; v++) begin
      parts_agree[v] = (gap[v] == gap_of(count_q[v])) &&
          (shared_small[v] == shared_small_of(count_q[v]));
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) parts_agree == '1)
  else $error("registered reserve left or shared part differs from the count");

  assert property (@(posedge clk) disable iff (!rst_n)
      free_hot_q == (free_valid_q ? V'(1) << free_vc_q : '0))
  else $error("decoded free record differs from the record");

  for (genvar v = 0; v < V; v++) begin : g_assert_free
    assert property (@(posedge clk) disable iff (!rst_n)
        (free_valid_q && (free_vc_q == VIW'(v)) && !clear) |->
        (WIDE'(free_cells_q) <= WIDE'(count_q[v])))
    else $error("obuf freed more cells than were admitted");
  end

endmodule
