// Proof harness of the output buffer capacity at the FORMAL build, with the rest of the buffer as models.
`include "gr_typedef.svh"

module gr_obuf_capacity_formal (
    input  logic          clk,
    input  logic [1023:0] free,       // a free value in every cycle
    output logic          started,
    output logic          rules_met,
    output logic [   5:0] rules,
    output logic [   9:0] holds
);

  localparam gr_pkg::gr_cfg_t CFG = gr_pkg::GR_CFG_FORMAL;
  localparam int unsigned VCS = gr_pkg::gr_vcs(CFG);
  localparam int unsigned FRONT = 2;
  localparam int unsigned CELLS = CFG.obuf_cells;
  localparam int unsigned ADDR_W = gr_pkg::gr_obuf_addr_w(CFG);
  localparam int unsigned COUNT_W = gr_pkg::gr_obuf_count_w(CFG);
  localparam int unsigned CELLS_W = gr_pkg::gr_cells_w(CFG);
  localparam int unsigned VC_W = gr_pkg::GR_VC_W;
  localparam int unsigned LEN_W = gr_pkg::GR_LEN_W;
  localparam int unsigned ECN_W = gr_pkg::GR_ECN_W;
  localparam int unsigned WIDE = COUNT_W + 3;
  localparam int unsigned RESERVE = CFG.vc_reserve;
  localparam int unsigned POOL = CELLS - VCS * RESERVE;

  `GR_TYPEDEF_ALL(CFG)

  typedef struct packed {
    logic [CELLS_W-1:0] cells;
    logic [LEN_W-1:0]   bytes;
    logic [VC_W-1:0]    vc;
    logic               mark;
  } info_t;

  typedef struct packed {
    logic [ADDR_W-1:0] pid;
    info_t             info;
  } desc_t;

  // RESET
  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q;

  // FREE INPUTS
  logic                                        reinit;
  logic                                        arrive;
  logic                                        arrival_fenced;
  logic                                        context_error;
  logic                                        first_arrival;
  logic  [           CELLS_W-1:0]              arrival_pkt_cells;
  logic  [              VC_W-1:0]              arrival_vc;
  logic                                        arrival_ect;
  logic  [       CFG.classes-1:0][  ECN_W-1:0] ecn_threshold;
  logic                                        splice_valid;
  logic  [              VC_W-1:0]              splice_vc;
  logic  [           CELLS_W-1:0]              splice_cells;
  logic  [           CELLS_W-1:0]              splice_total;
  logic                                        splice_fenced;
  logic                                        splice_enqueue;
  logic                                        to_drop_queue;
  logic  [               VCS-1:0]              splice_queued;
  logic                                        splice_dropped;
  logic                                        splice_flush;
  logic                                        splice_poison;
  logic                                        splice_mark;
  logic  [             LEN_W-1:0]              splice_bytes;
  logic                                        read_cell;
  logic  [               VCS-1:0]              rd_select;
  logic                                        walk_active;
  logic                                        walk_step;
  logic                                        walk_error;
  logic  [              VC_W-1:0]              walk_vc;
  logic  [           CELLS_W-1:0]              walk_left;
  logic  [              VC_W-1:0]              release_vc;
  logic  [               VCS-1:0]              fence;
  logic  [               VCS-1:0]              fence_new;
  logic  [               VCS-1:0][COUNT_W-1:0] packets;
  logic  [               VCS-1:0]              pop;
  desc_t [             FRONT-1:0]              drop_front;
  logic  [             FRONT-1:0]              drop_front_valid;
  logic                                        drop_refill_error;
  logic  [            ADDR_W-1:0]              release_addr;
  logic                                        scrub_en;
  logic  [gr_pkg::GR_SCRUB_W-1:0]              scrub_interval;
  logic                                        admit_valid;
  logic  [              VC_W-1:0]              admit_vc;
  logic  [           CELLS_W-1:0]              admit_cells;

  localparam int unsigned FREE_W = 4 + CELLS_W + VC_W + 1 + CFG.classes * ECN_W + 1 + VC_W +
      2 * CELLS_W + 2 + 1 + VCS + 4 + LEN_W + 1 + VCS + 3 + VC_W + CELLS_W + VC_W + 2 * VCS +
      VCS * COUNT_W + VCS + FRONT * $bits(
      desc_t
  ) + FRONT + 1 + ADDR_W + 1 + gr_pkg::GR_SCRUB_W;

  assign {reinit, arrive, arrival_fenced, context_error, arrival_pkt_cells, arrival_vc,
          arrival_ect, ecn_threshold, splice_valid, splice_vc, splice_cells, splice_total,
          splice_fenced, splice_enqueue, to_drop_queue, splice_queued, splice_dropped,
          splice_flush, splice_poison, splice_mark, splice_bytes, read_cell, rd_select,
          walk_active, walk_step, walk_error, walk_vc, walk_left, release_vc, fence, fence_new,
          packets, pop, drop_front, drop_front_valid, drop_refill_error, release_addr, scrub_en,
          scrub_interval} = free[FREE_W-1:0];

  assign first_arrival = arrive && free[FREE_W];
  assign {admit_valid, admit_vc, admit_cells} = free[FREE_W+1+:1+VC_W+CELLS_W];

  // GLUE OF THE BUFFER
  // An arrival takes a cell unless its VC is fenced, and stores it unless its context
  // word is lost. A read or walked cell goes back to the free list in the next cycle.
  logic [VCS-1:0] arrival_select;
  logic           take;
  logic           store;
  logic           release_report;
  logic           release_valid_q;

  always_comb begin
    for (int v = 0; v < VCS; v++) begin
      arrival_select[v] = arrive && (arrival_vc == VC_W'(v));
    end
  end

  assign take           = arrive && !arrival_fenced;
  assign store          = take && !context_error;
  assign release_report = read_cell || walk_step;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_valid_q <= 1'b0;
    end else begin
      release_valid_q <= release_report && !reinit;
    end
  end

  // DESIGN
  logic                          alloc_valid;
  logic [            ADDR_W-1:0] alloc_addr;
  logic [           COUNT_W-1:0] free_count;
  logic [gr_pkg::GR_DEPTH_W-1:0] depth;
  logic                          free_lost;
  logic [                   1:0] rd_err;
  logic [                   1:0] scrub_err;
  logic                          init_done;

  gr_obuf_free #(
      .CFG(CFG)
  ) u_free (
      .clk           (clk),
      .rst_n         (rst_n),
      .alloc_valid   (alloc_valid),
      .alloc_addr    (alloc_addr),
      .take          (take),
      .release_valid (release_valid_q),
      .release_addr  (release_addr),
      .clear         (reinit),
      .free_count    (free_count),
      .depth         (depth),
      .lost          (free_lost),
      .scrub_en      (scrub_en),
      .scrub_interval(scrub_interval),
      .rd_err        (rd_err),
      .scrub_err     (scrub_err),
      .init_done     (init_done)
  );

  logic     [    VCS-1:0][COUNT_W-1:0] held_count;
  logic     [COUNT_W-1:0]              out_of_use;
  logic     [COUNT_W+4:0]              stored_total;
  logic                                reports_idle;
  logic                                ecn_mark;
  ob_free_t                            ob_free;
  drop_t                               drop;
  st_pkt_t                             mark;

  gr_obuf_account #(
      .CFG      (CFG),
      .ob_free_t(ob_free_t),
      .drop_t   (drop_t),
      .st_pkt_t (st_pkt_t),
      .desc_t   (desc_t)
  ) u_account (
      .clk              (clk),
      .rst_n            (rst_n),
      .reinit           (reinit),
      .store            (store),
      .arrival_select   (arrival_select),
      .first_arrival    (first_arrival),
      .arrival_pkt_cells(arrival_pkt_cells),
      .arrival_vc       (arrival_vc),
      .arrival_ect      (arrival_ect),
      .ecn_threshold    (ecn_threshold),
      .ecn_mark         (ecn_mark),
      .splice_valid     (splice_valid),
      .splice_vc        (splice_vc),
      .splice_cells     (splice_cells),
      .splice_total     (splice_total),
      .splice_fenced    (splice_fenced),
      .splice_enqueue   (splice_enqueue),
      .to_drop_queue    (to_drop_queue),
      .splice_queued    (splice_queued),
      .splice_dropped   (splice_dropped),
      .splice_flush     (splice_flush),
      .splice_poison    (splice_poison),
      .splice_mark      (splice_mark),
      .splice_bytes     (splice_bytes),
      .read_cell        (read_cell),
      .rd_select        (rd_select),
      .walk_active      (walk_active),
      .walk_step        (walk_step),
      .walk_error       (walk_error),
      .walk_vc          (walk_vc),
      .walk_left        (walk_left),
      .release_report   (release_report),
      .release_vc       (release_vc),
      .fence            (fence),
      .fence_new        (fence_new),
      .packets          (packets),
      .pop              (pop),
      .drop_front       (drop_front),
      .drop_front_valid (drop_front_valid),
      .drop_refill_error(drop_refill_error),
      .free_lost        (free_lost),
      .take             (take),
      .held_count       (held_count),
      .out_of_use       (out_of_use),
      .stored_total     (stored_total),
      .reports_idle     (reports_idle),
      .ob_free          (ob_free),
      .drop             (drop),
      .mark             (mark)
  );

  // CHECKER
  logic [ VCS-1:0][WIDE-1:0] reassembly;
  logic [ VCS-1:0][WIDE-1:0] queued;
  logic [ VCS-1:0][WIDE-1:0] dropping;
  logic [ VCS-1:0][WIDE-1:0] reserved;
  logic [WIDE-1:0]           free_cells;
  logic [WIDE-1:0]           open;
  logic [WIDE-1:0]           fenced;
  logic                      check_rules;
  logic                      check_admit_rules;
  logic [     6:0]           check_holds;

  gr_obuf_capacity_check #(
      .CFG   (CFG),
      .desc_t(desc_t)
  ) u_check (
      .clk              (clk),
      .rst_n            (rst_n),
      .reinit           (reinit),
      .admit_valid      (admit_valid),
      .admit_vc         (admit_vc),
      .admit_cells      (admit_cells),
      .take             (take),
      .store            (store),
      .arrival_select   (arrival_select),
      .splice_valid     (splice_valid),
      .splice_vc        (splice_vc),
      .splice_cells     (splice_cells),
      .splice_fenced    (splice_fenced),
      .to_drop_queue    (to_drop_queue),
      .read_cell        (read_cell),
      .rd_select        (rd_select),
      .walk_active      (walk_active),
      .walk_step        (walk_step),
      .walk_error       (walk_error),
      .walk_vc          (walk_vc),
      .walk_left        (walk_left),
      .fence_new        (fence_new),
      .drop_front       (drop_front),
      .drop_front_valid (drop_front_valid),
      .drop_refill_error(drop_refill_error),
      .free_lost        (free_lost),
      .release_valid    (release_valid_q),
      .free_count       (free_count),
      .out_of_use       (out_of_use),
      .reassembly       (reassembly),
      .queued           (queued),
      .dropping         (dropping),
      .reserved         (reserved),
      .free             (free_cells),
      .open             (open),
      .fenced           (fenced),
      .rules_met        (check_rules),
      .admit_rules_met  (check_admit_rules),
      .holds            (check_holds)
  );

  // SCHEDULER MODEL
  // Its admission count of a VC takes a packet's cells at the admission and gives back
  // the cells of each ob_free record. The scheduler sees both late, but it charges the
  // packets in flight, so its own rule never admits where this one refuses.
  logic [VCS-1:0][WIDE-1:0] admission_q;
  logic [VCS-1:0][WIDE-1:0] waiting_q;  // cells of admitted packets with no first cell yet
  logic [VCS-1:0][WIDE-1:0] admission_after;
  logic [VCS-1:0][WIDE-1:0] waiting_after;
  logic [VCS-1:0][WIDE-1:0] reserved_after;

  always_comb begin
    for (int v = 0; v < VCS; v++) begin
      logic [WIDE-1:0] admitted;
      logic [WIDE-1:0] returned;
      admitted = (admit_valid && (admit_vc == VC_W'(v))) ? WIDE'(admit_cells) : '0;
      returned = (ob_free.valid && (ob_free.vc == VC_W'(v))) ? WIDE'(ob_free.count) : '0;
      admission_after[v] = admission_q[v] + admitted - returned;
      waiting_after[v] = waiting_q[v] + admitted -
          ((first_arrival && arrival_select[v]) ? WIDE'(arrival_pkt_cells) : '0);
      reserved_after[v] = reserved[v] + admitted - WIDE'(arrival_select[v]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      admission_q <= '0;
      waiting_q   <= '0;
    end else if (reinit) begin
      admission_q <= '0;
      waiting_q   <= '0;
    end else begin
      admission_q <= admission_after;
      waiting_q   <= waiting_after;
    end
  end

  // The room rule at its limit: after the admission, the use of every VC beyond its
  // reserve fits the shared pool. A first cell carries 1 to 4 cells of a waiting packet,
  // and a later cell belongs to a packet whose first cell has arrived.
  logic            room_ok;
  logic [WIDE-1:0] shared_use;

  always_comb begin
    shared_use = '0;
    room_ok = !first_arrival || ((arrival_pkt_cells != '0) &&
        (32'(arrival_pkt_cells) <= CFG.max_pkt_cells));
    for (int v = 0; v < VCS; v++) begin
      if (admission_after[v] > WIDE'(RESERVE)) begin
        shared_use = shared_use + admission_after[v] - WIDE'(RESERVE);
      end
      room_ok = room_ok && !waiting_after[v][WIDE-1] && (waiting_after[v] <= reserved_after[v]);
    end
    room_ok = room_ok && (!admit_valid || (shared_use <= WIDE'(POOL)));
  end

  // RULES
  // The scheduler admits a cell only into a free cell that the list has ready, and no
  // cell comes back to a full list. Rule 4 repeats the VC ranges of the checker's rules
  // for the tasks that need no more of them, and rule 5 holds the checker's admission
  // rules apart from its cell rules to keep them out of the BDD of the sums.
  assign rules = {
    reinit || check_admit_rules,
    (!admit_valid || (32'(admit_vc) < VCS)) && (!arrive || (32'(arrival_vc) < VCS)),
    reinit || room_ok,
    !release_valid_q || (free_count < COUNT_W'(CELLS)),
    !take || alloc_valid,
    reinit || check_rules
  };
  assign rules_met = &rules;

  // HELPERS
  // The unit's counts per VC against the checker's, and the free list's count against
  // its bump pointer, FIFO and registers.
  logic counts_agree;
  logic list_agrees;

  always_comb begin
    counts_agree = 1'b1;
    for (int v = 0; v < VCS; v++) begin
      counts_agree = counts_agree &&
          (u_account.reassembly_q[v] == COUNT_W'(reassembly[v])) &&
          (u_account.queued_q[v] == COUNT_W'(queued[v])) &&
          (u_account.dropping_vc_q[v] == COUNT_W'(dropping[v]));
    end
  end

  // A FIFO read is issued only with a register free for it, so no fetch finds both full.
  assign list_agrees = ((COUNT_W + 1)'(u_free.free_count_q) == (COUNT_W + 1)'(CELLS) -
      (COUNT_W + 1)'(u_free.bump_q) + (COUNT_W + 1)'(u_free.fifo_count_q) +
      (COUNT_W + 1)'(u_free.alloc_valid_q) + (COUNT_W + 1)'(u_free.spare_valid_q) +
      (COUNT_W + 1)'(u_free.fetch_q)) && (!u_free.spare_valid_q || u_free.alloc_valid_q) &&
      (!u_free.fetch_q || !u_free.spare_valid_q) &&
      (u_free.bump_q <= COUNT_W'(CELLS)) && (u_free.fifo_count_q <= COUNT_W'(CELLS));

  // The admission count against the held count and the packets still to start.
  logic admission_agrees;

  always_comb begin
    admission_agrees = 1'b1;
    for (int v = 0; v < VCS; v++) begin
      admission_agrees = admission_agrees &&
          (COUNT_W'(admission_q[v]) == held_count[v] + COUNT_W'(waiting_q[v]));
    end
  end

  assign started = started_q;
  assign holds = {
    check_holds[6],
    admission_agrees,
    check_holds[5],
    check_holds[4],
    list_agrees,
    counts_agree,
    check_holds[3:0]
  };

endmodule
