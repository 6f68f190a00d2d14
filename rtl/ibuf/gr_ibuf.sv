// Input buffer of one input port, holding cells in virtual output queues.
module gr_ibuf #(
    parameter gr_pkg::gr_cfg_t CFG = gr_pkg::GR_CFG_FULL,
    parameter type ib_cell_t = logic,
    parameter type ib_pkt_t = logic,
    parameter type crd_t = logic,
    parameter type ann_t = logic,
    parameter type deq_t = logic,
    parameter type cell_beat_t = logic,
    parameter type csr_cfg_t = logic,
    parameter type drop_t = logic,
    parameter type st_pkt_t = logic,
    parameter type ecc_evt_t = logic,
    parameter type fl_cmd_t = logic,
    localparam int unsigned PORT_W = gr_pkg::gr_port_w(CFG)
) (
    input  logic                                                clk,
    input  logic                                                rst_n,
    input  logic       [   PORT_W-1:0]                          port_index,
    input  logic                                                crd_enable,
    output crd_t                                                crd_grant,
    input  ib_cell_t                                            ib_cell,
    input  ib_pkt_t                                             ib_pkt,
    output ann_t                                                ann,
    input  deq_t                                                deq,
    output cell_beat_t                                          xb_out,
    output logic                                                init_done,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the scrub, port enable and credit fields of the configuration are read here.
    input  csr_cfg_t                                            cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  crd_t                                                crd_release,
    input  logic       [CFG.ports-1:0][gr_pkg::gr_vcs(CFG)-1:0] ob_fence,
    input  fl_cmd_t                                             fl_cmd,
    output logic                                                fl_busy,
    output drop_t                                               drop,
    output st_pkt_t                                             rx_pkt,
    output ecc_evt_t                                            ecc,
    output logic                                                fenced,
    output logic                                                fence_raised
);

  import gr_pkg::*;

  localparam int unsigned VCS = gr_vcs(CFG);
  localparam int unsigned VC_IDX_W = gr_clog2(VCS);
  localparam int unsigned VOQ_W = gr_voq_w(CFG);
  localparam int unsigned ADDR_W = gr_ibuf_addr_w(CFG);
  localparam int unsigned COUNT_W = gr_ibuf_count_w(CFG);
  localparam int unsigned CELLS_W = gr_cells_w(CFG);
  localparam int unsigned CELL_BITS = gr_cell_bits(CFG);
  localparam int unsigned VC_W = GR_VC_W;
  localparam int unsigned PORTS = CFG.ports;
  localparam int unsigned HEAD_W = PORT_W + VC_IDX_W;

  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [VOQ_W-1:0] voq_t;
  typedef logic [HEAD_W-1:0] head_index_t;
  typedef logic [CELLS_W-1:0] cells_t;
  typedef logic [CELL_BITS-1:0] cell_data_t;
  typedef logic [PORT_W-1:0] port_index_t;
  typedef logic [VC_IDX_W-1:0] vc_index_t;
  typedef logic [VC_W-1:0] vc_num_t;
  typedef logic [PORTS-1:0][VCS-1:0] voq_flags_t;  // one bit per VOQ, by port and VC
  typedef logic [$clog2(CFG.ann_depth+1)-1:0] ann_count_t;

  // Packet descriptor, indexed by the first cell address
  typedef struct packed {
    cells_t                cells;
    logic [GR_LEN_W-1:0]   bytes;
    logic                  nonmin;
    logic [GR_GROUP_W-1:0] inter_group;
    addr_t                 last;
  } desc_t;

  // VOQ head: the cell, whether it ends its packet, its position there, its arrival
  // VC and the first cell of its packet, which a flush must free when the packet
  // has started
  typedef struct packed {
    addr_t           addr;
    logic            last;
    cells_t          index;  // position in its packet
    logic [VC_W-1:0] in_vc;
    addr_t           first;
  } head_t;

  // Link word, with the next cell address in the low bits. The packet fields are
  // written only where one packet meets the next.
  typedef struct packed {
    addr_t           pkt_last;
    cells_t          pkt_cells;
    logic [VC_W-1:0] next_in_vc;
    logic            next_last;
    addr_t           next;
  } link_word_t;

  // SLOT PHASE
  logic phase_q;
  logic slot_start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= 1'b0;
    end else begin
      phase_q <= !phase_q;
    end
  end

  assign slot_start = !phase_q;

  // RAM PORTS
  logic              cell_enable;
  logic              cell_write;
  addr_t             cell_addr;
  cell_data_t        cell_wdata;
  cell_data_t        cell_ram_rdata;
  /* verilator lint_off UNUSEDSIGNAL */
  // The packet position of the head word is used inside the dequeue only.
  head_t             head_rd_data;
  /* verilator lint_on UNUSEDSIGNAL */
  addr_t             tail_rd_data;

  logic              link_wr_en;
  addr_t             link_wr_addr;
  link_word_t        link_wr_data;
  logic              link_rd_en;
  addr_t             link_rd_addr;
  link_word_t        link_rd_data;

  // Read errors, {uncorrectable, corrected}, and scrubber state
  logic        [1:0] cell_err;
  logic        [1:0] head_err;
  logic        [1:0] head_scrub_err;
  logic              head_hold;
  logic              head_ready;
  logic        [1:0] tail_err;
  logic        [1:0] tail_scrub_err;
  logic              tail_wait;
  logic              tail_ready;
  logic        [1:0] link_err;
  logic        [1:0] link_scrub_err;
  logic              link_hold;
  logic              link_ready;
  logic        [1:0] desc_err;

  // Requests from the announce pipeline
  logic              ann_tail_rd_en;
  voq_t              ann_tail_rd_addr;
  logic              ann_link_rd_en;
  addr_t             ann_link_rd_addr;

  // Flush and fences
  logic              reinit;
  logic              discard;
  logic              own_command;
  port_index_t       flush_port;
  logic              mask_valid;
  port_index_t       mask_port;
  logic              flush_pick_hold;
  logic              flush_tail_slot;
  logic              flush_tail_rd_en;
  logic              flush_head_rd_en;
  logic              flush_link_rd_en;
  addr_t             flush_link_rd_addr;
  voq_t              flush_voq;
  vc_index_t         flush_vc;
  logic              flush_voq_busy;
  logic              flush_clear;
  logic              flush_drop_valid;
  vc_num_t           flush_drop_in_vc;
  logic              drain_done;
  voq_flags_t        voq_fence;
  voq_flags_t        voq_filler;
  logic              flush_fenced;
  logic              ann_ptr_corr;
  logic              ann_ptr_uncorr;
  logic              ann_ptr_ready;

  // Cells of fenced VOQs counted out of use
  logic              flush_query;
  logic              flush_wait;
  logic              flushed;
  vc_num_t           flushed_vc;
  logic              flush_lost;
  logic              scan_hold;
  logic              scan_stuck;
  port_index_t       scan_port;
  vc_index_t         scan_vc;
  logic        [1:0] count_err;
  logic              count_ready;

  // Uncorrectable pointer and cell words, each in the cycle its read data arrives. The
  // link read by the last cell of a VOQ is not used, so a lost word there is only counted.
  logic              head_lost;
  logic              link_lost_deq;
  logic              tail_lost_link;
  ann_count_t        filler_announced;
  logic              filler_read;

  // Dequeue stages seen by the shared RAMs, the announce state and the free list
  logic              deq1_valid;
  logic              deq1_read;
  voq_t              deq1_voq;
  head_index_t       deq1_head_index;
  logic              deq2_valid;
  voq_t              deq2_voq;
  head_index_t       deq2_head_index;
  addr_t             deq2_addr;
  addr_t             deq2_first;
  logic              deq2_last;
  vc_num_t           deq2_in_vc;
  voq_t              deq3_voq;
  logic              deq_remain;
  logic              release_valid;
  logic              defer_valid;


  // ENQUEUE
  logic              hold_valid;
  logic              write_go;
  logic              alloc_valid;
  addr_t             alloc_addr;
  logic              alloc_take;
  logic              rec_go;
  logic              rec_read;
  voq_t              rec_voq;
  logic              rec_drop;
  cells_t            rec_cells;
  cells_t            rec_skipped;
  vc_num_t           rec_in_vc;
  logic              enq_idle;
  logic              link_valid;
  voq_t              link_voq;
  head_index_t       link_head_index;
  head_index_t       rec_index;
  vc_num_t           link_in_vc;
  addr_t             link_first;
  addr_t             link_last;
  desc_t             link_desc;
  logic              link_empty;

  gr_ibuf_enq #(
      .CFG        (CFG),
      .ib_cell_t  (ib_cell_t),
      .ib_pkt_t   (ib_pkt_t),
      .desc_t     (desc_t),
      .link_word_t(link_word_t),
      .drop_t     (drop_t),
      .st_pkt_t   (st_pkt_t)
  ) u_enq (
      .clk             (clk),
      .rst_n           (rst_n),
      .slot_start      (slot_start),
      .reinit          (reinit),
      .discard         (discard),
      .ib_cell         (ib_cell),
      .ib_pkt          (ib_pkt),
      .port_en         (cfg.port_en),
      .ob_fence        (ob_fence),
      .voq_fence       (voq_fence),
      .mask_valid      (mask_valid),
      .mask_port       (mask_port),
      .own_command     (own_command),
      .rec_wait        (flush_tail_slot || scan_hold),
      .link_empty      (link_empty),
      .link_wr_en      (link_wr_en),
      .link_wr_addr    (link_wr_addr),
      .link_wr_data    (link_wr_data),
      .link_tail_lost  (tail_lost_link),
      .scrub_enable    (cfg.scrub_enable),
      .scrub_interval  (cfg.scrub_interval),
      .ann_tail_rd_en  (ann_tail_rd_en),
      .ann_tail_rd_addr(ann_tail_rd_addr),
      .flush_tail_rd_en(flush_tail_rd_en),
      .flush_voq       (flush_voq),
      .tail_rd_data    (tail_rd_data),
      .tail_err        (tail_err),
      .tail_scrub_err  (tail_scrub_err),
      .tail_wait       (tail_wait),
      .tail_ready      (tail_ready),
      .alloc_valid     (alloc_valid),
      .alloc_addr      (alloc_addr),
      .hold_valid      (hold_valid),
      .write_go        (write_go),
      .alloc_take      (alloc_take),
      .deq_read        (deq1_read),
      .deq_addr        (head_rd_data.addr),
      .cell_enable     (cell_enable),
      .cell_write      (cell_write),
      .cell_addr       (cell_addr),
      .cell_wdata      (cell_wdata),
      .rec_go          (rec_go),
      .rec_read        (rec_read),
      .rec_voq         (rec_voq),
      .rec_index       (rec_index),
      .rec_drop        (rec_drop),
      .rec_cells       (rec_cells),
      .rec_skipped     (rec_skipped),
      .rec_in_vc       (rec_in_vc),
      .flush_drop_valid(flush_drop_valid),
      .flush_drop_in_vc(flush_drop_in_vc),
      .drop            (drop),
      .rx_pkt          (rx_pkt),
      .idle            (enq_idle),
      .link_valid      (link_valid),
      .link_voq        (link_voq),
      .link_head_index (link_head_index),
      .link_in_vc      (link_in_vc),
      .link_first      (link_first),
      .link_last       (link_last),
      .link_desc       (link_desc)
  );

  // DEQUEUE
  gr_ibuf_deq #(
      .CFG        (CFG),
      .deq_t      (deq_t),
      .cell_beat_t(cell_beat_t),
      .head_t     (head_t),
      .link_word_t(link_word_t),
      .desc_t     (desc_t)
  ) u_deq (
      .clk               (clk),
      .rst_n             (rst_n),
      .slot_start        (slot_start),
      .reinit            (reinit),
      .port_index        (port_index),
      .deq               (deq),
      .voq_filler        (voq_filler),
      .scrub_enable      (cfg.scrub_enable),
      .scrub_interval    (cfg.scrub_interval),
      .flush_head_rd_en  (flush_head_rd_en),
      .flush_head_index  ({flush_port, flush_vc}),
      .link_valid        (link_valid),
      .link_empty        (link_empty),
      .link_head_index   (link_head_index),
      .link_in_vc        (link_in_vc),
      .link_first        (link_first),
      .link_desc         (link_desc),
      .deq1_valid        (deq1_valid),
      .deq1_read         (deq1_read),
      .deq1_voq          (deq1_voq),
      .deq1_head_index   (deq1_head_index),
      .head_lost         (head_lost),
      .deq2_valid        (deq2_valid),
      .deq2_voq          (deq2_voq),
      .deq2_head_index   (deq2_head_index),
      .deq2_addr         (deq2_addr),
      .deq2_first        (deq2_first),
      .deq2_last         (deq2_last),
      .deq2_in_vc        (deq2_in_vc),
      .remain            (deq_remain),
      .link_lost         (link_lost_deq),
      .release_valid     (release_valid),
      .defer_valid       (defer_valid),
      .deq3_voq          (deq3_voq),
      .filler_announced  (filler_announced),
      .filler_read       (filler_read),
      .ann_link_rd_en    (ann_link_rd_en),
      .ann_link_rd_addr  (ann_link_rd_addr),
      .flush_link_rd_en  (flush_link_rd_en),
      .flush_link_rd_addr(flush_link_rd_addr),
      .link_rd_en        (link_rd_en),
      .link_rd_addr      (link_rd_addr),
      .head_rd_data      (head_rd_data),
      .head_err          (head_err),
      .head_scrub_err    (head_scrub_err),
      .head_hold         (head_hold),
      .head_ready        (head_ready),
      .desc_err          (desc_err),
      .cell_rd_data      (cell_ram_rdata),
      .cell_uncorr       (cell_err[1]),
      .link_rd_data      (link_rd_data),
      .link_uncorr       (link_err[1]),
      .xb_out            (xb_out)
  );

  // CELL AND LINK RAMS
  // The dequeue reads the link RAM in the second cycle of a slot at a fixed latency,
  // so its scrubber runs only in the first.
  gr_ram_sp #(
      .DEPTH      (CFG.ibuf_cells),
      .WIDTH      (CELL_BITS),
      .ARRAY_STAGE(1'b1)
  ) u_cell_ram (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(cell_enable),
      .write (cell_write),
      .addr  (cell_addr),
      .wdata (cell_wdata),
      .rdata (cell_ram_rdata),
      .rd_err(cell_err)
  );

  gr_ram_1r1w #(
      .DEPTH(CFG.ibuf_cells),
      .WIDTH($bits(link_word_t)),
      .SCRUB(1'b1)
  ) u_link_ram (
      .clk           (clk),
      .rst_n         (rst_n),
      .wr_en         (link_wr_en),
      .wr_addr       (link_wr_addr),
      .wr_data       (link_wr_data),
      .rd_en         (link_rd_en),
      .rd_addr       (link_rd_addr),
      .rd_data       (link_rd_data),
      .rd_err        (link_err),
      .scrub_en      (cfg.scrub_enable && slot_start),
      .scrub_interval(cfg.scrub_interval),
      .scrub_err     (link_scrub_err),
      .scrub_hold    (link_hold),
      .init_done     (link_ready)
  );

  // ANNOUNCE
  logic link_gap;

  gr_ibuf_announce #(
      .CFG  (CFG),
      .ann_t(ann_t)
  ) u_announce (
      .clk                 (clk),
      .rst_n               (rst_n),
      .slot_start          (slot_start),
      .reinit              (reinit),
      .block               (reinit || own_command),
      .mask_valid          (mask_valid),
      .mask_port           (mask_port),
      .pick_hold           (flush_pick_hold),
      .link_read           (link_rd_en),
      .link_gap            (link_gap),
      .query_voq           (flush_voq),
      .query_busy          (flush_voq_busy),
      .query_fenced        (flush_fenced),
      .scan_port           (scan_port),
      .scan_vc             (scan_vc),
      .scan_stuck          (scan_stuck),
      .clear_valid         (flush_clear),
      .clear_voq           (flush_voq),
      .clear_port          (flush_port),
      .clear_vc            (flush_vc),
      .head_lost           (head_lost),
      .head_lost_index     (deq1_head_index),
      .deq_link_lost       (link_lost_deq),
      .deq_link_lost_index (deq2_head_index),
      .link_tail_lost      (tail_lost_link),
      .link_tail_lost_index(link_head_index),
      .fence               (voq_fence),
      .filler              (voq_filler),
      .fenced              (fenced),
      .fence_raised        (fence_raised),
      .tail_hold           (tail_wait),
      .link_taken          (filler_read),
      .count_voq           (deq3_voq),
      .count               (filler_announced),
      .tail_uncorr         (tail_err[1]),
      .link_uncorr         (link_err[1]),
      .scrub_en            (cfg.scrub_enable),
      .scrub_interval      (cfg.scrub_interval),
      .ptr_corr            (ann_ptr_corr),
      .ptr_uncorr          (ann_ptr_uncorr),
      .ptr_ready           (ann_ptr_ready),
      .rec_index           (rec_index),
      .link_valid          (link_valid),
      .link_voq            (link_voq),
      .link_cells          (link_desc.cells),
      .link_last           (link_last),
      .link_empty          (link_empty),
      .deq_valid           (deq1_read),
      .deq_voq             (deq1_voq),
      .deq_last            (head_rd_data.last),
      .remain_voq          (deq2_voq),
      .remain_last         (deq2_last),
      .remain              (deq_remain),
      .tail_rd_en          (ann_tail_rd_en),
      .tail_rd_addr        (ann_tail_rd_addr),
      .tail_rd_data        (tail_rd_data),
      .link_rd_en          (ann_link_rd_en),
      .link_rd_addr        (ann_link_rd_addr),
      .link_next_cells     (link_rd_data.pkt_cells),
      .link_next_last      (link_rd_data.pkt_last),
      .ann                 (ann)
  );

  // FREE LIST
  logic [        1:0] free_mem_corr;
  logic [        1:0] free_mem_uncorr;
  logic               lost_free;
  logic               lost_dropped;
  logic [   VC_W-1:0] lost_dropped_in_vc;
  logic               free_rams_ready;
  logic               recycle_dropped;
  logic               free_recycle_valid;
  logic [   VC_W-1:0] free_recycle_in_vc;
  logic [COUNT_W-1:0] free_cells;
  logic [COUNT_W-1:0] unwritten_cells;

  gr_ibuf_free #(
      .CFG(CFG)
  ) u_free (
      .clk            (clk),
      .rst_n          (rst_n),
      .slot_start     (slot_start),
      .port_index     (port_index),
      .cmd_valid      (fl_cmd.valid),
      .cmd_port       (fl_cmd.port),
      .busy           (fl_busy),
      .reinit         (reinit),
      .discard        (discard),
      .drain_done     (drain_done),
      .own_command    (own_command),
      .mask_valid     (mask_valid),
      .mask_port      (mask_port),
      .voq_port       (flush_port),
      .pick_hold      (flush_pick_hold),
      .tail_slot      (flush_tail_slot),
      .voq            (flush_voq),
      .voq_vc         (flush_vc),
      .voq_busy       (flush_voq_busy),
      .voq_fenced     (flush_fenced),
      .voq_wait       (flush_wait),
      .query          (flush_query),
      .clear_valid    (flush_clear),
      .tail_rd_en     (flush_tail_rd_en),
      .tail_rd_data   (tail_rd_data),
      .head_rd_en     (flush_head_rd_en),
      .head_addr      (head_rd_data.addr),
      .head_last      (head_rd_data.last),
      .head_in_vc     (head_rd_data.in_vc),
      .head_first     (head_rd_data.first),
      .link_rd_en     (flush_link_rd_en),
      .link_rd_addr   (flush_link_rd_addr),
      .link_next      (link_rd_data.next),
      .link_next_last (link_rd_data.next_last),
      .link_next_in_vc(link_rd_data.next_in_vc),
      .head_lost      (head_err[1]),
      .link_uncorr    (link_err[1]),
      .drop_valid     (flush_drop_valid),
      .drop_in_vc     (flush_drop_in_vc),
      .flushed        (flushed),
      .flushed_vc     (flushed_vc),
      .flush_lost     (flush_lost),
      .tail_ok        (!tail_wait),
      .head_ok        (1'b1),
      .link_ok        (!link_gap && !filler_read),
      .scrub_en       (cfg.scrub_enable),
      .scrub_interval (cfg.scrub_interval),
      .mem_corr       (free_mem_corr),
      .mem_uncorr     (free_mem_uncorr),
      .lost_free      (lost_free),
      .lost_dropped   (lost_dropped),
      .lost_dropped_vc(lost_dropped_in_vc),
      .rams_ready     (free_rams_ready),
      .alloc_valid    (alloc_valid),
      .alloc_addr     (alloc_addr),
      .alloc_go       (write_go),
      .alloc_take     (alloc_take),
      .unwritten_cells(unwritten_cells),
      .pkt_valid      (rec_go),
      .pkt_drop       (rec_drop),
      .pkt_cells      (rec_cells),
      .pkt_skipped    (rec_skipped),
      .pkt_in_vc      (rec_in_vc),
      .deq_ahead      (deq1_valid),
      .release_valid  (release_valid),
      .release_addr   (deq2_addr),
      .defer_valid    (defer_valid),
      .defer_addr     (deq2_first),
      .defer_in_vc    (deq2_in_vc),
      .recycle_valid  (free_recycle_valid),
      .recycle_dropped(recycle_dropped),
      .recycle_in_vc  (free_recycle_in_vc),
      .free_cells     (free_cells)
  );

  // CREDITS AND ACCOUNTING
  gr_ibuf_account #(
      .CFG      (CFG),
      .crd_t    (crd_t),
      .csr_cfg_t(csr_cfg_t)
  ) u_account (
      .clk                 (clk),
      .rst_n               (rst_n),
      .slot_start          (slot_start),
      .cfg                 (cfg),
      .crd_grant           (crd_grant),
      .crd_release         (crd_release),
      .reinit              (reinit),
      .discard             (discard),
      .enq_idle            (enq_idle),
      .crd_enable          (crd_enable),
      .take_valid          (ib_cell.valid),
      .take_in_vc          (ib_cell.in_vc),
      .release_valid       (release_valid),
      .release_in_vc       (deq2_in_vc),
      .link_valid          (link_valid),
      .link_cells          (link_desc.cells),
      .link_in_vc          (link_in_vc),
      .link_voq            (link_voq),
      .link_vc             (link_head_index[VC_IDX_W-1:0]),
      .link_empty          (link_empty),
      .free_recycle_valid  (free_recycle_valid),
      .free_recycle_dropped(recycle_dropped),
      .free_recycle_in_vc  (free_recycle_in_vc),
      .lost_free           (lost_free),
      .lost_dropped        (lost_dropped),
      .lost_dropped_in_vc  (lost_dropped_in_vc),
      .drain_done          (drain_done),
      .rec_read            (rec_read),
      .rec_voq             (rec_voq),
      .deq1_valid          (deq1_valid),
      .deq1_read           (deq1_read),
      .deq1_voq            (deq1_voq),
      .deq2_valid          (deq2_valid),
      .deq2_voq            (deq2_voq),
      .defer_valid         (defer_valid),
      .scan_port           (scan_port),
      .scan_vc             (scan_vc),
      .scan_stuck          (scan_stuck),
      .flush_query         (flush_query),
      .flush_fenced        (flush_fenced),
      .flushed             (flushed),
      .flushed_vc          (flushed_vc),
      .flush_lost          (flush_lost),
      .flush_wait          (flush_wait),
      .flush_vc            (flush_vc),
      .flush_voq           (flush_voq),
      .scan_hold           (scan_hold),
      .count_err           (count_err),
      .count_ready         (count_ready),
      .free_cells          (free_cells),
      .unwritten_cells     (unwritten_cells),
      .hold_valid          (hold_valid)
  );

  // MEMORY ERRORS
  // A dequeue's cell word and descriptor are decoded in the same cycle, so the
  // descriptor's flags are counted a cycle later, where no cell word is decoded.
  logic [1:0] desc_err_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ecc        <= '0;
      desc_err_q <= '0;
    end else begin
      desc_err_q <= desc_err;
      ecc.corr[GR_MEM_CELL] <= cell_err[0] || desc_err_q[0];
      ecc.uncorr[GR_MEM_CELL] <= cell_err[1] || desc_err_q[1];
      ecc.corr[GR_MEM_PTR] <= head_err[0] || head_scrub_err[0] || tail_err[0] || tail_scrub_err[0]
          || link_err[0] || link_scrub_err[0] || ann_ptr_corr || (|free_mem_corr) || count_err[0];
      ecc.uncorr[GR_MEM_PTR] <= head_err[1] || head_scrub_err[1] || tail_err[1]
          || tail_scrub_err[1] || link_err[1] || link_scrub_err[1] || ann_ptr_uncorr
          || (|free_mem_uncorr) || count_err[1];
    end
  end

  // Every pointer RAM is written with valid check bits before traffic starts.
  assign init_done = head_ready && tail_ready && link_ready && ann_ptr_ready && free_rams_ready
      && count_ready;

  // The head and link RAMs are scrubbed only in cycles their dequeue reads leave free.
  a_no_scrub_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !head_hold && !link_hold)
  else $error("gr_ibuf: a scrubber held the head or link RAM");

  a_init :
  assert property (@(posedge clk) disable iff (!rst_n)
    !init_done |-> !ib_cell.valid && !ib_pkt.valid && !deq.valid)
  else $error("gr_ibuf: traffic before init_done");

  a_quiet_reinit :
  assert property (@(posedge clk) disable iff (!rst_n)
    discard |-> !deq.valid && !ib_cell.valid && !deq1_valid && !deq2_valid)
  else $error("gr_ibuf: traffic during a reinit");

  a_cell_port :
  assert property (@(posedge clk) disable iff (!rst_n) !(write_go && deq1_valid))
  else $error("gr_ibuf: cell write and read in one cycle");

endmodule
