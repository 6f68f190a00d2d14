// Output buffer of one port: reassembly, VC packet queues and egress reads.
module gr_obuf #(
    parameter gr_pkg::gr_cfg_t CFG = gr_pkg::GR_CFG_FULL,
    parameter type cell_beat_t = logic,
    parameter type ob_free_t = logic,
    parameter type ob_head_t = logic,
    parameter type ob_rd_t = logic,
    parameter type csr_cfg_t = logic,
    parameter type drop_t = logic,
    parameter type st_pkt_t = logic,
    parameter type ecc_evt_t = logic,
    parameter type fl_cmd_t = logic,
    localparam int unsigned PORT_W = gr_pkg::gr_port_w(CFG),
    localparam int unsigned VCS = gr_pkg::gr_vcs(CFG)
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic       [            PORT_W-1:0] port_index,
    input  cell_beat_t                          xb_in,
    output ob_free_t                            ob_free,
    output logic       [gr_pkg::GR_DEPTH_W-1:0] depth,
    output ob_head_t   [               VCS-1:0] head,
    input  ob_rd_t                              rd,
    output cell_beat_t                          rd_beat,
    output logic                                init_done,
    // Only the ECN thresholds and the scrub settings are read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  csr_cfg_t                            cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  fl_cmd_t                             fl_cmd,
    output logic                                fl_busy,
    output logic       [               VCS-1:0] fence,
    output drop_t                               drop,
    output st_pkt_t                             mark,
    output ecc_evt_t                            ecc
);

  localparam int unsigned P = CFG.ports;
  localparam int unsigned CELLS = CFG.obuf_cells;
  localparam int unsigned BEAT_W = CFG.beat_bits;
  localparam int unsigned ADDR_W = gr_pkg::gr_obuf_addr_w(CFG);
  localparam int unsigned COUNT_W = gr_pkg::gr_obuf_count_w(CFG);
  localparam int unsigned CELLS_W = gr_pkg::gr_cells_w(CFG);
  localparam int unsigned VC_W = gr_pkg::GR_VC_W;
  localparam int unsigned CONTEXTS = P * VCS;
  localparam int unsigned CONTEXT_W = gr_pkg::gr_clog2(CONTEXTS);
  localparam int unsigned QUEUES = VCS + 1;
  localparam int unsigned DROP_QUEUE = VCS;  // poisoned and flushed packets wait here to be freed
  localparam int unsigned QUEUE_W = gr_pkg::gr_clog2(QUEUES);
  localparam int unsigned FRONT = 2;
  localparam int unsigned SB_W = $bits(cell_beat_t) - BEAT_W - 2;  // less valid, beat and data
  localparam int unsigned CELL_W = 2 * BEAT_W + SB_W;
  localparam int unsigned SUM_W = COUNT_W + 5;
  localparam int unsigned ECT_BIT = 8 * gr_pkg::GR_HB_FLAGS + 5;

  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [CELLS_W-1:0] cells_t;
  typedef logic [VC_W-1:0] vc_t;
  typedef logic [PORT_W-1:0] port_t;
  typedef logic [CONTEXT_W-1:0] context_t;
  typedef logic [QUEUE_W-1:0] queue_t;
  typedef logic [BEAT_W-1:0] data_t;
  typedef logic [SB_W-1:0] sb_bits_t;
  typedef logic [SUM_W-1:0] sum_t;

  typedef struct packed {
    cells_t                      cells;
    logic [gr_pkg::GR_LEN_W-1:0] bytes;
    vc_t                         vc;
    logic                        mark;   // ECN decision, carried to the first cell's beats
  } info_t;

  typedef struct packed {
    addr_t pid;   // first cell of the packet
    info_t info;
  } desc_t;

  typedef struct packed {
    sb_bits_t sb;
    data_t    beat1;
    data_t    beat0;
  } cell_word_t;

  if (CFG.cell_beats != 2) begin : g_beats_check
    $fatal(1, "gr_obuf: cells must be two beats");
  end

  // INITIALIZATION AND REINITIALIZATION
  // The RAM wrappers clear their words after reset. A flush of the own port
  // restarts every structure and walks the contexts back to zero, one a cycle.
  // The command is registered first, so the port compare starts no long path.
  logic  reinit_q;
  logic  flush_start_q;
  port_t flush_cmd_port_q;
  logic  rams_ready;
  logic  init_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reinit_q         <= 1'b0;
      flush_start_q    <= 1'b0;
      flush_cmd_port_q <= '0;
    end else begin
      reinit_q         <= fl_cmd.valid && (fl_cmd.port == port_index);
      flush_start_q    <= fl_cmd.valid && (fl_cmd.port != port_index);
      flush_cmd_port_q <= fl_cmd.port;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done_q <= 1'b0;
    end else begin
      init_done_q <= init_done_q || rams_ready;
    end
  end

  assign init_done = init_done_q;

  // FENCES
  // Set by an uncorrectable pointer word of a VC queue and held until the port
  // is reinitialized. Sources are gathered further down.
  logic [VCS-1:0] fence_q;
  logic [VCS-1:0] fence_hit;
  logic [VCS-1:0] fence_new;

  logic [VCS-1:0] fence_next;

  assign fence_new  = fence_hit & ~fence_q;
  assign fence_next = reinit_q ? '0 : (fence_q | fence_new);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fence_q <= '0;
    end else if (reinit_q) begin
      fence_q <= '0;
    end else begin
      fence_q <= fence_q | fence_new;
    end
  end

  assign fence = fence_q;

  // CELL ARRIVAL
  // Beat 0 reads the context, beat 1 allocates a cell, updates the context and
  // links the cell behind the previous tail.
  logic     arrive0;
  logic     arrive1;
  logic     cell_open_q;
  data_t    beat0_data_q;
  sb_bits_t beat0_sb_q;
  context_t context_index;
  context_t context_index_q;

  assign arrive0       = xb_in.valid && !xb_in.beat;
  assign arrive1       = xb_in.valid && xb_in.beat;
  assign context_index = context_t'(xb_in.sb.src) * context_t'(VCS) + context_t'(xb_in.sb.vc);

  always_ff @(posedge clk) begin
    if (arrive0) begin
      beat0_data_q    <= xb_in.data;
      beat0_sb_q      <= xb_in.sb;
      context_index_q <= context_index;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cell_open_q <= 1'b0;
    end else if (arrive0) begin
      cell_open_q <= 1'b1;
    end else if (arrive1) begin
      cell_open_q <= 1'b0;
    end
  end

  // Sideband of beat 0 with the poison of both beats.
  var type (xb_in.sb) arrival_sb;

  always_comb begin
    arrival_sb        = beat0_sb_q;
    arrival_sb.poison = arrival_sb.poison | xb_in.sb.poison;
  end

  // Cells of a fenced VC take no cell. A cell whose open context word is lost
  // takes one without waiting for the decode, and that cell leaves use.
  logic [VCS-1:0] arrival_select;
  logic           arrival_fenced;
  logic           arrival_context_error;
  logic           take;
  logic           store;
  logic [    1:0] context_err;

  always_comb begin
    for (int v = 0; v < VCS; v++) begin
      arrival_select[v] = arrive1 && (arrival_sb.vc == vc_t'(v));
    end
  end

  assign arrival_fenced        = |(arrival_select & fence_q);
  assign arrival_context_error = arrive1 && !arrival_sb.first && context_err[1];
  assign take                  = arrive1 && !arrival_fenced;
  assign store                 = take && !arrival_context_error;

  // FREE LIST
  logic         alloc_valid;
  addr_t        alloc_addr;
  count_t       free_count;
  logic         free_lost;
  logic         release_valid_q;
  addr_t        release_addr_q;
  logic   [1:0] free_err;
  logic   [1:0] free_scrub_err;
  logic         free_init_done;

  gr_obuf_free #(
      .CFG(CFG)
  ) u_free (
      .clk           (clk),
      .rst_n         (rst_n),
      .alloc_valid   (alloc_valid),
      .alloc_addr    (alloc_addr),
      .take          (take),
      .release_valid (release_valid_q),
      .release_addr  (release_addr_q),
      .clear         (reinit_q),
      .free_count    (free_count),
      .depth         (depth),
      .lost          (free_lost),
      .scrub_en      (cfg.scrub_enable),
      .scrub_interval(cfg.scrub_interval),
      .rd_err        (free_err),
      .scrub_err     (free_scrub_err),
      .init_done     (free_init_done)
  );

  // REASSEMBLY CONTEXTS
  addr_t            context_tail;
  logic             packet_ect;
  logic   [    1:0] packet_cells_err;
  logic             context_init_done;
  logic             clear_walk;
  logic             context_write_pending;
  logic             flush_active;
  logic             flush_check;
  port_t            flush_port;
  vc_t              flush_vc;
  logic             flush_context_error;
  logic             splice_valid;
  queue_t           splice_queue;
  desc_t            splice_desc;
  logic             splice_poison;
  logic             splice_flush;
  cells_t           splice_total;
  logic             splice_fenced;
  logic             to_drop_queue;
  logic   [VCS-1:0] splice_queued;
  logic             splice_dropped;
  logic             ecn_mark;

  gr_obuf_context #(
      .CFG   (CFG),
      .desc_t(desc_t)
  ) u_context (
      .clk              (clk),
      .rst_n            (rst_n),
      .reinit           (reinit_q),
      .flush_start      (flush_start_q),
      .flush_cmd_port   (flush_cmd_port_q),
      .arrive0          (arrive0),
      .arrive0_index    (context_index),
      .arrive1          (arrive1),
      .arrival_index    (context_index_q),
      .arrival_first    (arrival_sb.first),
      .arrival_last     (arrival_sb.last),
      .arrival_poison   (arrival_sb.poison),
      .arrival_ect      (beat0_data_q[ECT_BIT]),
      .arrival_pkt_cells(arrival_sb.pkt_cells),
      .arrival_pkt_bytes(arrival_sb.pkt_bytes),
      .arrival_vc       (arrival_sb.vc),
      .arrival_select   (arrival_select),
      .alloc_addr       (alloc_addr),
      .store            (store),
      .context_tail     (context_tail),
      .packet_ect       (packet_ect),
      .context_err      (context_err),
      .packet_cells_err (packet_cells_err),
      .init_done        (context_init_done),
      .clear_walk       (clear_walk),
      .write_pending    (context_write_pending),
      .flush_active     (flush_active),
      .flush_check      (flush_check),
      .flush_port       (flush_port),
      .flush_vc         (flush_vc),
      .flush_error      (flush_context_error),
      .ecn_mark         (ecn_mark),
      .fence_next       (fence_next),
      .splice_valid     (splice_valid),
      .splice_queue     (splice_queue),
      .splice_desc      (splice_desc),
      .splice_poison    (splice_poison),
      .splice_flush     (splice_flush),
      .splice_total     (splice_total),
      .splice_fenced    (splice_fenced),
      .to_drop_queue    (to_drop_queue),
      .splice_queued    (splice_queued),
      .splice_dropped   (splice_dropped)
  );

  // LINK RAM
  // Written once per stored cell that has a predecessor. A rd reads the link
  // of its cell in the following cycle, and the drop walker reads only where
  // that leaves a gap on both sides, so the RAM is never read on two cycles in
  // a row and its scrubber always finds a free cycle.
  logic        link_wr;
  logic        link_rd;
  addr_t       link_raddr;
  addr_t       link_rdata;
  logic  [1:0] link_err;
  logic  [1:0] link_scrub_err;
  logic        link_hold;
  logic        link_init_done;
  logic        read_link;  // a rd's link is read this cycle
  addr_t       read_link_addr;
  logic        walk_read;
  addr_t       walk_ptr;

  // The link is written a cycle after the arrival, like the context. Its first
  // reader comes no earlier than that cycle and meets the write-first bypass.
  logic        link_wr_q;
  addr_t       link_waddr_q;
  addr_t       link_wdata_q;

  assign link_wr = store && !arrival_sb.first;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_wr_q <= 1'b0;
    end else begin
      link_wr_q <= link_wr;
    end
  end

  always_ff @(posedge clk) begin
    if (link_wr) begin
      link_waddr_q <= context_tail;
      link_wdata_q <= alloc_addr;
    end
  end

  assign link_rd    = read_link || walk_read;
  assign link_raddr = read_link ? read_link_addr : walk_ptr;

  gr_ram_1r1w #(
      .DEPTH(CELLS),
      .WIDTH(ADDR_W),
      .SCRUB(1'b1)
  ) u_link_ram (
      .clk           (clk),
      .rst_n         (rst_n),
      .wr_en         (link_wr_q),
      .wr_addr       (link_waddr_q),
      .wr_data       (link_wdata_q),
      .rd_en         (link_rd),
      .rd_addr       (link_raddr),
      .rd_data       (link_rdata),
      .rd_err        (link_err),
      .scrub_en      (cfg.scrub_enable),
      .scrub_interval(cfg.scrub_interval),
      .scrub_err     (link_scrub_err),
      .scrub_hold    (link_hold),
      .init_done     (link_init_done)
  );

  // SPLICE STAGE
  logic splice_enqueue;
  vc_t  splice_vc;

  assign splice_vc      = splice_desc.info.vc;
  assign splice_enqueue = splice_valid && !splice_fenced;

  // PACKET QUEUES
  logic   [QUEUES-1:0]            pop;
  logic   [QUEUES-1:0]            queue_clear;
  logic   [QUEUES-1:0]            head_valid;
  desc_t  [QUEUES-1:0]            head_desc;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the drop queue's front is read, to count what an error there loses.
  desc_t  [QUEUES-1:0][FRONT-1:0] front_desc;
  logic   [QUEUES-1:0][FRONT-1:0] front_valid;
  // The drop queue is never shown on head, so its landing bit is not read.
  logic   [QUEUES-1:0]            landing;
  /* verilator lint_on UNUSEDSIGNAL */
  count_t [QUEUES-1:0]            packets;
  logic   [QUEUES-1:0]            refill_error;
  logic   [       1:0]            queue_err;
  logic   [       1:0]            queue_scrub_err;
  logic                           queue_init_done;
  logic   [   VCS-1:0]            shown_valid;
  desc_t  [   VCS-1:0]            shown_desc;

  always_comb begin
    queue_clear = {QUEUES{reinit_q}};
    queue_clear[VCS-1:0] |= fence_new;
  end

  gr_obuf_queues #(
      .CFG   (CFG),
      .info_t(info_t),
      .desc_t(desc_t),
      .QUEUES(QUEUES)
  ) u_queues (
      .clk           (clk),
      .rst_n         (rst_n),
      .splice_valid  (splice_enqueue),
      .splice_queue  (splice_queue),
      .splice_desc   (splice_desc),
      .pop           (pop),
      .clear         (queue_clear),
      .head_valid    (head_valid),
      .head_desc     (head_desc),
      .front_desc    (front_desc),
      .front_valid   (front_valid),
      .landing       (landing),
      .packets       (packets),
      .refill_error  (refill_error),
      .scrub_en      (cfg.scrub_enable),
      .scrub_interval(cfg.scrub_interval),
      .rd_err        (queue_err),
      .scrub_err     (queue_scrub_err),
      .init_done     (queue_init_done)
  );

  assign rams_ready = context_init_done && link_init_done && free_init_done && queue_init_done;

  // HEAD
  // A packet spliced onto an empty queue is shown from the splice register, a
  // cycle before it reaches the front, and an rd in that cycle starts it from there.
  for (genvar vc = 0; vc < VCS; vc++) begin : g_head
    assign shown_valid[vc] = head_valid[vc] || landing[vc];
    assign shown_desc[vc]  = head_valid[vc] ? head_desc[vc] : splice_desc;

    always_comb begin
      head[vc]       = '0;
      head[vc].valid = shown_valid[vc];
      head[vc].cells = shown_desc[vc].info.cells;
      head[vc].bytes = shown_desc[vc].info.bytes;
    end
  end

  // EGRESS READ
  logic       [VCS-1:0] rd_select;
  logic       [VCS-1:0] read_link_error;
  logic       [VCS-1:0] read_first;
  logic                 read_cell;
  addr_t                read_addr;
  logic                 cell_read_q;
  cell_word_t           cell_rdata;
  logic       [    1:0] cell_err;

  gr_obuf_read #(
      .CFG        (CFG),
      .cell_beat_t(cell_beat_t),
      .ob_rd_t    (ob_rd_t),
      .desc_t     (desc_t),
      .cell_word_t(cell_word_t)
  ) u_read (
      .clk            (clk),
      .rst_n          (rst_n),
      .reinit         (reinit_q),
      .rd             (rd),
      .shown_valid    (shown_valid),
      .shown_desc     (shown_desc),
      .fence          (fence_q),
      .link_rdata     (link_rdata),
      .link_error     (link_err[1]),
      .read_link      (read_link),
      .read_link_addr (read_link_addr),
      .read_link_error(read_link_error),
      .rd_select      (rd_select),
      .read_first     (read_first),
      .read_cell      (read_cell),
      .read_addr      (read_addr),
      .cell_read      (cell_read_q),
      .cell_rdata     (cell_rdata),
      .cell_error     (cell_err[1]),
      .rd_beat        (rd_beat)
  );

  // DROP WALKER
  logic   walk_start;
  logic   walk_step;
  logic   walk_error;
  logic   walk_active;
  cells_t walk_left;
  vc_t    walk_vc;

  gr_obuf_walk #(
      .CFG   (CFG),
      .desc_t(desc_t)
  ) u_walk (
      .clk        (clk),
      .rst_n      (rst_n),
      .reinit     (reinit_q),
      .head_valid (head_valid[DROP_QUEUE]),
      .head_desc  (head_desc[DROP_QUEUE]),
      .rd_valid   (rd.valid),
      .read_link  (read_link),
      .link_rdata (link_rdata),
      .link_error (link_err[1]),
      .walk_start (walk_start),
      .walk_step  (walk_step),
      .walk_read  (walk_read),
      .walk_error (walk_error),
      .walk_active(walk_active),
      .walk_ptr   (walk_ptr),
      .walk_left  (walk_left),
      .walk_vc    (walk_vc)
  );

  always_comb begin
    pop             = '0;
    pop[VCS-1:0]    = read_first;
    pop[DROP_QUEUE] = walk_start;
  end

  // CELL RELEASE
  // At most one cell a cycle goes back to the free list. Filler reads free
  // nothing, because their cells left use with the fence.
  vc_t  release_vc;
  logic release_report;

  assign release_report = read_cell || walk_step;
  assign release_vc     = rd.valid ? rd.vc : walk_vc;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_valid_q <= 1'b0;
      release_addr_q  <= '0;
    end else begin
      release_valid_q <= (read_cell || walk_step) && !reinit_q;
      if (rd.valid) begin
        release_addr_q <= read_addr;
      end else if (walk_step) begin
        release_addr_q <= walk_ptr;
      end
    end
  end

  // CELL RAM
  // One write and one read per slot. Reads have a fixed slot one cycle after
  // rd, the assembled cell waits in pend_q for the next cycle without a read.
  // rd is never on two consecutive cycles, so a cell waits at most one cycle.
  logic       pend_valid_q;
  addr_t      pend_addr_q;
  cell_word_t pend_q;
  addr_t      cell_read_addr_q;
  logic       cell_write;

  assign cell_write = pend_valid_q && !cell_read_q;

  always_ff @(posedge clk) begin
    if (store) begin
      pend_q.sb    <= arrival_sb;
      pend_q.beat1 <= xb_in.data;
      pend_q.beat0 <= beat0_data_q;
      pend_addr_q  <= alloc_addr;
    end
    if (rd.valid) begin
      cell_read_addr_q <= read_addr;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_valid_q <= 1'b0;
      cell_read_q  <= 1'b0;
    end else begin
      cell_read_q <= read_cell;
      if (store) begin
        pend_valid_q <= 1'b1;
      end else if (cell_write) begin
        pend_valid_q <= 1'b0;
      end
    end
  end

  gr_ram_sp #(
      .DEPTH     (CELLS),
      .WIDTH     (CELL_W),
      .READ_STAGE(1'b1)
  ) u_cell_ram (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(cell_read_q || cell_write),
      .write (!cell_read_q),
      .addr  (cell_read_q ? cell_read_addr_q : pend_addr_q),
      .wdata (pend_q),
      .rdata (cell_rdata),
      .rd_err(cell_err)
  );

  // CELL COUNTERS AND REPORTS
  // Read hierarchically by the core's check against the scheduler's admission count.
  /* verilator lint_off UNUSEDSIGNAL */
  count_t [VCS-1:0] held_count;
  /* verilator lint_on UNUSEDSIGNAL */
  count_t out_of_use;
  sum_t stored_total;
  logic reports_idle;

  gr_obuf_account #(
      .CFG      (CFG),
      .ob_free_t(ob_free_t),
      .drop_t   (drop_t),
      .st_pkt_t (st_pkt_t),
      .desc_t   (desc_t)
  ) u_account (
      .clk              (clk),
      .rst_n            (rst_n),
      .reinit           (reinit_q),
      .store            (store),
      .arrival_select   (arrival_select),
      .first_arrival    (arrive1 && arrival_sb.first),
      .arrival_pkt_cells(arrival_sb.pkt_cells),
      .arrival_vc       (arrival_sb.vc),
      .arrival_ect      (packet_ect),
      .ecn_threshold    (cfg.ecn_threshold),
      .ecn_mark         (ecn_mark),
      .splice_valid     (splice_valid),
      .splice_vc        (splice_vc),
      .splice_cells     (splice_desc.info.cells),
      .splice_total     (splice_total),
      .splice_fenced    (splice_fenced),
      .splice_enqueue   (splice_enqueue),
      .to_drop_queue    (to_drop_queue),
      .splice_queued    (splice_queued),
      .splice_dropped   (splice_dropped),
      .splice_flush     (splice_flush),
      .splice_poison    (splice_poison),
      .splice_mark      (splice_desc.info.mark),
      .splice_bytes     (splice_desc.info.bytes),
      .read_cell        (read_cell),
      .rd_select        (rd_select),
      .walk_active      (walk_active),
      .walk_step        (walk_step),
      .walk_error       (walk_error),
      .walk_vc          (walk_vc),
      .walk_left        (walk_left),
      .release_report   (release_report),
      .release_vc       (release_vc),
      .fence            (fence_q),
      .fence_new        (fence_new),
      .packets          (packets[VCS-1:0]),
      .pop              (pop[VCS-1:0]),
      .drop_front       (front_desc[DROP_QUEUE]),
      .drop_front_valid (front_valid[DROP_QUEUE]),
      .drop_refill_error(refill_error[DROP_QUEUE]),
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

  // FENCE SOURCES
  // Uncorrectable words in an open context, a rd's link or a VC queue's packet
  // RAMs. A lost context word of an idle context is only counted.
  always_comb begin
    fence_hit = read_link_error | refill_error[VCS-1:0];
    for (int v = 0; v < VCS; v++) begin
      if ((arrival_context_error && arrival_select[v])
          || (flush_context_error && (flush_vc == vc_t'(v)))) begin
        fence_hit[v] = 1'b1;
      end
    end
    if (reinit_q) begin
      fence_hit = '0;
    end
  end

  // MEMORY ERRORS
  ecc_evt_t ecc_q;

  // Each wrapper reports an error once, in the cycle after the read.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ecc_q <= '0;
    end else begin
      ecc_q.corr[gr_pkg::GR_MEM_CELL] <= cell_err[0];
      ecc_q.uncorr[gr_pkg::GR_MEM_CELL] <= cell_err[1];
      ecc_q.corr[gr_pkg::GR_MEM_PTR] <= context_err[0] || packet_cells_err[0] || link_err[0]
          || link_scrub_err[0] || free_err[0] || free_scrub_err[0] || queue_err[0]
          || queue_scrub_err[0];
      ecc_q.uncorr[gr_pkg::GR_MEM_PTR] <= context_err[1] || packet_cells_err[1] || link_err[1]
          || link_scrub_err[1] || free_err[1] || free_scrub_err[1] || queue_err[1]
          || queue_scrub_err[1];
    end
  end

  assign ecc = ecc_q;

  // FLUSH BUSY
  // Held from the command until the contexts are walked and every cell and
  // report that the flush produced has gone out.
  logic fl_busy_q;
  logic flush_settled;

  assign flush_settled = !reinit_q && !flush_start_q && !clear_walk && !context_write_pending
      && !flush_active && !flush_check && !splice_valid && (packets[DROP_QUEUE] == '0)
      && !walk_active && !release_valid_q && reports_idle;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fl_busy_q <= 1'b0;
    end else if (fl_cmd.valid) begin
      fl_busy_q <= 1'b1;
    end else if (flush_settled) begin
      fl_busy_q <= 1'b0;
    end
  end

  assign fl_busy = fl_busy_q;

  // ASSERTIONS
  a_invariant :
  assert property (@(posedge clk) disable iff (!rst_n)
    sum_t'(free_count) + stored_total + sum_t'(release_valid_q) + sum_t'(out_of_use)
      == sum_t'(CELLS))
  else $error("gr_obuf: free + reassembly + queued + dropping + releasing + fenced != capacity");

  a_init_first :
  assert property (@(posedge clk) disable iff (!rst_n) xb_in.valid |-> init_done_q)
  else $error("gr_obuf: cell before initialization ended");

  a_quiet_in_reinit :
  assert property (@(posedge clk) disable iff (!rst_n)
    (reinit_q || clear_walk) |-> !xb_in.valid && !rd.valid)
  else $error("gr_obuf: traffic while the port is reinitialized");

  a_flush_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) fl_cmd.valid |-> init_done_q && !fl_busy_q)
  else $error("gr_obuf: flush before initialization or during another flush");

  a_flush_input_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    (flush_active && xb_in.valid) |-> (xb_in.sb.src != flush_port))
  else $error("gr_obuf: cell from an input whose contexts are being flushed");

  a_xb_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(xb_in.valid))
  else $error("gr_obuf: unknown crossbar valid");

  a_xb_fields_known :
  assert property (@(posedge clk) disable iff (!rst_n) xb_in.valid |-> !$isunknown(
      {xb_in.beat, xb_in.sb.first, xb_in.sb.last, xb_in.sb.src, xb_in.sb.vc, xb_in.sb.poison}
  ))
  else $error("gr_obuf: unknown crossbar sideband");

  a_xb_vc_range :
  assert property (@(posedge clk) disable iff (!rst_n) xb_in.valid |-> (xb_in.sb.vc < vc_t'(VCS)))
  else $error("gr_obuf: cell for a missing VC");

  a_beat1_after_beat0 :
  assert property (@(posedge clk) disable iff (!rst_n) arrive0 |=> arrive1)
  else $error("gr_obuf: beat 1 missing");

  a_beat0_closed :
  assert property (@(posedge clk) disable iff (!rst_n) arrive1 |-> cell_open_q)
  else $error("gr_obuf: beat 1 without beat 0");

  a_beat_same_context :
  assert property (@(posedge clk) disable iff (!rst_n)
    arrive1 |-> (context_t'(xb_in.sb.src) * context_t'(VCS) + context_t'(xb_in.sb.vc)
                 == context_index_q))
  else $error("gr_obuf: beats of one cell from different contexts");

  a_alloc_ready :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> alloc_valid)
  else $error("gr_obuf: no free cell for an admitted arrival");

  a_pend_written :
  assert property (@(posedge clk) disable iff (!rst_n) (store && pend_valid_q) |-> cell_write)
  else $error("gr_obuf: assembled cell overwritten before its write");

  a_free_once :
  assert property (@(posedge clk) disable iff (!rst_n) !(rd.valid && walk_step))
  else $error("gr_obuf: two cells released in one cycle");

  a_link_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) link_rd |=> !link_rd)
  else $error("gr_obuf: link RAM read on consecutive cycles");

  a_never_held :
  assert property (@(posedge clk) disable iff (!rst_n) !link_hold)
  else $error("gr_obuf: scrub hold raised although reads are never back to back");

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {ob_free.valid, rd_beat.valid, depth, head_valid, fl_busy, fence, drop.valid, mark.valid}
  ))
  else $error("gr_obuf: unknown control output");

endmodule
