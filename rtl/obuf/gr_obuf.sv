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
    // Unused, because cells carry no destination port.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic       [            PORT_W-1:0] port_index,
    /* verilator lint_on UNUSEDSIGNAL */
    input  cell_beat_t                          xb_in,
    output ob_free_t                            ob_free,
    output logic       [gr_pkg::GR_DEPTH_W-1:0] depth,
    output ob_head_t   [               VCS-1:0] head,
    input  ob_rd_t                              rd,
    output cell_beat_t                          rd_beat,
    output logic                                init_done,
    /* verilator lint_off UNUSEDSIGNAL */
    input  csr_cfg_t                            cfg,
    input  fl_cmd_t                             fl_cmd,
    /* verilator lint_on UNUSEDSIGNAL */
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
  localparam int unsigned DROP_QUEUE = VCS;  // poisoned packets wait here to be freed
  localparam int unsigned QUEUE_W = gr_pkg::gr_clog2(QUEUES);
  localparam int unsigned SB_W = $bits(cell_beat_t) - BEAT_W - 2;  // less valid, beat and data
  localparam int unsigned CELL_W = 2 * BEAT_W + SB_W;
  localparam int unsigned SUM_W = COUNT_W + 3;

  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [CELLS_W-1:0] cells_t;
  typedef logic [VC_W-1:0] vc_t;
  typedef logic [CONTEXT_W-1:0] context_t;
  typedef logic [QUEUE_W-1:0] queue_t;
  typedef logic [BEAT_W-1:0] data_t;
  typedef logic [SB_W-1:0] sb_bits_t;
  typedef logic [SUM_W-1:0] sum_t;

  typedef struct packed {
    cells_t                      cells;
    logic [gr_pkg::GR_LEN_W-1:0] bytes;
    vc_t                         vc;
  } info_t;

  typedef struct packed {
    addr_t pid;   // first cell of the packet
    info_t info;
  } desc_t;

  typedef struct packed {
    logic   poison;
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

  // INITIALIZATION WALK
  // Clears every reassembly context, one per cycle, before cells may arrive.
  context_t init_index_q;
  logic     init_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_index_q <= '0;
      init_done_q  <= 1'b0;
    end else if (!init_done_q) begin
      init_index_q <= init_index_q + 1'b1;
      if (init_index_q == context_t'(CONTEXTS - 1)) begin
        init_done_q <= 1'b1;
      end
    end
  end

  assign init_done = init_done_q;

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

  // FREE LIST
  logic   alloc_valid;
  addr_t  alloc_addr;
  count_t free_count;
  logic   release_valid_q;
  addr_t  release_addr_q;
  vc_t    release_vc_q;

  gr_obuf_free #(
      .CFG(CFG)
  ) u_free (
      .clk          (clk),
      .rst_n        (rst_n),
      .alloc_valid  (alloc_valid),
      .alloc_addr   (alloc_addr),
      .take         (arrive1),
      .release_valid(release_valid_q),
      .release_addr (release_addr_q),
      .free_count   (free_count)
  );

  // REASSEMBLY CONTEXTS
  context_entry_t context_old;
  context_entry_t context_new;
  context_entry_t context_wdata;
  logic           context_wr;
  context_t       context_waddr;

  always_comb begin
    context_new.poison = arrival_sb.poison;
    context_new.count  = cells_t'(1);
    context_new.head   = alloc_addr;
    context_new.tail   = alloc_addr;
    if (!arrival_sb.first) begin
      context_new.poison = arrival_sb.poison | context_old.poison;
      context_new.count  = context_old.count + 1'b1;
      context_new.head   = context_old.head;
    end
  end

  always_comb begin
    context_wr    = !init_done_q || arrive1;
    context_waddr = init_done_q ? context_index_q : init_index_q;
    context_wdata = context_new;
    if (!init_done_q || arrival_sb.last) begin
      context_wdata = '0;
    end
  end

  gr_ram_1r1w #(
      .DEPTH(CONTEXTS),
      .WIDTH($bits(context_entry_t))
  ) u_context_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (context_wr),
      .wr_addr(context_waddr),
      .wr_data(context_wdata),
      .rd_en  (arrive0),
      .rd_addr(context_index),
      .rd_data(context_old)
  );

  // LINK RAM
  // Written once per arriving cell that has a predecessor. Read by the egress
  // path, and by the drop walker in cycles without a rd.
  logic  link_wr;
  logic  link_rd;
  addr_t link_raddr;
  addr_t link_rdata;

  assign link_wr = arrive1 && !arrival_sb.first;

  gr_ram_1r1w #(
      .DEPTH(CELLS),
      .WIDTH(ADDR_W)
  ) u_link_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (link_wr),
      .wr_addr(context_old.tail),
      .wr_data(alloc_addr),
      .rd_en  (link_rd),
      .rd_addr(link_raddr),
      .rd_data(link_rdata)
  );

  // SPLICE STAGE
  // A whole packet joins its VC queue, or the drop queue if any cell was poisoned.
  logic   splice_valid_q;
  queue_t splice_queue_q;
  desc_t  splice_desc_q;
  logic   drop_pulse;  // one per poisoned packet, for the statistics counters

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      splice_valid_q <= 1'b0;
    end else begin
      splice_valid_q <= arrive1 && arrival_sb.last;
    end
  end

  always_ff @(posedge clk) begin
    if (arrive1 && arrival_sb.last) begin
      splice_queue_q <= context_new.poison ? queue_t'(DROP_QUEUE) : queue_t'(arrival_sb.vc);
      splice_desc_q.pid <= context_new.head;
      splice_desc_q.info.cells <= context_new.count;
      splice_desc_q.info.bytes <= arrival_sb.pkt_bytes;
      splice_desc_q.info.vc <= arrival_sb.vc;
    end
  end

  assign drop_pulse = splice_valid_q && (splice_queue_q == queue_t'(DROP_QUEUE));

  // PACKET QUEUES
  logic  [QUEUES-1:0] pop;
  logic  [QUEUES-1:0] head_valid;
  desc_t [QUEUES-1:0] head_desc;
  /* verilator lint_off UNUSEDSIGNAL */
  // The drop queue is never shown on head, so its landing bit is not read.
  logic  [QUEUES-1:0] landing;
  /* verilator lint_on UNUSEDSIGNAL */
  logic  [   VCS-1:0] shown_valid;
  desc_t [   VCS-1:0] shown_desc;

  gr_obuf_queues #(
      .CFG   (CFG),
      .info_t(info_t),
      .desc_t(desc_t),
      .QUEUES(QUEUES)
  ) u_queues (
      .clk         (clk),
      .rst_n       (rst_n),
      .splice_valid(splice_valid_q),
      .splice_queue(splice_queue_q),
      .splice_desc (splice_desc_q),
      .pop         (pop),
      .head_valid  (head_valid),
      .head_desc   (head_desc),
      .landing     (landing)
  );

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
  // A rd with nothing started on its VC starts the head packet. The cell's
  // address comes from flops, so its link is read in the rd cycle and the
  // cell itself one cycle later.
  cells_t [VCS-1:0] read_left_q;  // cells of the started packet not yet read
  addr_t  [VCS-1:0] read_ptr_q;
  logic   [VCS-1:0] rd_select;
  logic             read_started;
  addr_t            read_addr;
  cells_t           read_left_next;
  logic             link_for_read_q;
  logic   [VCS-1:0] link_select_q;

  // The VC's state is picked by one-hot AND-OR so no index reads past the last VC.
  always_comb begin
    cells_t left;
    addr_t  pointer;
    desc_t  first;
    left    = '0;
    pointer = '0;
    first   = '0;
    for (int vc = 0; vc < VCS; vc++) begin
      rd_select[vc] = rd.valid && (rd.vc == vc_t'(vc));
      if (rd_select[vc]) begin
        left |= read_left_q[vc];
        pointer |= read_ptr_q[vc];
        first |= shown_desc[vc];
      end
    end
    read_started   = (left != '0);
    read_addr      = pointer;
    read_left_next = left - 1'b1;
    if (!read_started) begin
      read_addr      = first.pid;
      read_left_next = first.info.cells - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_left_q     <= '0;
      read_ptr_q      <= '0;
      link_for_read_q <= 1'b0;
      link_select_q   <= '0;
    end else begin
      link_for_read_q <= rd.valid && (read_left_next != '0);
      link_select_q   <= rd_select;
      for (int vc = 0; vc < VCS; vc++) begin
        if (rd_select[vc]) begin
          read_left_q[vc] <= read_left_next;
        end
        if (link_for_read_q && link_select_q[vc]) begin
          read_ptr_q[vc] <= link_rdata;
        end
      end
    end
  end

  // DROP WALKER
  // Frees the cells of poisoned packets one per cycle, following their links.
  logic   walk_active_q;
  logic   walk_from_link_q;   // walk pointer is on the link RAM output this cycle
  addr_t  walk_ptr_q;
  cells_t walk_left_q;
  vc_t    walk_vc_q;
  addr_t  walk_ptr;
  logic   walk_step;
  logic   walk_last;
  logic   walk_start;

  assign walk_ptr   = walk_from_link_q ? link_rdata : walk_ptr_q;
  assign walk_step  = walk_active_q && !rd.valid;
  assign walk_last  = walk_step && (walk_left_q == cells_t'(1));
  assign walk_start = head_valid[DROP_QUEUE] && (!walk_active_q || walk_last);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_active_q    <= 1'b0;
      walk_from_link_q <= 1'b0;
      walk_ptr_q       <= '0;
      walk_left_q      <= '0;
      walk_vc_q        <= '0;
    end else begin
      walk_from_link_q <= walk_step && !walk_last;
      if (walk_start) begin
        walk_active_q <= 1'b1;
        walk_ptr_q    <= head_desc[DROP_QUEUE].pid;
        walk_left_q   <= head_desc[DROP_QUEUE].info.cells;
        walk_vc_q     <= head_desc[DROP_QUEUE].info.vc;
      end else begin
        if (walk_last) begin
          walk_active_q <= 1'b0;
        end
        if (walk_step) begin
          walk_left_q <= walk_left_q - 1'b1;
        end
        // A rd took the link port, so hold the pointer the walker just fetched.
        if (walk_from_link_q && !walk_step) begin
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

  assign link_rd    = rd.valid ? (read_left_next != '0) : (walk_step && !walk_last);
  assign link_raddr = rd.valid ? read_addr : walk_ptr;

  // CELL RELEASE
  // At most one cell a cycle goes back to the free list and to the scheduler.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_valid_q <= 1'b0;
      release_addr_q  <= '0;
      release_vc_q    <= '0;
    end else begin
      release_valid_q <= rd.valid || walk_step;
      if (rd.valid) begin
        release_addr_q <= read_addr;
        release_vc_q   <= rd.vc;
      end else if (walk_step) begin
        release_addr_q <= walk_ptr;
        release_vc_q   <= walk_vc_q;
      end
    end
  end

  always_comb begin
    ob_free       = '0;
    ob_free.valid = release_valid_q;
    ob_free.vc    = release_vc_q;
    ob_free.count = release_valid_q ? cells_t'(1) : '0;
  end

  // CELL RAM
  // One write and one read per slot. Reads have a fixed slot one cycle after
  // rd, the assembled cell waits in pend_q for the next cycle without a read.
  // rd is never on two consecutive cycles, so a cell waits at most one cycle.
  logic       pend_valid_q;
  addr_t      pend_addr_q;
  cell_word_t pend_q;
  logic       cell_read_q;
  addr_t      cell_read_addr_q;
  logic       cell_write;
  cell_word_t cell_rdata;

  assign cell_write = pend_valid_q && !cell_read_q;

  always_ff @(posedge clk) begin
    if (arrive1) begin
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
      cell_read_q <= rd.valid;
      if (arrive1) begin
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
      .rdata (cell_rdata)
  );

  // READ DATA
  // Beat 0 leaves from the RAM output two cycles after the read, beat 1 the
  // cycle after. The RAM output holds because the next read is two cycles on.
  logic     beat0_due_q;
  logic     beat1_due_q;
  logic     out_valid_q;
  logic     out_beat_q;
  data_t    out_data_q;
  sb_bits_t out_sb_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat0_due_q <= 1'b0;
      beat1_due_q <= 1'b0;
      out_valid_q <= 1'b0;
      out_beat_q  <= 1'b0;
    end else begin
      beat0_due_q <= cell_read_q;
      beat1_due_q <= beat0_due_q;
      out_valid_q <= beat0_due_q || beat1_due_q;
      out_beat_q  <= beat1_due_q;
    end
  end

  always_ff @(posedge clk) begin
    if (beat0_due_q) begin
      out_data_q <= cell_rdata.beat0;
      out_sb_q   <= cell_rdata.sb;
    end else if (beat1_due_q) begin
      out_data_q <= cell_rdata.beat1;
    end
  end

  // ECN marking is not built yet, so every cell leaves unmarked.
  always_comb begin
    rd_beat         = '0;
    rd_beat.valid   = out_valid_q;
    rd_beat.beat    = out_beat_q;
    rd_beat.data    = out_data_q;
    rd_beat.sb      = out_sb_q;
    rd_beat.sb.mark = 1'b0;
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

  // OCCUPANCY COUNTERS
  // Kept for the invariant only. Every cell is in exactly one of them.
  count_t reassembly_count_q;
  count_t queued_count_q;
  count_t dropping_count_q;
  count_t splice_cells;

  assign splice_cells = splice_valid_q ? count_t'(splice_desc_q.info.cells) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reassembly_count_q <= '0;
      queued_count_q     <= '0;
      dropping_count_q   <= '0;
    end else begin
      reassembly_count_q <= reassembly_count_q + count_t'(arrive1) - splice_cells;
      queued_count_q <= queued_count_q + (drop_pulse ? '0 : splice_cells) - count_t'(rd.valid);
      dropping_count_q <= dropping_count_q + (drop_pulse ? splice_cells : '0) - count_t'(walk_step);
    end
  end

  // ECN, FENCES, FLUSH AND STATISTICS
  // Tied off until these features land.
  assign fl_busy = 1'b0;
  assign fence   = '0;
  assign drop    = '0;
  assign mark    = '0;
  assign ecc     = '0;

  // ASSERTIONS
  a_invariant :
  assert property (@(posedge clk) disable iff (!rst_n)
    sum_t'(free_count) + sum_t'(reassembly_count_q) + sum_t'(queued_count_q)
      + sum_t'(dropping_count_q) + sum_t'(release_valid_q) == sum_t'(CELLS))
  else $error("gr_obuf: free + queued + reassembly + releasing != capacity");

  a_init_first :
  assert property (@(posedge clk) disable iff (!rst_n) xb_in.valid |-> init_done_q)
  else $error("gr_obuf: cell before initialization ended");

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
  assert property (@(posedge clk) disable iff (!rst_n) arrive1 |-> alloc_valid)
  else $error("gr_obuf: no free cell for an admitted arrival");

  a_first_matches_context :
  assert property (@(posedge clk) disable iff (!rst_n)
    arrive1 |-> (arrival_sb.first == (context_old.count == '0)))
  else $error("gr_obuf: first flag disagrees with the reassembly context");

  a_last_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    (arrive1 && arrival_sb.last) |-> (context_new.count == arrival_sb.pkt_cells))
  else $error("gr_obuf: packet cell count disagrees with its sideband");

  a_context_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    (arrive1 && !arrival_sb.first) |-> (context_old.count < cells_t'(CFG.max_pkt_cells)))
  else $error("gr_obuf: reassembly longer than the largest packet");

  a_pend_written :
  assert property (@(posedge clk) disable iff (!rst_n) (arrive1 && pend_valid_q) |-> cell_write)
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

  a_read_link_known :
  assert property (@(posedge clk) disable iff (!rst_n) link_for_read_q |-> !$isunknown(link_rdata))
  else $error("gr_obuf: unwritten link followed by a read");

  a_walk_link_known :
  assert property (@(posedge clk) disable iff (!rst_n) walk_from_link_q |-> !$isunknown(link_rdata))
  else $error("gr_obuf: unwritten link followed by the drop walker");

  a_free_once :
  assert property (@(posedge clk) disable iff (!rst_n) !(rd.valid && walk_step))
  else $error("gr_obuf: two cells released in one cycle");

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {ob_free.valid, rd_beat.valid, depth, head_valid}
  ))
  else $error("gr_obuf: unknown control output");

  a_rd_beat_known :
  assert property (@(posedge clk) disable iff (!rst_n) rd_beat.valid |-> !$isunknown(
      {rd_beat.beat, rd_beat.sb}
  ))
  else $error("gr_obuf: read returned an unwritten cell");

endmodule
