// Input buffer free list, arrival log, and the release of dropped and flushed cells.
module gr_ibuf_free #(
    parameter gr_pkg::gr_cfg_t CFG = gr_pkg::GR_CFG_FULL,
    localparam int unsigned ADDR_W = gr_pkg::gr_ibuf_addr_w(CFG),
    localparam int unsigned COUNT_W = gr_pkg::gr_ibuf_count_w(CFG),
    localparam int unsigned CELLS_W = gr_pkg::gr_cells_w(CFG),
    localparam int unsigned VC_W = gr_pkg::GR_VC_W,
    localparam int unsigned PORT_W = gr_pkg::gr_port_w(CFG),
    localparam int unsigned VCS = gr_pkg::gr_vcs(CFG),
    localparam int unsigned VC_IDX_W = gr_pkg::gr_clog2(VCS),
    localparam int unsigned VOQ_W = gr_pkg::gr_voq_w(CFG)
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          slot_start,
    // Flush command. For the own port a one-cycle reinit pulse, then queued drop
    // jobs are discarded while the held cells are handed back outside.
    input  logic [            PORT_W-1:0] port_index,
    input  logic                          cmd_valid,
    input  logic [            PORT_W-1:0] cmd_port,
    output logic                          busy,
    output logic                          reinit,
    output logic                          discard,
    input  logic                          drain_done,
    // Another output: its VOQs are masked, then walked one after the other
    output logic                          own_command,
    output logic                          mask_valid,
    output logic [            PORT_W-1:0] mask_port,
    output logic [            PORT_W-1:0] voq_port,
    output logic                          pick_hold,
    output logic                          tail_slot,        // record intake held for the tail read
    output logic [             VOQ_W-1:0] voq,
    output logic [          VC_IDX_W-1:0] voq_vc,
    input  logic                          voq_busy,
    input  logic                          voq_fenced,
    input  logic                          voq_wait,         // cells of a fenced VOQ not yet counted
    output logic                          query,
    output logic                          clear_valid,
    output logic                          tail_rd_en,
    input  logic [            ADDR_W-1:0] tail_rd_data,
    output logic                          head_rd_en,
    input  logic [            ADDR_W-1:0] head_addr,
    input  logic                          head_last,
    input  logic [              VC_W-1:0] head_in_vc,
    input  logic [            ADDR_W-1:0] head_first,
    input  logic                          head_lost,        // uncorrectable head word
    output logic                          link_rd_en,
    output logic [            ADDR_W-1:0] link_rd_addr,
    input  logic [            ADDR_W-1:0] link_next,
    input  logic                          link_next_last,
    input  logic [              VC_W-1:0] link_next_in_vc,
    input  logic                          link_uncorr,      // uncorrectable link word
    output logic                          drop_valid,       // one per packet removed
    output logic [              VC_W-1:0] drop_in_vc,
    output logic                          flushed,          // cell freed by the flush walk
    output logic [              VC_W-1:0] flushed_vc,
    output logic                          flush_lost,       // flush walk stopped by a lost word
    input  logic                          tail_ok,          // tail and head RAMs free for the walk
    input  logic                          head_ok,
    input  logic                          link_ok,
    // Memory errors
    input  logic                          scrub_en,
    input  logic [gr_pkg::GR_SCRUB_W-1:0] scrub_interval,
    output logic [                   1:0] mem_corr,         // free list, arrival log
    output logic [                   1:0] mem_uncorr,
    output logic                          lost_free,        // free cell lost with its list entry
    output logic                          lost_dropped,     // dropped cell lost with its log entry
    output logic [              VC_W-1:0] lost_dropped_vc,
    output logic                          rams_ready,
    // Allocation, taken when a cell is written
    output logic                          alloc_valid,
    output logic [            ADDR_W-1:0] alloc_addr,
    input  logic                          alloc_go,         // cell write slot
    input  logic                          alloc_take,       // cell written at alloc_addr
    output logic [           COUNT_W-1:0] unwritten_cells,  // skipped cells not yet walked
    // Packet records in arrival order
    input  logic                          pkt_valid,
    input  logic                          pkt_drop,
    input  logic [           CELLS_W-1:0] pkt_cells,        // cells written
    input  logic [           CELLS_W-1:0] pkt_skipped,
    input  logic [              VC_W-1:0] pkt_in_vc,
    // Dequeued cells, first cycle of a slot
    input  logic                          deq_ahead,        // dequeue may release next cycle
    input  logic                          release_valid,
    input  logic [            ADDR_W-1:0] release_addr,
    input  logic                          defer_valid,
    input  logic [            ADDR_W-1:0] defer_addr,
    input  logic [              VC_W-1:0] defer_in_vc,
    // Deferred first cells, dropped and flushed cells freed
    output logic                          recycle_valid,
    output logic                          recycle_dropped,
    output logic [              VC_W-1:0] recycle_in_vc,
    output logic [           COUNT_W-1:0] free_cells
);

  import gr_pkg::*;

  localparam int unsigned LOG_DEPTH = 8 * CFG.max_pkt_cells;
  localparam int unsigned LOG_W = gr_clog2(LOG_DEPTH);
  localparam int unsigned JOB_DEPTH = 2 * CFG.max_pkt_cells;
  localparam logic [COUNT_W-1:0] CAPACITY = COUNT_W'(CFG.ibuf_cells);

  typedef logic [LOG_W:0] log_ptr_t;

  // Cells of a flushed VOQ, pushed in the second cycle of a slot when no other push is due
  logic              flush_valid;
  logic [ADDR_W-1:0] flush_addr;
  logic [  VC_W-1:0] flush_in_vc;
  logic              flush_ready;

  typedef struct packed {
    log_ptr_t           start;
    logic [CELLS_W-1:0] cells;
    logic [CELLS_W-1:0] skipped;
    logic [VC_W-1:0]    in_vc;
  } job_t;

  // BUMP ALLOCATOR
  // Cells never used since reset are handed out in address order, so the free
  // list RAM only ever holds addresses that were written to it.
  logic [COUNT_W-1:0] bump_q;
  logic               bump_avail;
  logic               take_bump;
  logic               take_list;

  assign bump_avail = (bump_q != CAPACITY);
  assign take_bump  = alloc_take && bump_avail;
  assign take_list  = alloc_take && !bump_avail;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bump_q <= '0;
    end else if (reinit) begin
      bump_q <= '0;
    end else if (take_bump) begin
      bump_q <= bump_q + 1'b1;
    end
  end

  // FREE LIST FIFO
  logic [ ADDR_W-1:0] list_wr_ptr_q;
  logic [ ADDR_W-1:0] list_rd_ptr_q;
  logic [COUNT_W-1:0] list_count_q;
  logic [COUNT_W-1:0] count_up;
  logic [COUNT_W-1:0] count_down;
  logic               list_push;
  logic [ ADDR_W-1:0] list_push_addr;
  logic               list_read;
  logic [ ADDR_W-1:0] list_stage;  // entry in the RAM read stage
  logic [        1:0] list_err;
  logic [        1:0] list_scrub_err;
  logic               list_hold;
  logic               list_hold_q;
  logic               list_init_done;
  logic               list_read_q;  // read in flight
  logic               list_arrive_q;  // read entry in the stage this cycle
  logic               stage_held_q;  // good entry kept in the stage from an earlier cycle
  logic               stage_ok;
  logic               list_head_valid_q;
  logic [ ADDR_W-1:0] list_head_q;
  logic               take_head;
  logic               take_stage;
  logic [        1:0] list_ready;  // entries in the head, the stage and in flight
  logic               list_room;

  function automatic logic [ADDR_W-1:0] next_addr(logic [ADDR_W-1:0] addr);
    return (addr == ADDR_W'(CFG.ibuf_cells - 1)) ? '0 : addr + 1'b1;
  endfunction

  // Two entries are kept ready in registers: the head and the RAM's read stage,
  // which holds the decoded word two cycles after its read. A cell takes the
  // head, or the stage while the head is empty, so the cell RAM enable and
  // address start at flops and not at the list decode. An entry that cannot be
  // corrected is dropped at the stage and another read. With a read for every
  // take, one lost entry is replaced before the next write slot.
  assign lost_free  = list_arrive_q && list_err[1];
  assign stage_ok   = stage_held_q || (list_arrive_q && !list_err[1]);
  assign take_head  = take_list && list_head_valid_q;
  assign take_stage = take_list && !list_head_valid_q;
  assign list_ready = 2'(list_head_valid_q) + 2'(stage_ok) + 2'(list_read_q);
  assign list_room  = (list_ready - 2'(take_list)) < 2'd2;
  assign count_up   = list_count_q + 1'b1;
  assign count_down = list_count_q - 1'b1;
  assign list_read  = (list_count_q != '0) && list_room && !list_hold_q;

  gr_ram_1r1w #(
      .DEPTH     (CFG.ibuf_cells),
      .WIDTH     (ADDR_W),
      .SCRUB     (1'b1),
      .READ_STAGE(1'b1)
  ) u_list_ram (
      .clk           (clk),
      .rst_n         (rst_n),
      .wr_en         (list_push),
      .wr_addr       (list_wr_ptr_q),
      .wr_data       (list_push_addr),
      .rd_en         (list_read),
      .rd_addr       (list_rd_ptr_q),
      .rd_data       (list_stage),
      .rd_err        (list_err),
      .scrub_en      (scrub_en),
      .scrub_interval(scrub_interval),
      .scrub_err     (list_scrub_err),
      .scrub_hold    (list_hold),
      .init_done     (list_init_done)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_wr_ptr_q     <= '0;
      list_rd_ptr_q     <= '0;
      list_count_q      <= '0;
      list_head_valid_q <= 1'b0;
      list_hold_q       <= 1'b0;
      list_read_q       <= 1'b0;
      list_arrive_q     <= 1'b0;
      stage_held_q      <= 1'b0;
    end else if (reinit) begin
      list_wr_ptr_q     <= '0;
      list_rd_ptr_q     <= '0;
      list_count_q      <= '0;
      list_head_valid_q <= 1'b0;
      list_read_q       <= 1'b0;
      list_arrive_q     <= 1'b0;
      stage_held_q      <= 1'b0;
    end else begin
      list_hold_q   <= list_hold;
      list_read_q   <= list_read;
      list_arrive_q <= list_read_q;
      stage_held_q  <= stage_ok && list_head_valid_q && !take_head;
      if (list_push) begin
        list_wr_ptr_q <= next_addr(list_wr_ptr_q);
      end
      if (list_read) begin
        list_rd_ptr_q <= next_addr(list_rd_ptr_q);
      end
      list_count_q <= (list_push == list_read) ? list_count_q : (list_push ? count_up : count_down);
      if (take_head || !list_head_valid_q) begin
        if (stage_ok && !take_stage) begin
          list_head_valid_q <= 1'b1;
        end else begin
          list_head_valid_q <= 1'b0;
        end
      end
    end
  end

  // The stage moves into an empty or taken head
  always_ff @(posedge clk) begin
    if (!list_head_valid_q || take_head) begin
      list_head_q <= list_stage;
    end
  end

  assign alloc_valid = bump_avail || list_head_valid_q || stage_ok;
  assign alloc_addr  = bump_avail ? bump_q[ADDR_W-1:0] : (list_head_valid_q ? list_head_q : list_stage);
  assign free_cells  = (CAPACITY - bump_q) + list_count_q + COUNT_W'(list_read_q)
      + COUNT_W'(list_head_valid_q) + COUNT_W'(stage_ok);

  // ARRIVAL LOG
  // Every written cell address is logged in arrival order. A linked packet skips
  // its entries, a dropped one is walked back to the free list. The log is written
  // in every write slot, which keeps the late free list check off its enable. A cell
  // without an address leaves the pointer in place, so the next cell overwrites it.
  log_ptr_t               log_wr_ptr_q;
  log_ptr_t               log_record_ptr_q;
  logic     [ ADDR_W-1:0] log_rd_data;
  logic                   log_read;
  log_ptr_t               walk_ptr_q;
  logic     [CELLS_W-1:0] walk_left_q;
  logic     [   VC_W-1:0] walk_in_vc_q;
  logic                   walk_active_q;
  logic                   walk_data_valid_q;
  logic     [   VC_W-1:0] walk_data_in_vc_q;

  logic     [        1:0] log_err;
  logic     [        1:0] log_scrub_err;
  logic                   log_hold;
  logic                   log_hold_q;
  logic                   log_init_done;
  logic                   log_lost;

  gr_ram_1r1w #(
      .DEPTH(LOG_DEPTH),
      .WIDTH(ADDR_W),
      .SCRUB(1'b1)
  ) u_log_ram (
      .clk           (clk),
      .rst_n         (rst_n),
      .wr_en         (alloc_go),
      .wr_addr       (log_wr_ptr_q[LOG_W-1:0]),
      .wr_data       (alloc_addr),
      .rd_en         (log_read),
      .rd_addr       (walk_ptr_q[LOG_W-1:0]),
      .rd_data       (log_rd_data),
      .rd_err        (log_err),
      .scrub_en      (scrub_en),
      .scrub_interval(scrub_interval),
      .scrub_err     (log_scrub_err),
      .scrub_hold    (log_hold),
      .init_done     (log_init_done)
  );

  assign rams_ready = list_init_done && log_init_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_wr_ptr_q     <= '0;
      log_record_ptr_q <= '0;
    end else if (reinit) begin
      log_wr_ptr_q     <= '0;
      log_record_ptr_q <= '0;
    end else begin
      if (alloc_take) begin
        log_wr_ptr_q <= log_wr_ptr_q + 1'b1;
      end
      if (pkt_valid) begin
        log_record_ptr_q <= log_record_ptr_q + log_ptr_t'(pkt_cells);
      end
    end
  end

  // DROP JOBS
  job_t                           job_push_data;
  job_t                           job_head;
  logic                           job_empty;
  logic                           job_full;
  logic                           job_pop;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only full and empty of the job queue are needed.
  logic [$clog2(JOB_DEPTH+1)-1:0] job_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // A dropped record is held one cycle before its job is pushed. The drop decision
  // ends late in the record's cycle, and the queue's count and slot writes would
  // follow it in series.
  logic                           job_push_q;
  job_t                           job_push_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_push_q <= 1'b0;
    end else begin
      job_push_q <= pkt_valid && pkt_drop;
    end
  end

  always_ff @(posedge clk) begin
    if (pkt_valid && pkt_drop) begin
      job_push_data_q <= job_push_data;
    end
  end

  assign job_push_data = '{
          start: log_record_ptr_q,
          cells: pkt_cells,
          skipped: pkt_skipped,
          in_vc: pkt_in_vc
      };
  assign job_pop = !job_empty && (!walk_active_q || discard);

  gr_fifo #(
      .T    (job_t),
      .DEPTH(JOB_DEPTH)
  ) u_job_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (job_push_q),
      .push_data(job_push_data_q),
      .pop      (job_pop),
      .pop_data (job_head),
      .empty    (job_empty),
      .full     (job_full),
      .count    (job_count)
  );

  // DROP WALK
  // A log entry is read one cycle before its address is pushed, and only when
  // that push cycle is free: no deferred first cell in the second cycle of a
  // slot and no dequeue release in the first. The cells of the packet that were
  // taken without an address follow its logged cells. Each takes a push cycle
  // the same way and is handed back to the credits without a push.
  logic walk_step;
  logic walk_log_q;  // logged cells left
  logic [CELLS_W-1:0] walk_skipped_q;
  logic walk_unwritten_q;  // walk data is a cell without an address

  assign walk_step = walk_active_q && (slot_start ? !defer_valid : !deq_ahead)
      && !(walk_log_q && log_hold_q);
  assign log_read = walk_step && walk_log_q;
  assign log_lost = walk_data_valid_q && !walk_unwritten_q && log_err[1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_ptr_q        <= '0;
      walk_left_q       <= '0;
      walk_skipped_q    <= '0;
      walk_in_vc_q      <= '0;
      walk_active_q     <= 1'b0;
      walk_log_q        <= 1'b0;
      walk_data_valid_q <= 1'b0;
      walk_unwritten_q  <= 1'b0;
      walk_data_in_vc_q <= '0;
      log_hold_q        <= 1'b0;
    end else if (reinit || discard) begin
      walk_active_q     <= 1'b0;
      walk_data_valid_q <= 1'b0;
      walk_unwritten_q  <= 1'b0;
    end else begin
      log_hold_q        <= log_hold;
      walk_data_valid_q <= walk_step;
      walk_unwritten_q  <= walk_step && !walk_log_q;
      if (walk_step) begin
        walk_data_in_vc_q <= walk_in_vc_q;
      end
      if (job_pop) begin
        walk_ptr_q     <= job_head.start;
        walk_left_q    <= job_head.cells;
        walk_skipped_q <= job_head.skipped;
        walk_in_vc_q   <= job_head.in_vc;
        walk_log_q     <= (job_head.cells != '0);
        walk_active_q  <= (job_head.cells != '0) || (job_head.skipped != '0);
      end else if (log_read) begin
        walk_ptr_q    <= walk_ptr_q + 1'b1;
        walk_left_q   <= walk_left_q - 1'b1;
        walk_log_q    <= (walk_left_q != CELLS_W'(1));
        walk_active_q <= (walk_left_q != CELLS_W'(1)) || (walk_skipped_q != '0);
      end else if (walk_step) begin
        walk_skipped_q <= walk_skipped_q - 1'b1;
        walk_active_q  <= (walk_skipped_q != CELLS_W'(1));
      end
    end
  end

  // Counted until walked, because the credits hold them as cells in use
  logic [COUNT_W-1:0] unwritten_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unwritten_q <= '0;
    end else if (reinit) begin
      unwritten_q <= '0;
    end else begin
      unwritten_q <= unwritten_q + COUNT_W'(alloc_go && !alloc_take) - COUNT_W'(walk_unwritten_q);
    end
  end

  assign unwritten_cells = unwritten_q;

  // DEFERRED FIRST CELLS
  logic              defer_held_q;
  logic [ADDR_W-1:0] defer_addr_q;
  logic [  VC_W-1:0] defer_in_vc_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      defer_held_q  <= 1'b0;
      defer_addr_q  <= '0;
      defer_in_vc_q <= '0;
    end else if (reinit) begin
      defer_held_q <= 1'b0;
    end else begin
      defer_held_q <= defer_valid;
      if (defer_valid) begin
        defer_addr_q  <= defer_addr;
        defer_in_vc_q <= defer_in_vc;
      end
    end
  end

  // FREE LIST PUSH
  always_comb begin
    list_push       = 1'b0;
    list_push_addr  = release_addr;
    recycle_valid   = 1'b0;
    recycle_dropped = 1'b0;
    recycle_in_vc   = defer_in_vc_q;
    if (release_valid) begin
      list_push = 1'b1;
    end else if (defer_held_q) begin
      list_push      = 1'b1;
      list_push_addr = defer_addr_q;
      recycle_valid  = 1'b1;
    end else if (walk_unwritten_q) begin
      recycle_valid   = 1'b1;
      recycle_dropped = 1'b1;
      recycle_in_vc   = walk_data_in_vc_q;
    end else if (walk_data_valid_q && !log_lost) begin
      list_push       = 1'b1;
      list_push_addr  = log_rd_data;
      recycle_valid   = 1'b1;
      recycle_dropped = 1'b1;
      recycle_in_vc   = walk_data_in_vc_q;
    end else if (flush_valid) begin
      list_push      = 1'b1;
      list_push_addr = flush_addr;
      recycle_valid  = 1'b1;
      recycle_in_vc  = flush_in_vc;
    end
  end

  assign flush_ready = !release_valid && !defer_held_q && !walk_data_valid_q;
  assign lost_dropped = log_lost;
  assign lost_dropped_vc = walk_data_in_vc_q;

  // ERRORS
  assign mem_corr = {log_err[0] || log_scrub_err[0], list_err[0] || list_scrub_err[0]};
  assign mem_uncorr = {log_err[1] || log_scrub_err[1], list_err[1] || list_scrub_err[1]};

  // FLUSH WALK
  // Links and announce stages started before the mask settle within this many cycles.
  localparam int unsigned SETTLE_CYCLES = 8;
  localparam int unsigned SETTLE_W = $clog2(SETTLE_CYCLES + 1);

  typedef enum logic [2:0] {
    FLUSH_IDLE,
    FLUSH_SETTLE,
    FLUSH_QUERY,
    FLUSH_TAIL,
    FLUSH_HEAD,
    FLUSH_FIRST,
    FLUSH_WALK,
    FLUSH_DRAIN
  } flush_state_e;

  flush_state_e                flush_state_q;
  logic         [  PORT_W-1:0] flush_port_q;
  logic         [VC_IDX_W-1:0] flush_vc_q;
  logic         [   VOQ_W-1:0] flush_voq_q;  // VOQ of flush_vc_q, kept off the VOQ lookups
  logic         [SETTLE_W-1:0] settle_q;
  logic         [  ADDR_W-1:0] flush_tail_q;
  logic         [  ADDR_W-1:0] flush_cell_q;
  logic                        flush_last_q;
  logic         [    VC_W-1:0] flush_in_vc_q;
  logic                        first_held_q;
  logic         [  ADDR_W-1:0] first_addr_q;
  logic                        at_tail;
  logic                        last_vc;
  logic                        link_read_q;
  logic                        tail_taken_q;
  logic                        flushing;

  // Link word of the walked cell, kept while its push waits
  logic                        link_held_q;
  logic         [  ADDR_W-1:0] held_next_q;
  logic                        held_next_last_q;
  logic         [    VC_W-1:0] held_next_in_vc_q;
  logic                        held_uncorr_q;
  logic                        link_known;
  logic                        link_wanted;
  logic         [  ADDR_W-1:0] walk_next;
  logic                        walk_next_last;
  logic         [    VC_W-1:0] walk_next_in_vc;
  logic                        walk_uncorr;

  function automatic logic [VOQ_W-1:0] voq_of(logic [PORT_W-1:0] port, logic [VC_IDX_W-1:0] vc);
    return VOQ_W'(port) * VOQ_W'(VCS) + VOQ_W'(vc);
  endfunction

  assign voq = flush_voq_q;
  assign voq_vc = flush_vc_q;
  assign at_tail = (flush_cell_q == flush_tail_q);
  assign last_vc = (flush_vc_q == VC_IDX_W'(VCS - 1));
  assign link_known = link_read_q || link_held_q;
  assign link_wanted = !at_tail && !link_held_q;
  assign walk_next = link_held_q ? held_next_q : link_next;
  assign walk_next_last = link_held_q ? held_next_last_q : link_next_last;
  assign walk_next_in_vc = link_held_q ? held_next_in_vc_q : link_next_in_vc;
  assign walk_uncorr = link_held_q ? held_uncorr_q : link_uncorr;
  assign flush_valid = (flush_state_q == FLUSH_WALK) && !slot_start && flush_ready
      && (first_held_q || at_tail || link_known);

  // A lost head word, or a lost link word short of the tail, stops the walk.
  assign flush_lost = ((flush_state_q == FLUSH_FIRST) && head_lost)
      || (flush_valid && !first_held_q && !at_tail && link_known && walk_uncorr);

  // The link word is read once per cell. Reading it again while the push waits, or
  // after the deferred first cell, would report a lost word once per read.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_held_q       <= 1'b0;
      held_next_q       <= '0;
      held_next_last_q  <= 1'b0;
      held_next_in_vc_q <= '0;
      held_uncorr_q     <= 1'b0;
    end else if ((flush_state_q != FLUSH_WALK) || (flush_valid && !first_held_q)) begin
      link_held_q <= 1'b0;
    end else if (link_read_q) begin
      link_held_q       <= 1'b1;
      held_next_q       <= link_next;
      held_next_last_q  <= link_next_last;
      held_next_in_vc_q <= link_next_in_vc;
      held_uncorr_q     <= link_uncorr;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_state_q <= FLUSH_IDLE;
      flush_port_q  <= '0;
      flush_vc_q    <= '0;
      flush_voq_q   <= '0;
      settle_q      <= '0;
      reinit        <= 1'b0;
      flush_tail_q  <= '0;
      flush_cell_q  <= '0;
      flush_last_q  <= 1'b0;
      flush_in_vc_q <= '0;
      first_held_q  <= 1'b0;
      first_addr_q  <= '0;
      link_read_q   <= 1'b0;
      tail_taken_q  <= 1'b0;
    end else begin
      reinit       <= 1'b0;
      link_read_q  <= link_rd_en;
      tail_taken_q <= (flush_state_q == FLUSH_HEAD);
      case (flush_state_q)
        FLUSH_IDLE: begin
          if (cmd_valid) begin
            flush_port_q <= cmd_port;
            flush_vc_q   <= '0;
            flush_voq_q  <= voq_of(cmd_port, '0);
            settle_q     <= '0;
            if (cmd_port == port_index) begin
              reinit        <= 1'b1;
              flush_state_q <= FLUSH_DRAIN;
            end else begin
              flush_state_q <= FLUSH_SETTLE;
            end
          end
        end

        FLUSH_SETTLE: begin
          settle_q <= settle_q + 1'b1;
          if (settle_q == SETTLE_W'(SETTLE_CYCLES - 1)) begin
            flush_state_q <= FLUSH_QUERY;
          end
        end

        // Every VOQ of the output is cleared and unfenced here. A fenced VOQ is not
        // walked because its links cannot be trusted. It is cleared only once its
        // cells are counted out of use, where they stay until the own port is
        // reinitialized.
        FLUSH_QUERY: begin
          if (voq_busy && !voq_fenced) begin
            flush_state_q <= FLUSH_TAIL;
          end else if (!voq_wait) begin
            flush_vc_q    <= flush_vc_q + 1'b1;
            flush_voq_q   <= flush_voq_q + 1'b1;
            flush_state_q <= last_vc ? FLUSH_IDLE : FLUSH_QUERY;
          end
        end

        FLUSH_TAIL: begin
          if (tail_slot) begin
            flush_state_q <= FLUSH_HEAD;
          end
        end

        // The tail read in the cycle before is taken here, so a held head read keeps
        // it in a register.
        FLUSH_HEAD: begin
          if (!tail_taken_q) begin
            flush_tail_q <= tail_rd_data;
          end
          if (head_rd_en) begin
            flush_state_q <= FLUSH_FIRST;
          end
        end

        // A list whose head or a link is lost is left where it stops. Its cells stay
        // out of use until the own port is reinitialized.
        FLUSH_FIRST: begin
          flush_cell_q  <= head_addr;
          flush_last_q  <= head_last;
          flush_in_vc_q <= head_in_vc;
          first_held_q  <= (head_addr != head_first);
          first_addr_q  <= head_first;
          flush_state_q <= head_lost ? FLUSH_QUERY : FLUSH_WALK;
        end

        // One cell per slot: its link is read in the first cycle and the cell freed in
        // the second. A packet the scheduler has started still holds its first cell.
        // A lost word takes the walk back to the query of the same VOQ, which waits
        // there until the cells it did not reach are counted out of use.
        FLUSH_WALK: begin
          if (flush_valid) begin
            if (first_held_q) begin
              first_held_q <= 1'b0;
            end else if (at_tail) begin
              flush_vc_q    <= flush_vc_q + 1'b1;
              flush_voq_q   <= flush_voq_q + 1'b1;
              flush_state_q <= last_vc ? FLUSH_IDLE : FLUSH_QUERY;
            end else if (walk_uncorr) begin
              flush_state_q <= FLUSH_QUERY;
            end else begin
              flush_cell_q  <= walk_next;
              flush_last_q  <= walk_next_last;
              flush_in_vc_q <= walk_next_in_vc;
            end
          end
        end

        FLUSH_DRAIN: begin
          if (drain_done && job_empty && !job_push_q && !reinit) begin
            flush_state_q <= FLUSH_IDLE;
          end
        end

        default: flush_state_q <= FLUSH_IDLE;
      endcase
    end
  end

  assign busy         = (flush_state_q != FLUSH_IDLE);
  assign discard      = (flush_state_q == FLUSH_DRAIN);
  assign flushing     = busy && !discard;
  assign voq_port     = flush_port_q;
  assign pick_hold    = flushing || cmd_valid;
  assign query        = (flush_state_q == FLUSH_QUERY);
  assign clear_valid  = query && !voq_wait;

  assign tail_slot    = (flush_state_q == FLUSH_TAIL) && slot_start && tail_ok;
  assign tail_rd_en   = tail_slot;
  assign head_rd_en   = (flush_state_q == FLUSH_HEAD) && !slot_start && head_ok;
  assign link_rd_en   = (flush_state_q == FLUSH_WALK) && slot_start && link_wanted && link_ok;
  assign link_rd_addr = flush_cell_q;

  assign flush_addr   = first_held_q ? first_addr_q : flush_cell_q;
  assign flush_in_vc  = flush_in_vc_q;
  assign drop_valid   = flush_valid && !first_held_q && flush_last_q;
  assign drop_in_vc   = flush_in_vc_q;
  assign flushed      = flush_valid;
  assign flushed_vc   = flush_in_vc;

  // A command for another output masks that output's VOQs from its own cycle on, so
  // nothing for them is linked or announced after the scheduler has cleared them. The
  // announce pick is held in the command's cycle rather than masked by port, because
  // the late command cannot go through the round robin in time.
  assign own_command  = cmd_valid && (cmd_port == port_index);
  assign mask_valid   = flushing || (cmd_valid && !own_command);
  assign mask_port    = flushing ? flush_port_q : cmd_port;

  // ASSERTIONS
  logic [VOQ_W-1:0] voq_expected;
  log_ptr_t log_oldest;

  assign voq_expected = voq_of(flush_port_q, flush_vc_q);

  always_comb begin
    log_oldest = log_record_ptr_q;
    if (walk_active_q) begin
      log_oldest = walk_ptr_q;
    end else if (!job_empty) begin
      log_oldest = job_head.start;
    end else if (job_push_q) begin
      log_oldest = job_push_data_q.start;
    end
  end

  a_alloc_available :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_take |-> alloc_valid)
  else $error("gr_ibuf_free: cell written with no free address");

  a_stage_free :
  assert property (@(posedge clk) disable iff (!rst_n) list_arrive_q |-> !stage_held_q)
  else $error("gr_ibuf_free: free list entry read into a full stage");

  a_list_ready :
  assert property (@(posedge clk) disable iff (!rst_n) list_ready <= 2'd2)
  else $error("gr_ibuf_free: more than two free list entries ready or in flight");

  a_take_in_slot :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_take |-> alloc_go)
  else $error("gr_ibuf_free: cell written outside its write slot");

  a_unwritten_walked :
  assert property (@(posedge clk) disable iff (!rst_n)
    walk_unwritten_q |-> (unwritten_q != '0) && !list_push)
  else $error("gr_ibuf_free: cell without an address walked twice or pushed");

  a_log_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    alloc_go |-> ((log_wr_ptr_q - log_oldest) < log_ptr_t'(LOG_DEPTH)))
  else $error("gr_ibuf_free: arrival log overflow");

  a_job_room :
  assert property (@(posedge clk) disable iff (!rst_n) job_push_q |-> !job_full)
  else $error("gr_ibuf_free: drop job queue overflow");

  a_record_behind_log :
  assert property (@(posedge clk) disable iff (!rst_n)
    pkt_valid |-> ((log_wr_ptr_q - log_record_ptr_q) >= log_ptr_t'(pkt_cells)))
  else $error("gr_ibuf_free: packet record covers cells not yet logged");

  a_release_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
    (release_valid || defer_valid) |-> slot_start)
  else $error("gr_ibuf_free: dequeue release outside the first cycle of a slot");

  a_defer_phase :
  assert property (@(posedge clk) disable iff (!rst_n) defer_held_q |-> !slot_start)
  else $error("gr_ibuf_free: deferred cell outside the second cycle of a slot");

  a_push_port :
  assert property (@(posedge clk) disable iff (!rst_n)
    (2'(release_valid) + 2'(defer_held_q) + 2'(walk_data_valid_q)) <= 2'd1)
  else $error("gr_ibuf_free: two free list pushes in one cycle");

  a_flush_head_phase :
  assert property (@(posedge clk) disable iff (!rst_n) head_rd_en |-> !slot_start)
  else $error("gr_ibuf_free: flush head read outside the second cycle of a slot");

  a_flush_voq :
  assert property (@(posedge clk) disable iff (!rst_n) busy |-> (voq == voq_expected))
  else $error("gr_ibuf_free: flush VOQ register disagrees with its port and VC");

  a_one_command :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid |-> !busy)
  else $error("gr_ibuf_free: flush command while a flush runs");

  a_flush_push :
  assert property (@(posedge clk) disable iff (!rst_n) flush_valid |-> !slot_start)
  else $error("gr_ibuf_free: flushed cell outside the second cycle of a slot");

  a_one_recycle :
  assert property (@(posedge clk) disable iff (!rst_n) !(defer_held_q && walk_data_valid_q))
  else $error("gr_ibuf_free: deferred cell and dropped cell in one cycle");

  a_list_bound :
  assert property (@(posedge clk) disable iff (!rst_n) free_cells <= CAPACITY)
  else $error("gr_ibuf_free: more free cells than the buffer holds");

endmodule
