// Reassembly contexts of the output buffer, their flush and clear walks, and the splice stage.
module gr_obuf_context #(
    parameter gr_pkg::gr_cfg_t CFG = gr_pkg::GR_CFG_FULL,
    parameter type desc_t = logic,
    localparam int unsigned PORT_W = gr_pkg::gr_port_w(CFG),
    localparam int unsigned VCS = gr_pkg::gr_vcs(CFG),
    localparam int unsigned ADDR_W = gr_pkg::gr_obuf_addr_w(CFG),
    localparam int unsigned CELLS_W = gr_pkg::gr_cells_w(CFG),
    localparam int unsigned VC_W = gr_pkg::GR_VC_W,
    localparam int unsigned CONTEXT_W = gr_pkg::gr_clog2(CFG.ports * VCS),
    localparam int unsigned QUEUE_W = gr_pkg::gr_clog2(VCS + 1),
    localparam int unsigned LEN_W = gr_pkg::GR_LEN_W
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  reinit,
    input  logic                  flush_start,
    input  logic  [   PORT_W-1:0] flush_cmd_port,
    // ARRIVAL
    input  logic                  arrive0,
    input  logic  [CONTEXT_W-1:0] arrive0_index,
    input  logic                  arrive1,
    input  logic  [CONTEXT_W-1:0] arrival_index,
    input  logic                  arrival_first,
    input  logic                  arrival_last,
    input  logic                  arrival_poison,
    input  logic                  arrival_ect,
    input  logic  [  CELLS_W-1:0] arrival_pkt_cells,
    input  logic  [    LEN_W-1:0] arrival_pkt_bytes,
    input  logic  [     VC_W-1:0] arrival_vc,
    input  logic  [      VCS-1:0] arrival_select,
    input  logic  [   ADDR_W-1:0] alloc_addr,
    input  logic                  store,              // checked against the context only
    output logic  [   ADDR_W-1:0] context_tail,
    output logic                  packet_ect,
    output logic  [          1:0] context_err,
    output logic  [          1:0] packet_cells_err,   // cell count RAM
    output logic                  init_done,
    // WALKS
    output logic                  clear_walk,
    output logic                  write_pending,
    output logic                  flush_active,
    output logic                  flush_check,
    output logic  [   PORT_W-1:0] flush_port,
    output logic  [     VC_W-1:0] flush_vc,
    output logic                  flush_error,
    // SPLICE STAGE
    input  logic                  ecn_mark,
    input  logic  [      VCS-1:0] fence_next,
    output logic                  splice_valid,
    output logic  [  QUEUE_W-1:0] splice_queue,
    output desc_t                 splice_desc,
    output logic                  splice_poison,
    output logic                  splice_flush,
    output logic  [  CELLS_W-1:0] splice_total,       // cells the scheduler reserved for the packet
    output logic                  splice_fenced,      // the VC is fenced by the splice cycle
    output logic  [      VCS-1:0] splice_queued,      // the packet joins that VC queue
    output logic                  splice_dropped,     // fenced or sent to the drop queue
    output logic                  to_drop_queue
);

  localparam int unsigned CONTEXTS = CFG.ports * VCS;
  localparam int unsigned DROP_QUEUE = VCS;

  typedef logic [CONTEXT_W-1:0] context_t;
  typedef logic [CELLS_W-1:0] cells_t;
  typedef logic [PORT_W-1:0] port_t;
  typedef logic [VC_W-1:0] vc_t;
  typedef logic [QUEUE_W-1:0] queue_t;
  typedef logic [ADDR_W-1:0] addr_t;

  typedef struct packed {
    logic   poison;
    logic   ect;
    cells_t pkt_cells;
    cells_t count;
    addr_t  head;
    addr_t  tail;
  } context_entry_t;

  context_entry_t context_old;
  context_entry_t context_new;

  // CLEAR WALK
  // A reinitialization writes every context back to zero, one a cycle.
  logic           clear_walk_q;
  context_t       clear_index_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_walk_q  <= 1'b0;
      clear_index_q <= '0;
    end else if (reinit) begin
      clear_walk_q  <= 1'b1;
      clear_index_q <= '0;
    end else if (clear_walk_q) begin
      clear_index_q <= clear_index_q + 1'b1;
      if (clear_index_q == context_t'(CONTEXTS - 1)) begin
        clear_walk_q <= 1'b0;
      end
    end
  end

  // CONTEXT UPDATE
  logic           flush_read;
  logic           flush_check_q;
  context_t       flush_index;
  context_entry_t context_wdata;
  logic           context_wr;
  context_t       context_waddr;

  // Every cell carries its packet's cell count, which is taken from there, so
  // a word rewritten after a lost read still holds the right count.
  always_comb begin
    context_new.poison    = arrival_poison;
    context_new.ect       = arrival_ect;
    context_new.pkt_cells = arrival_pkt_cells;
    context_new.count     = cells_t'(1);
    context_new.head      = alloc_addr;
    context_new.tail      = alloc_addr;
    if (!arrival_first) begin
      context_new.poison = arrival_poison | context_old.poison;
      context_new.ect    = context_old.ect;
      context_new.count  = context_old.count + 1'b1;
      context_new.head   = context_old.head;
    end
  end

  always_comb begin
    context_wr    = clear_walk_q || arrive1 || flush_check_q;
    context_waddr = arrival_index;
    context_wdata = context_new;
    if (clear_walk_q) begin
      context_waddr = clear_index_q;
    end else if (flush_check_q) begin
      context_waddr = flush_index;
    end
    if (clear_walk_q || flush_check_q || arrival_last) begin
      context_wdata = '0;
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

  // CONTEXT RAM
  // The flush walk reads between arrival reads, which cannot wait, so this
  // RAM is not scrubbed. Every context in use is rewritten on each cell.
  logic       context_rd;
  logic       context_hold;
  logic [1:0] context_scrub_err;
  logic       context_init_done;

  assign context_rd = arrive0 || flush_read;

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
      .rd_addr       (arrive0 ? arrive0_index : flush_index),
      .rd_data       (context_old),
      .rd_err        (context_err),
      .scrub_en      (1'b0),
      .scrub_interval('0),
      .scrub_err     (context_scrub_err),
      .scrub_hold    (context_hold),
      .init_done     (context_init_done)
  );

  // PACKET CELL COUNT RAM
  // A second copy of the packet cell count, written with every context word
  // and read only by the flush walk. When the context word is lost there, this
  // copy tells an idle context from an open packet and gives the cells to
  // return for it.
  cells_t       packet_cells;
  logic   [1:0] cells_err;
  logic   [1:0] cells_scrub_err;
  logic         cells_hold;
  logic         cells_init_done;

  gr_ram_1r1w #(
      .DEPTH(CONTEXTS),
      .WIDTH(CELLS_W),
      .SCRUB(1'b0),
      .INIT (1'b1)
  ) u_cells_ram (
      .clk           (clk),
      .rst_n         (rst_n),
      .wr_en         (context_wr_q),
      .wr_addr       (context_waddr_q),
      .wr_data       (context_wdata_q.pkt_cells),
      .rd_en         (flush_read),
      .rd_addr       (flush_index),
      .rd_data       (packet_cells),
      .rd_err        (cells_err),
      .scrub_en      (1'b0),
      .scrub_interval('0),
      .scrub_err     (cells_scrub_err),
      .scrub_hold    (cells_hold),
      .init_done     (cells_init_done)
  );

  assign init_done        = context_init_done && cells_init_done;
  assign packet_cells_err = cells_err | cells_scrub_err | context_scrub_err;

  // FLUSH WALK
  // A flush of another port reads that input's contexts one by one, in cycles
  // without an arrival read, and sends each open packet to the drop queue.
  logic  flush_active_q;
  port_t flush_port_q;
  vc_t   flush_vc_q;

  assign flush_read  = flush_active_q && !flush_check_q && !arrive0;
  assign flush_index = context_t'(flush_port_q) * context_t'(VCS) + context_t'(flush_vc_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_active_q <= 1'b0;
      flush_check_q  <= 1'b0;
      flush_port_q   <= '0;
      flush_vc_q     <= '0;
    end else if (reinit) begin
      flush_active_q <= 1'b0;
      flush_check_q  <= 1'b0;
    end else begin
      flush_check_q <= flush_read;
      if (flush_start) begin
        flush_active_q <= 1'b1;
        flush_port_q   <= flush_cmd_port;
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

  assign context_tail  = context_old.tail;
  assign packet_ect    = context_new.ect;
  assign clear_walk    = clear_walk_q;
  assign write_pending = context_wr_q;
  assign flush_active  = flush_active_q;
  assign flush_check   = flush_check_q;
  assign flush_port    = flush_port_q;
  assign flush_vc      = flush_vc_q;

  // FLUSH DECISION
  // A context word lost here takes the packet cell count from its copy. An
  // idle context is then only counted. An open packet fences its VC and is
  // spliced as a fenced packet, so its reserved cells are reported less those
  // withheld by the fence, as for a flush on a fenced VC. With both words lost
  // nothing is known about the packet, and only the fence is set.
  cells_t flush_cells;
  logic   flush_known;
  logic   flush_open;
  logic   flush_lost;

  assign flush_cells = context_err[1] ? packet_cells : context_old.pkt_cells;
  assign flush_known = !(context_err[1] && cells_err[1]);
  assign flush_open  = flush_check_q && flush_known && (flush_cells != '0);
  assign flush_lost  = flush_open && context_err[1];
  assign flush_error = flush_check_q && context_err[1] && (cells_err[1] || (packet_cells != '0));

  // SPLICE STAGE
  // A whole packet joins its VC queue, or the drop queue if any cell was
  // poisoned or it was flushed. A packet whose VC is fenced by now is only
  // counted, because its cells were taken out of use with the fence.
  logic splice_valid_q;
  queue_t splice_queue_q;
  desc_t splice_desc_q;
  logic splice_poison_q;
  logic splice_flush_q;
  cells_t splice_total_q;
  logic splice_fenced_q;
  logic [VCS-1:0] splice_queued_q;
  logic splice_dropped_q;
  logic drop_pulse;  // one per packet spliced onto the drop queue
  logic splice_arrival;

  assign splice_arrival = arrive1 && arrival_last;

  // The VC queue a packet joins is also kept one-hot, and whether it is
  // dropped in a flag of its own, because both feed the fence drop counts.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      splice_valid_q   <= 1'b0;
      splice_queued_q  <= '0;
      splice_dropped_q <= 1'b0;
    end else begin
      splice_valid_q <= (splice_arrival || flush_open) && !reinit;
      splice_queued_q <= (splice_arrival && !context_new.poison && !reinit)
          ? arrival_select & ~fence_next : '0;
      splice_dropped_q <= !reinit && (flush_open || (splice_arrival
          && (context_new.poison || |(fence_next & arrival_select))));
    end
  end

  always_ff @(posedge clk) begin
    if (splice_arrival) begin
      splice_queue_q <= context_new.poison ? queue_t'(DROP_QUEUE) : queue_t'(arrival_vc);
      splice_desc_q.pid <= context_new.head;
      splice_desc_q.info.cells <= context_new.count;
      splice_desc_q.info.bytes <= arrival_pkt_bytes;
      splice_desc_q.info.vc <= arrival_vc;
      splice_desc_q.info.mark <= ecn_mark;
      splice_poison_q <= context_new.poison;
      splice_fenced_q <= |(fence_next & arrival_select);
      splice_flush_q <= 1'b0;
      splice_total_q <= arrival_pkt_cells;
    end else if (flush_open) begin
      splice_queue_q <= queue_t'(DROP_QUEUE);
      splice_desc_q.pid <= context_old.head;
      splice_desc_q.info.cells <= context_old.count;
      splice_desc_q.info.bytes <= '0;
      splice_desc_q.info.vc <= flush_vc_q;
      splice_desc_q.info.mark <= 1'b0;
      splice_poison_q <= context_old.poison;
      splice_fenced_q <= |(fence_next & (VCS'(1) << flush_vc_q));
      splice_flush_q <= 1'b1;
      splice_total_q <= flush_cells;
    end
  end

  assign drop_pulse = splice_valid_q && (splice_queue_q == queue_t'(DROP_QUEUE));

  assign splice_valid = splice_valid_q;
  assign splice_queue = splice_queue_q;
  assign splice_desc = splice_desc_q;
  assign splice_poison = splice_poison_q;
  assign splice_flush = splice_flush_q;
  assign splice_total = splice_total_q;
  assign splice_fenced = splice_valid_q && splice_fenced_q;
  assign to_drop_queue = drop_pulse && !splice_fenced;
  assign splice_queued = splice_queued_q;
  assign splice_dropped = splice_dropped_q;

  // ASSERTIONS
  a_first_matches_context :
  assert property (@(posedge clk) disable iff (!rst_n)
    store |-> (arrival_first == (context_old.count == '0)))
  else $error("gr_obuf_context: first flag disagrees with the reassembly context");

  a_last_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    (store && arrival_last) |-> (context_new.count == arrival_pkt_cells))
  else $error("gr_obuf_context: packet cell count disagrees with its sideband");

  a_context_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    (store && !arrival_first) |-> (context_old.count < cells_t'(CFG.max_pkt_cells)))
  else $error("gr_obuf_context: reassembly longer than the largest packet");

  a_queued_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n)
    splice_queued_q == (splice_valid_q && !splice_fenced_q && (splice_queue_q != queue_t'(DROP_QUEUE))
                        ? VCS'(1) << splice_desc_q.info.vc : '0))
  else $error("gr_obuf_context: one-hot splice queue disagrees with the splice register");

  a_dropped_copy :
  assert property (@(posedge clk) disable iff (!rst_n) splice_dropped_q == (splice_fenced || to_drop_queue))
  else $error("gr_obuf_context: splice drop flag disagrees with the splice register");

  a_cells_steady :
  assert property (@(posedge clk) disable iff (!rst_n)
    (store && !arrival_first) |-> (arrival_pkt_cells == context_old.pkt_cells))
  else $error("gr_obuf_context: packet cell count changed within a packet");

  a_lost_fenced :
  assert property (@(posedge clk) disable iff (!rst_n)
    (flush_lost && !reinit) |-> |(fence_next & (VCS'(1) << flush_vc_q)))
  else $error("gr_obuf_context: open packet of a lost context spliced on an unfenced VC");

  a_count_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
    (flush_check_q && !context_err[1] && !cells_err[1]) |-> (packet_cells == context_old.pkt_cells))
  else $error("gr_obuf_context: packet cell count copy disagrees with the context word");

  a_never_held :
  assert property (@(posedge clk) disable iff (!rst_n) !context_hold && !cells_hold)
  else $error("gr_obuf_context: scrub hold raised on an unscrubbed RAM");

  a_walks_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(clear_walk_q && flush_active_q))
  else $error("gr_obuf_context: flush walk during the clear walk");

endmodule
