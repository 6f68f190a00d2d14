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
  localparam int unsigned MAX_CELLS = CFG.max_pkt_cells;
  localparam int unsigned VPC = CFG.vcs_per_class;
  localparam int unsigned ADDR_W = gr_pkg::gr_obuf_addr_w(CFG);
  localparam int unsigned COUNT_W = gr_pkg::gr_obuf_count_w(CFG);
  localparam int unsigned CELLS_W = gr_pkg::gr_cells_w(CFG);
  localparam int unsigned VC_W = gr_pkg::GR_VC_W;
  localparam int unsigned CLASS_W = gr_pkg::GR_CLASS_W;
  localparam int unsigned CONTEXTS = P * VCS;
  localparam int unsigned CONTEXT_W = gr_pkg::gr_clog2(CONTEXTS);
  localparam int unsigned QUEUES = VCS + 1;
  localparam int unsigned DROP_QUEUE = VCS;  // poisoned and flushed packets wait here to be freed
  localparam int unsigned QUEUE_W = gr_pkg::gr_clog2(QUEUES);
  localparam int unsigned FRONT = 2;
  localparam int unsigned SB_W = $bits(cell_beat_t) - BEAT_W - 2;  // less valid, beat and data
  localparam int unsigned CELL_W = 2 * BEAT_W + SB_W;
  localparam int unsigned SUM_W = COUNT_W + 5;
  localparam int unsigned WIDE_W = COUNT_W + 1;
  localparam int unsigned ECT_BIT = 8 * gr_pkg::GR_HB_FLAGS + 5;

  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [WIDE_W-1:0] wide_t;
  typedef logic [CELLS_W-1:0] cells_t;
  typedef logic [VC_W-1:0] vc_t;
  typedef logic [CLASS_W-1:0] cls_t;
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
    logic   poison;
    logic   ect;
    cells_t pkt_cells;
    cells_t count;
    addr_t  head;
    addr_t  tail;
  } context_entry_t;

  typedef struct packed {
    sb_bits_t sb;
    data_t    beat1;
    data_t    beat0;
  } cell_word_t;

  if (CFG.cell_beats != 2) begin : g_beats_check
    $fatal(1, "gr_obuf: cells must be two beats");
  end

  if (CELLS != (1 << ADDR_W)) begin : g_cells_check
    $fatal(1, "gr_obuf: obuf_cells must be a power of two for the depth shift");
  end

  function automatic cls_t class_of(vc_t vc);
    cls_t cls;
    cls = '0;
    for (int v = 0; v < VCS; v++) begin
      if (vc == vc_t'(v)) begin
        cls = cls_t'(v / VPC);
      end
    end
    return cls;
  endfunction

  // INITIALIZATION AND REINITIALIZATION
  // The RAM wrappers clear their words after reset. A flush of the own port
  // restarts every structure and walks the contexts back to zero, one a cycle.
  // The command is registered first, so the port compare starts no long path.
  logic     reinit_q;
  logic     flush_start_q;
  port_t    flush_cmd_port_q;
  logic     rams_ready;
  logic     init_done_q;
  logic     clear_walk_q;
  context_t clear_index_q;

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
      init_done_q   <= 1'b0;
      clear_walk_q  <= 1'b0;
      clear_index_q <= '0;
    end else begin
      init_done_q <= init_done_q || rams_ready;
      if (reinit_q) begin
        clear_walk_q  <= 1'b1;
        clear_index_q <= '0;
      end else if (clear_walk_q) begin
        clear_index_q <= clear_index_q + 1'b1;
        if (clear_index_q == context_t'(CONTEXTS - 1)) begin
          clear_walk_q <= 1'b0;
        end
      end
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

  // Cells of a fenced VC take no cell. A cell whose context word is lost takes
  // one without waiting for the decode, and that cell leaves use.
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
  assign arrival_context_error = arrive1 && context_err[1];
  assign take                  = arrive1 && !arrival_fenced;
  assign store                 = take && !context_err[1];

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
      .lost          (free_lost),
      .scrub_en      (cfg.scrub_enable),
      .scrub_interval(cfg.scrub_interval),
      .rd_err        (free_err),
      .scrub_err     (free_scrub_err),
      .init_done     (free_init_done)
  );

  // REASSEMBLY CONTEXTS
  context_entry_t context_old;
  context_entry_t context_new;
  context_entry_t context_wdata;
  logic           context_wr;
  context_t       context_waddr;
  logic           context_rd;
  context_t       context_raddr;
  logic           context_init_done;
  logic           flush_read;
  logic           flush_check_q;
  context_t       flush_index;

  always_comb begin
    context_new.poison    = arrival_sb.poison;
    context_new.ect       = beat0_data_q[ECT_BIT];
    context_new.pkt_cells = arrival_sb.pkt_cells;
    context_new.count     = cells_t'(1);
    context_new.head      = alloc_addr;
    context_new.tail      = alloc_addr;
    if (!arrival_sb.first) begin
      context_new.poison    = arrival_sb.poison | context_old.poison;
      context_new.ect       = context_old.ect;
      context_new.pkt_cells = context_old.pkt_cells;
      context_new.count     = context_old.count + 1'b1;
      context_new.head      = context_old.head;
    end
  end

  // The write goes out a cycle late to keep the decode and encode of the
  // word in separate cycles. A read of the same context in that cycle gets
  // the new word through the wrapper's write-first bypass.
  logic           context_wr_q;
  context_t       context_waddr_q;
  context_entry_t context_wdata_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      context_wr_q <= 1'b0;
    end else begin
      context_wr_q <= context_wr;
    end
  end

  always_ff @(posedge clk) begin
    if (context_wr) begin
      context_waddr_q <= context_waddr;
      context_wdata_q <= context_wdata;
    end
  end

  always_comb begin
    context_wr    = clear_walk_q || arrive1 || flush_check_q;
    context_waddr = context_index_q;
    context_wdata = context_new;
    if (clear_walk_q) begin
      context_waddr = clear_index_q;
    end else if (flush_check_q) begin
      context_waddr = flush_index;
    end
    if (clear_walk_q || flush_check_q || arrival_sb.last) begin
      context_wdata = '0;
    end
  end

  assign context_rd    = arrive0 || flush_read;
  assign context_raddr = arrive0 ? context_index : flush_index;

  // The flush walk reads between arrival reads, which cannot wait, so this
  // RAM is not scrubbed. Every context in use is rewritten on each cell.
  logic [1:0] context_scrub_err;
  logic       context_hold;

  gr_ram_1r1w #(
      .DEPTH(CONTEXTS),
      .WIDTH($bits(context_entry_t)),
      .SCRUB(1'b0),
      .INIT (1'b1)
  ) u_context_ram (
      .clk           (clk),
      .rst_n         (rst_n),
      .wr_en         (context_wr_q),
      .wr_addr       (context_waddr_q),
      .wr_data       (context_wdata_q),
      .rd_en         (context_rd),
      .rd_addr       (context_raddr),
      .rd_data       (context_old),
      .rd_err        (context_err),
      .scrub_en      (1'b0),
      .scrub_interval('0),
      .scrub_err     (context_scrub_err),
      .scrub_hold    (context_hold),
      .init_done     (context_init_done)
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
  logic        link_rd_q;
  logic        read_link_q;  // a rd's link is read this cycle
  addr_t       read_link_addr_q;
  logic        read_link_done_q;  // that link is on link_rdata this cycle
  logic        walk_read;
  addr_t       walk_ptr_q;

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
      link_waddr_q <= context_old.tail;
      link_wdata_q <= alloc_addr;
    end
  end

  assign link_rd    = read_link_q || walk_read;
  assign link_raddr = read_link_q ? read_link_addr_q : walk_ptr_q;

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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_rd_q <= 1'b0;
    end else begin
      link_rd_q <= link_rd;
    end
  end

  // CONTEXT FLUSH
  // A flush of another port reads that input's contexts one by one, in cycles
  // without an arrival read, and sends each open packet to the drop queue.
  logic  flush_active_q;
  port_t flush_port_q;
  vc_t   flush_vc_q;
  logic  flush_context_error;
  logic  flush_take;

  assign flush_read = flush_active_q && !flush_check_q && !arrive0;
  assign flush_index = context_t'(flush_port_q) * context_t'(VCS) + context_t'(flush_vc_q);
  assign flush_context_error = flush_check_q && context_err[1];
  assign flush_take = flush_check_q && !context_err[1] && (context_old.count != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_active_q <= 1'b0;
      flush_check_q  <= 1'b0;
      flush_port_q   <= '0;
      flush_vc_q     <= '0;
    end else if (reinit_q) begin
      flush_active_q <= 1'b0;
      flush_check_q  <= 1'b0;
    end else begin
      flush_check_q <= flush_read;
      if (flush_start_q) begin
        flush_active_q <= 1'b1;
        flush_port_q   <= flush_cmd_port_q;
        flush_vc_q     <= '0;
      end else if (flush_check_q) begin
        if (flush_vc_q == vc_t'(VCS - 1)) begin
          flush_active_q <= 1'b0;
        end else begin
          flush_vc_q <= flush_vc_q + 1'b1;
        end
      end
    end
  end

  // ECN
  // A packet is marked when its last cell arrives, from the cells of its VC
  // held here (this cell included) against the threshold of its class.
  count_t [VCS-1:0] reassembly_vc_q;
  count_t [VCS-1:0] queued_vc_q;
  wide_t            vc_cells;
  logic             ecn_mark;

  always_comb begin
    vc_cells = wide_t'(1);
    for (int v = 0; v < VCS; v++) begin
      if (arrival_select[v]) begin
        vc_cells = vc_cells + wide_t'(reassembly_vc_q[v]) + wide_t'(queued_vc_q[v]);
      end
    end
    ecn_mark = context_new.ect && (vc_cells > wide_t'(cfg.ecn_threshold[class_of(arrival_sb.vc)]));
  end

  // SPLICE STAGE
  // A whole packet joins its VC queue, or the drop queue if any cell was
  // poisoned or it was flushed. A packet whose VC is fenced by now is only
  // counted, because its cells were taken out of use with the fence.
  logic   splice_valid_q;
  queue_t splice_queue_q;
  desc_t  splice_desc_q;
  logic   splice_poison_q;
  logic   splice_flush_q;
  cells_t splice_total_q;  // cells the scheduler reserved for the packet
  logic   splice_fenced;
  logic   splice_fenced_q;  // the VC is fenced by the splice cycle
  logic   splice_enqueue;
  logic   to_drop_queue;
  vc_t    splice_vc;
  logic   drop_pulse;  // one per packet spliced onto the drop queue
  logic   splice_arrival;

  assign splice_arrival = arrive1 && arrival_sb.last;
  assign splice_vc      = splice_desc_q.info.vc;
  assign splice_fenced  = splice_valid_q && splice_fenced_q;
  assign splice_enqueue = splice_valid_q && !splice_fenced;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      splice_valid_q <= 1'b0;
    end else begin
      splice_valid_q <= (splice_arrival || flush_take) && !reinit_q;
    end
  end

  always_ff @(posedge clk) begin
    if (splice_arrival) begin
      splice_queue_q <= context_new.poison ? queue_t'(DROP_QUEUE) : queue_t'(arrival_sb.vc);
      splice_desc_q.pid <= context_new.head;
      splice_desc_q.info.cells <= context_new.count;
      splice_desc_q.info.bytes <= arrival_sb.pkt_bytes;
      splice_desc_q.info.vc <= arrival_sb.vc;
      splice_desc_q.info.mark <= ecn_mark;
      splice_poison_q <= context_new.poison;
      splice_fenced_q <= |(fence_next & arrival_select);
      splice_flush_q <= 1'b0;
      splice_total_q <= arrival_sb.pkt_cells;
    end else if (flush_take) begin
      splice_queue_q <= queue_t'(DROP_QUEUE);
      splice_desc_q.pid <= context_old.head;
      splice_desc_q.info.cells <= context_old.count;
      splice_desc_q.info.bytes <= '0;
      splice_desc_q.info.vc <= flush_vc_q;
      splice_desc_q.info.mark <= 1'b0;
      splice_poison_q <= context_old.poison;
      splice_fenced_q <= |(fence_next & (VCS'(1) << flush_vc_q));
      splice_flush_q <= 1'b1;
      splice_total_q <= context_old.pkt_cells;
    end
  end

  assign drop_pulse = splice_valid_q && (splice_queue_q == queue_t'(DROP_QUEUE));
  assign to_drop_queue = drop_pulse && !splice_fenced;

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
      .splice_queue  (splice_queue_q),
      .splice_desc   (splice_desc_q),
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
    assign shown_desc[vc]  = head_valid[vc] ? head_desc[vc] : splice_desc_q;

    always_comb begin
      head[vc]       = '0;
      head[vc].valid = shown_valid[vc];
      head[vc].cells = shown_desc[vc].info.cells;
      head[vc].bytes = shown_desc[vc].info.bytes;
    end
  end

  // EGRESS READ
  // A rd with nothing started on its VC starts the head packet. The next cell
  // of a started packet comes from read_ptr_q, or straight from the link RAM
  // when its link was read in the previous cycle. A rd on a fenced VC, or on
  // one whose link has just come back uncorrectable, returns poisoned filler.
  cells_t [VCS-1:0] read_left_q;  // cells of the started packet not yet read
  addr_t  [VCS-1:0] read_ptr_q;
  logic   [VCS-1:0] read_link_select_q;
  logic   [VCS-1:0] rd_select;
  logic   [VCS-1:0] read_link_error;
  logic             read_started;
  logic             read_fill;
  logic             read_cell;
  addr_t            read_addr;
  cells_t           read_left_next;
  logic             read_mark;

  assign read_link_error = (read_link_done_q && link_err[1]) ? read_link_select_q : '0;

  // The VC's state is picked by one-hot AND-OR so no index reads past the last VC.
  always_comb begin
    cells_t left;
    addr_t  pointer;
    desc_t  first;
    logic   bypass;
    left    = '0;
    pointer = '0;
    first   = '0;
    bypass  = 1'b0;
    for (int vc = 0; vc < VCS; vc++) begin
      rd_select[vc] = rd.valid && (rd.vc == vc_t'(vc));
      if (rd_select[vc]) begin
        left |= read_left_q[vc];
        pointer |= read_ptr_q[vc];
        first |= shown_desc[vc];
        bypass |= read_link_done_q && read_link_select_q[vc];
      end
    end
    read_started   = (left != '0);
    read_fill      = |(rd_select & (fence_q | read_link_error));
    read_cell      = rd.valid && !read_fill;
    read_addr      = bypass ? link_rdata : pointer;
    read_left_next = left - 1'b1;
    read_mark      = 1'b0;
    if (!read_started) begin
      read_addr      = first.pid;
      read_left_next = first.info.cells - 1'b1;
      read_mark      = first.info.mark;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_left_q        <= '0;
      read_ptr_q         <= '0;
      read_link_q        <= 1'b0;
      read_link_addr_q   <= '0;
      read_link_done_q   <= 1'b0;
      read_link_select_q <= '0;
    end else if (reinit_q) begin
      read_left_q      <= '0;
      read_link_q      <= 1'b0;
      read_link_done_q <= 1'b0;
    end else begin
      read_link_q      <= read_cell && (read_left_next != '0);
      read_link_done_q <= read_link_q;
      if (rd.valid) begin
        read_link_addr_q   <= read_addr;
        read_link_select_q <= rd_select;
      end
      for (int vc = 0; vc < VCS; vc++) begin
        if (rd_select[vc]) begin
          read_left_q[vc] <= read_left_next;
        end
        if (read_link_done_q && read_link_select_q[vc]) begin
          read_ptr_q[vc] <= link_rdata;
        end
      end
    end
  end

  // DROP WALKER
  // Frees the cells of dropped packets, following their links. It steps only
  // where neither the previous cycle read the link RAM nor this cycle's rd
  // will read it next cycle, so it frees at most one cell every two cycles.
  logic   walk_active_q;
  logic   walk_fetch_q;  // the walker's link read is on link_rdata
  cells_t walk_left_q;
  vc_t    walk_vc_q;
  logic   walk_step;
  logic   walk_last;
  logic   walk_start;
  logic   walk_error;

  assign walk_step  = walk_active_q && !walk_fetch_q && !rd.valid && !read_link_q && !link_rd_q;
  assign walk_last  = walk_step && (walk_left_q == cells_t'(1));
  assign walk_read  = walk_step && !walk_last;
  assign walk_error = walk_fetch_q && link_err[1];
  assign walk_start = head_valid[DROP_QUEUE] && (!walk_active_q || walk_last) && !reinit_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_active_q <= 1'b0;
      walk_fetch_q  <= 1'b0;
      walk_ptr_q    <= '0;
      walk_left_q   <= '0;
      walk_vc_q     <= '0;
    end else if (reinit_q) begin
      walk_active_q <= 1'b0;
      walk_fetch_q  <= 1'b0;
    end else begin
      walk_fetch_q <= walk_read;
      if (walk_start) begin
        walk_active_q <= 1'b1;
        walk_ptr_q    <= head_desc[DROP_QUEUE].pid;
        walk_left_q   <= head_desc[DROP_QUEUE].info.cells;
        walk_vc_q     <= head_desc[DROP_QUEUE].info.vc;
      end else begin
        if (walk_last || walk_error) begin
          walk_active_q <= 1'b0;
        end
        if (walk_step) begin
          walk_left_q <= walk_left_q - 1'b1;
        end
        if (walk_fetch_q) begin
          walk_ptr_q <= link_rdata;
        end
      end
    end
  end

  always_comb begin
    pop             = '0;
    pop[VCS-1:0]    = read_started ? '0 : rd_select;
    pop[DROP_QUEUE] = walk_start;
  end

  // CELL RELEASE
  // At most one cell a cycle goes back to the free list. Filler reads free
  // nothing, because their cells left use with the fence.
  vc_t  release_vc;
  logic release_report;

  assign release_report = read_cell || walk_step;
  assign release_vc     = rd.valid ? rd.vc : walk_vc_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_valid_q <= 1'b0;
      release_addr_q  <= '0;
    end else begin
      release_valid_q <= (read_cell || walk_step) && !reinit_q;
      if (rd.valid) begin
        release_addr_q <= read_addr;
      end else if (walk_step) begin
        release_addr_q <= walk_ptr_q;
      end
    end
  end

  // CELL RAM
  // One write and one read per slot. Reads have a fixed slot one cycle after
  // rd, the assembled cell waits in pend_q for the next cycle without a read.
  // rd is never on two consecutive cycles, so a cell waits at most one cycle.
  logic             pend_valid_q;
  addr_t            pend_addr_q;
  cell_word_t       pend_q;
  logic             cell_read_q;
  addr_t            cell_read_addr_q;
  logic             cell_write;
  cell_word_t       cell_rdata;
  logic       [1:0] cell_err;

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
      .DEPTH(CELLS),
      .WIDTH(CELL_W)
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

  // READ DATA
  // Beat 0 leaves from the RAM output two cycles after the read, beat 1 the
  // cycle after. The RAM output holds because the next read is two cycles on.
  // An uncorrectable cell word poisons both beats, and the ECN mark of a
  // packet rides on its first cell.
  var type (xb_in.sb) fill_sb;
  var type (xb_in.sb) cell_sb;
  logic               fill_q;
  logic               fill_due_q;
  logic               fill_last_q;
  vc_t                fill_vc_q;
  logic               mark_q;
  logic               mark_due_q;
  logic               beat0_due_q;
  logic               beat1_due_q;
  logic               out_valid_q;
  logic               out_beat_q;
  data_t              out_data_q;
  sb_bits_t           out_sb_q;
  logic               out_mark_q;

  always_comb begin
    cell_sb        = cell_rdata.sb;
    cell_sb.poison = cell_sb.poison | cell_err[1];
  end

  always_comb begin
    fill_sb        = '0;
    fill_sb.last   = fill_last_q;
    fill_sb.vc     = fill_vc_q;
    fill_sb.poison = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q      <= 1'b0;
      fill_due_q  <= 1'b0;
      beat0_due_q <= 1'b0;
      beat1_due_q <= 1'b0;
      out_valid_q <= 1'b0;
      out_beat_q  <= 1'b0;
    end else begin
      fill_q      <= rd.valid && read_fill;
      fill_due_q  <= fill_q;
      beat0_due_q <= cell_read_q || fill_q;
      beat1_due_q <= beat0_due_q;
      out_valid_q <= beat0_due_q || beat1_due_q;
      out_beat_q  <= beat1_due_q;
    end
  end

  always_ff @(posedge clk) begin
    if (rd.valid) begin
      mark_q      <= read_mark;
      fill_last_q <= (read_left_next == '0);
      fill_vc_q   <= rd.vc;
    end
    mark_due_q <= mark_q;
    if (beat0_due_q) begin
      out_mark_q <= mark_due_q;
      if (fill_due_q) begin
        out_data_q <= '0;
        out_sb_q   <= fill_sb;
      end else begin
        out_data_q <= cell_rdata.beat0;
        out_sb_q   <= cell_sb;
      end
    end else if (beat1_due_q) begin
      out_data_q <= fill_due_q ? '0 : cell_rdata.beat1;
    end
  end

  always_comb begin
    rd_beat         = '0;
    rd_beat.valid   = out_valid_q;
    rd_beat.beat    = out_beat_q;
    rd_beat.data    = out_data_q;
    rd_beat.sb      = out_sb_q;
    rd_beat.sb.mark = out_mark_q;
  end

  // DEPTH
  // Occupancy times 16 over the buffer size, saturated at 15.
  localparam int unsigned SCALED_W = COUNT_W + gr_pkg::GR_DEPTH_W;

  count_t                          occupancy;
  logic   [          SCALED_W-1:0] scaled;
  logic   [gr_pkg::GR_DEPTH_W-1:0] depth_q;

  assign occupancy = count_t'(CELLS) - free_count;
  assign scaled    = (SCALED_W'(occupancy) << gr_pkg::GR_DEPTH_W) >> ADDR_W;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      depth_q <= '0;
    end else if (scaled > SCALED_W'((1 << gr_pkg::GR_DEPTH_W) - 1)) begin
      depth_q <= '1;
    end else begin
      depth_q <= scaled[gr_pkg::GR_DEPTH_W-1:0];
    end
  end

  assign depth = depth_q;

  // CELL COUNTERS
  // Every cell is in exactly one place: free, in reassembly or queued on its
  // VC, on the drop queue, on its way back to the free list, or out of use
  // (fenced). A fence moves the VC's stored cells out of use at once.
  count_t [VCS-1:0] dropping_vc_q;
  count_t           fenced_q;
  count_t [VCS-1:0] reassembly_vc_next;
  count_t [VCS-1:0] queued_vc_next;
  count_t [VCS-1:0] dropping_vc_next;
  count_t [VCS-1:0] drop_lost;  // linked drop-queue cells lost to a packet RAM error
  count_t           fence_moved;
  count_t           lost_total;
  count_t           withhold_add;  // cells leaving use this cycle

  always_comb begin
    for (int v = 0; v < VCS; v++) begin
      logic   splice_here;
      count_t kept;
      splice_here = splice_valid_q && (splice_vc == vc_t'(v)) && !splice_fenced;
      reassembly_vc_next[v] = reassembly_vc_q[v] + count_t'(store && arrival_select[v])
          - ((splice_here) ? count_t'(splice_desc_q.info.cells) : '0);
      queued_vc_next[v] = queued_vc_q[v]
          + ((splice_here && !to_drop_queue) ? count_t'(splice_desc_q.info.cells) : '0)
          - count_t'(read_cell && rd_select[v]);
      dropping_vc_next[v] = dropping_vc_q[v]
          + ((splice_here && to_drop_queue) ? count_t'(splice_desc_q.info.cells) : '0)
          - count_t'(walk_step && (walk_vc_q == vc_t'(v)))
          - ((walk_error && (walk_vc_q == vc_t'(v))) ? count_t'(walk_left_q) : '0);

      // What survives an error in the drop queue's packet RAMs: the front,
      // the packet being walked and a splice in this cycle.
      kept = (splice_here && to_drop_queue) ? count_t'(splice_desc_q.info.cells) : '0;
      for (int k = 0; k < FRONT; k++) begin
        if (front_valid[DROP_QUEUE][k] && (front_desc[DROP_QUEUE][k].info.vc == vc_t'(v))) begin
          kept = kept + count_t'(front_desc[DROP_QUEUE][k].info.cells);
        end
      end
      if (walk_active_q && !walk_error && (walk_vc_q == vc_t'(v))) begin
        kept = kept + count_t'(walk_left_q) - count_t'(walk_step);
      end
      drop_lost[v] = refill_error[DROP_QUEUE] ? dropping_vc_next[v] - kept : '0;
    end
  end

  always_comb begin
    fence_moved = '0;
    lost_total  = '0;
    for (int v = 0; v < VCS; v++) begin
      if (fence_new[v]) begin
        fence_moved = fence_moved + reassembly_vc_next[v] + queued_vc_next[v];
      end
      lost_total = lost_total + drop_lost[v];
    end
  end

  assign withhold_add = fence_moved + lost_total + count_t'(free_lost) + count_t'(take && !store)
      + (walk_error ? count_t'(walk_left_q) : '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reassembly_vc_q <= '0;
      queued_vc_q     <= '0;
      dropping_vc_q   <= '0;
      fenced_q        <= '0;
    end else if (reinit_q) begin
      reassembly_vc_q <= '0;
      queued_vc_q     <= '0;
      dropping_vc_q   <= '0;
      fenced_q        <= '0;
    end else begin
      for (int v = 0; v < VCS; v++) begin
        reassembly_vc_q[v] <= fence_new[v] ? '0 : reassembly_vc_next[v];
        queued_vc_q[v]     <= fence_new[v] ? '0 : queued_vc_next[v];
        dropping_vc_q[v]   <= dropping_vc_next[v] - drop_lost[v];
      end
      fenced_q <= fenced_q + withhold_add;
    end
  end

  // RESERVATION ACCOUNTING
  // held_count[v] is the whole cell count of every packet of VC v whose first
  // cell has arrived, less every cell reported on ob_free. It equals the
  // scheduler's admission count less the packets admitted and not yet arrived.
  // Cells out of use are never returned, so they stay in the admission count
  // until the port is reinitialized. A VC's stored cells that leave use with a
  // fence are withheld from the returns of the packets they belong to, which
  // are reported whole when they complete. A lost free list entry belongs to no
  // VC, so it is withheld from the next return of any unfenced VC.
  count_t   [VCS-1:0] held_count;
  count_t   [VCS-1:0] withhold_vc_q;
  count_t             withhold_q;
  cells_t             report_count;
  cells_t             withheld;
  cells_t             withheld_vc;
  vc_t                report_vc;
  wide_t    [VCS-1:0] pending_q;  // cells to report on ob_free outside the release path
  logic     [VCS-1:0] pending_pick;
  wide_t    [VCS-1:0] pending_add;
  ob_free_t           ob_free_q;
  logic               pending_send;
  vc_t                pending_vc;
  cells_t             pending_count;

  always_comb begin
    for (int v = 0; v < VCS; v++) begin
      logic splice_here;
      splice_here = splice_valid_q && (splice_vc == vc_t'(v));
      pending_add[v] = '0;
      if (splice_here && splice_fenced) begin
        pending_add[v] = pending_add[v] + wide_t'(splice_total_q);
      end else if (splice_here && splice_flush_q) begin
        pending_add[v] = pending_add[v] + wide_t'(splice_total_q) - wide_t'(splice_desc_q.info.cells);
      end
    end
  end

  // Lowest VC first, at most a largest packet per record.
  always_comb begin
    logic found;
    found         = 1'b0;
    pending_pick  = '0;
    pending_vc    = '0;
    pending_count = '0;
    for (int v = 0; v < VCS; v++) begin
      if (!found && (pending_q[v] != '0)) begin
        found = 1'b1;
        pending_pick[v] = 1'b1;
        pending_vc = vc_t'(v);
        pending_count   = (pending_q[v] > wide_t'(MAX_CELLS)) ? cells_t'(MAX_CELLS)
            : cells_t'(pending_q[v]);
      end
    end
    pending_send = found && !release_report;
  end

  always_comb begin
    count_t own;
    cells_t rest;
    report_count = '0;
    report_vc    = release_report ? release_vc : pending_vc;
    if (release_report) begin
      report_count = cells_t'(1);
    end else if (pending_send) begin
      report_count = pending_count;
    end
    own = '0;
    for (int v = 0; v < VCS; v++) begin
      if (report_vc == vc_t'(v)) begin
        own = withhold_vc_q[v];
      end
    end
    withheld_vc = (own < count_t'(report_count)) ? cells_t'(own) : report_count;
    rest        = report_count - withheld_vc;
    withheld    = withheld_vc;
    if (!(|(fence_q & (VCS'(1) << report_vc)))) begin
      withheld = withheld_vc + ((withhold_q < count_t'(rest)) ? cells_t'(withhold_q) : rest);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
      ob_free_q <= '0;
      held_count <= '0;
      withhold_vc_q <= '0;
      withhold_q <= '0;
    end else if (reinit_q) begin
      pending_q <= '0;
      ob_free_q <= '0;
      held_count <= '0;
      withhold_vc_q <= '0;
      withhold_q <= '0;
    end else begin
      withhold_q <= withhold_q + count_t'(free_lost) - count_t'(cells_t'(withheld - withheld_vc));
      for (int v = 0; v < VCS; v++) begin
        withhold_vc_q[v] <= withhold_vc_q[v]
            + (fence_new[v] ? reassembly_vc_next[v] : '0)
            + count_t'(take && !store && arrival_select[v])
            - ((report_vc == vc_t'(v)) ? count_t'(withheld_vc) : '0);
        pending_q[v] <= pending_q[v] + pending_add[v]
            - ((pending_send && pending_pick[v]) ? wide_t'(pending_count) : '0);
        held_count[v] <= held_count[v]
            + ((arrive1 && arrival_sb.first && arrival_select[v])
               ? count_t'(arrival_sb.pkt_cells) : '0)
            - ((ob_free_q.valid && (ob_free_q.vc == vc_t'(v))) ? count_t'(ob_free_q.count) : '0);
      end
      ob_free_q.valid <= (report_count != withheld);
      ob_free_q.vc    <= report_vc;
      ob_free_q.count <= report_count - withheld;
    end
  end

  assign ob_free = ob_free_q;

  // FENCE SOURCES
  // Uncorrectable words in a context, a rd's link or a VC queue's packet RAMs.
  // An error found by the flush walk fences the context's VC as well, and its
  // unknown cell count is not reported.
  always_comb begin
    fence_hit = read_link_error | refill_error[VCS-1:0];
    for (int v = 0; v < VCS; v++) begin
      if ((arrival_context_error && arrival_select[v])
          || (flush_context_error && (flush_vc_q == vc_t'(v)))) begin
        fence_hit[v] = 1'b1;
      end
    end
    if (reinit_q) begin
      fence_hit = '0;
    end
  end

  // DROPS, MARKS AND MEMORY ERRORS
  // A splice reports its own drop. Packets emptied from a fenced queue are
  // reported one per cycle in the cycles between.
  count_t   [VCS-1:0] fence_drops_q;
  logic     [VCS-1:0] fence_drop_pick;
  logic               splice_drop;
  drop_t              drop_q;
  st_pkt_t            mark_out_q;
  ecc_evt_t           ecc_q;

  assign splice_drop = splice_fenced || to_drop_queue;

  always_comb begin
    logic found;
    found           = 1'b0;
    fence_drop_pick = '0;
    for (int v = 0; v < VCS; v++) begin
      if (!found && !splice_drop && (fence_drops_q[v] != '0)) begin
        found              = 1'b1;
        fence_drop_pick[v] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fence_drops_q <= '0;
      drop_q        <= '0;
      mark_out_q    <= '0;
    end else if (reinit_q) begin
      fence_drops_q <= '0;
      drop_q        <= '0;
      mark_out_q    <= '0;
    end else begin
      for (int v = 0; v < VCS; v++) begin
        fence_drops_q[v] <= fence_drops_q[v] - count_t'(fence_drop_pick[v])
            + (fence_new[v] ? packets[v] + count_t'(splice_enqueue && !to_drop_queue
                                                    && (splice_vc == vc_t'(v)))
                              - count_t'(pop[v]) : '0);
      end

      drop_q.valid <= splice_drop || (fence_drop_pick != '0);
      drop_q.cls   <= class_of(splice_vc);
      if (!splice_drop || splice_fenced) begin
        drop_q.cause <= gr_pkg::GR_DROP_FENCED;
      end else if (splice_poison_q) begin
        drop_q.cause <= gr_pkg::GR_DROP_POISON;
      end else begin
        drop_q.cause <= gr_pkg::GR_DROP_FLUSH;
      end
      if (!splice_drop) begin
        for (int v = 0; v < VCS; v++) begin
          if (fence_drop_pick[v]) begin
            drop_q.cls <= cls_t'(v / VPC);
          end
        end
      end

      mark_out_q       <= '0;
      mark_out_q.valid <= splice_enqueue && !to_drop_queue && splice_desc_q.info.mark;
      mark_out_q.cls   <= class_of(splice_vc);
      mark_out_q.bytes <= splice_desc_q.info.bytes;
    end
  end

  // Each wrapper reports an error once, in the cycle after the read.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ecc_q <= '0;
    end else begin
      ecc_q.corr[gr_pkg::GR_MEM_CELL] <= cell_err[0];
      ecc_q.uncorr[gr_pkg::GR_MEM_CELL] <= cell_err[1];
      ecc_q.corr[gr_pkg::GR_MEM_PTR] <= context_err[0] || context_scrub_err[0] || link_err[0]
          || link_scrub_err[0] || free_err[0] || free_scrub_err[0] || queue_err[0]
          || queue_scrub_err[0];
      ecc_q.uncorr[gr_pkg::GR_MEM_PTR] <= context_err[1] || context_scrub_err[1] || link_err[1]
          || link_scrub_err[1] || free_err[1] || free_scrub_err[1] || queue_err[1]
          || queue_scrub_err[1];
    end
  end

  assign drop = drop_q;
  assign mark = mark_out_q;
  assign ecc  = ecc_q;

  // FLUSH BUSY
  // Held from the command until the contexts are walked and every cell and
  // report that the flush produced has gone out.
  logic fl_busy_q;
  logic flush_settled;

  assign flush_settled = !reinit_q && !flush_start_q && !clear_walk_q && !context_wr_q
      && !flush_active_q && !flush_check_q && !splice_valid_q && (packets[DROP_QUEUE] == '0)
      && !walk_active_q && !release_valid_q && (pending_q == '0);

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
  sum_t reassembly_total;
  sum_t queued_total;
  sum_t dropping_total;

  always_comb begin
    reassembly_total = '0;
    queued_total     = '0;
    dropping_total   = '0;
    for (int v = 0; v < VCS; v++) begin
      reassembly_total = reassembly_total + sum_t'(reassembly_vc_q[v]);
      queued_total     = queued_total + sum_t'(queued_vc_q[v]);
      dropping_total   = dropping_total + sum_t'(dropping_vc_q[v]);
    end
  end

  a_invariant :
  assert property (@(posedge clk) disable iff (!rst_n)
    sum_t'(free_count) + reassembly_total + queued_total + dropping_total
      + sum_t'(release_valid_q) + sum_t'(fenced_q) == sum_t'(CELLS))
  else $error("gr_obuf: free + reassembly + queued + dropping + releasing + fenced != capacity");

  a_init_first :
  assert property (@(posedge clk) disable iff (!rst_n) xb_in.valid |-> init_done_q)
  else $error("gr_obuf: cell before initialization ended");

  a_quiet_in_reinit :
  assert property (@(posedge clk) disable iff (!rst_n)
    (reinit_q || clear_walk_q) |-> !xb_in.valid && !rd.valid)
  else $error("gr_obuf: traffic while the port is reinitialized");

  a_flush_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) fl_cmd.valid |-> init_done_q && !fl_busy_q)
  else $error("gr_obuf: flush before initialization or during another flush");

  a_flush_input_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    (flush_active_q && xb_in.valid) |-> (xb_in.sb.src != flush_port_q))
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

  a_first_matches_context :
  assert property (@(posedge clk) disable iff (!rst_n)
    store |-> (arrival_sb.first == (context_old.count == '0)))
  else $error("gr_obuf: first flag disagrees with the reassembly context");

  a_last_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    (store && arrival_sb.last) |-> (context_new.count == arrival_sb.pkt_cells))
  else $error("gr_obuf: packet cell count disagrees with its sideband");

  a_context_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    (store && !arrival_sb.first) |-> (context_old.count < cells_t'(CFG.max_pkt_cells)))
  else $error("gr_obuf: reassembly longer than the largest packet");

  a_pend_written :
  assert property (@(posedge clk) disable iff (!rst_n) (store && pend_valid_q) |-> cell_write)
  else $error("gr_obuf: assembled cell overwritten before its write");

  a_rd_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(rd.valid))
  else $error("gr_obuf: unknown rd");

  a_rd_vc_range :
  assert property (@(posedge clk) disable iff (!rst_n) rd.valid |-> (!$isunknown(
      rd.vc
  ) && (rd.vc < vc_t'(VCS))))
  else $error("gr_obuf: rd for a missing VC");

  a_rd_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) rd.valid |=> !rd.valid)
  else $error("gr_obuf: rd on consecutive cycles");

  a_rd_has_packet :
  assert property (@(posedge clk) disable iff (!rst_n)
    (rd.valid && !read_started) |-> |(rd_select & shown_valid))
  else $error("gr_obuf: rd with no packet to start");

  a_fill_started :
  assert property (@(posedge clk) disable iff (!rst_n) (rd.valid && read_fill) |-> read_started)
  else $error("gr_obuf: rd starts a packet on a fenced VC");

  a_read_link_known :
  assert property (@(posedge clk) disable iff (!rst_n) read_link_done_q |-> !$isunknown(link_rdata))
  else $error("gr_obuf: unwritten link followed by a read");

  a_walk_link_known :
  assert property (@(posedge clk) disable iff (!rst_n) walk_fetch_q |-> !$isunknown(link_rdata))
  else $error("gr_obuf: unwritten link followed by the drop walker");

  a_free_once :
  assert property (@(posedge clk) disable iff (!rst_n) !(rd.valid && walk_step))
  else $error("gr_obuf: two cells released in one cycle");

  a_link_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) link_rd |=> !link_rd)
  else $error("gr_obuf: link RAM read on consecutive cycles");

  a_never_held :
  assert property (@(posedge clk) disable iff (!rst_n) !link_hold && !context_hold)
  else $error("gr_obuf: scrub hold raised although reads are never back to back");

  a_held_covers_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    ob_free_q.valid |-> (held_count[ob_free_q.vc] >= count_t'(ob_free_q.count)))
  else $error("gr_obuf: ob_free reports more cells than are held for the VC");

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {ob_free.valid, rd_beat.valid, depth, head_valid, fl_busy, fence, drop.valid, mark.valid}
  ))
  else $error("gr_obuf: unknown control output");

  a_rd_beat_known :
  assert property (@(posedge clk) disable iff (!rst_n) rd_beat.valid |-> !$isunknown(
      {rd_beat.beat, rd_beat.sb}
  ))
  else $error("gr_obuf: read returned an unwritten cell");

endmodule
