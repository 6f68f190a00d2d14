// Input buffer free list, arrival log and dropped-packet release.
module gr_ibuf_free #(
    parameter gr_pkg::gr_cfg_t CFG = gr_pkg::GR_CFG_FULL,
    localparam int unsigned ADDR_W = gr_pkg::gr_ibuf_addr_w(CFG),
    localparam int unsigned COUNT_W = gr_pkg::gr_ibuf_count_w(CFG),
    localparam int unsigned CELLS_W = gr_pkg::gr_cells_w(CFG),
    localparam int unsigned VC_W = gr_pkg::GR_VC_W
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               slot_start,
    // Allocation, taken when a cell is written
    output logic               alloc_valid,
    output logic [ ADDR_W-1:0] alloc_addr,
    input  logic               alloc_take,
    // Packet records in arrival order
    input  logic               pkt_valid,
    input  logic               pkt_drop,
    input  logic [CELLS_W-1:0] pkt_cells,
    input  logic [   VC_W-1:0] pkt_in_vc,
    // Dequeued cells, first cycle of a slot
    input  logic               deq_ahead,        // dequeue may release next cycle
    input  logic               release_valid,
    input  logic [ ADDR_W-1:0] release_addr,
    input  logic               defer_valid,
    input  logic [ ADDR_W-1:0] defer_addr,
    input  logic [   VC_W-1:0] defer_in_vc,
    // Deferred first cells and dropped cells freed
    output logic               recycle_valid,
    output logic               recycle_dropped,
    output logic [   VC_W-1:0] recycle_in_vc,
    output logic [COUNT_W-1:0] free_cells
);

  import gr_pkg::*;

  localparam int unsigned LOG_DEPTH = 8 * CFG.max_pkt_cells;
  localparam int unsigned LOG_W = gr_clog2(LOG_DEPTH);
  localparam int unsigned JOB_DEPTH = 2 * CFG.max_pkt_cells;
  localparam logic [COUNT_W-1:0] CAPACITY = COUNT_W'(CFG.ibuf_cells);

  typedef logic [LOG_W:0] log_ptr_t;

  typedef struct packed {
    log_ptr_t           start;
    logic [CELLS_W-1:0] cells;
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
    end else if (take_bump) begin
      bump_q <= bump_q + 1'b1;
    end
  end

  // FREE LIST FIFO
  logic [ ADDR_W-1:0] list_wr_ptr_q;
  logic [ ADDR_W-1:0] list_rd_ptr_q;
  logic [COUNT_W-1:0] list_count_q;
  logic               list_head_valid_q;
  logic [ ADDR_W-1:0] list_head;
  logic               list_push;
  logic [ ADDR_W-1:0] list_push_addr;
  logic               list_read;

  function automatic logic [ADDR_W-1:0] next_addr(logic [ADDR_W-1:0] addr);
    return (addr == ADDR_W'(CFG.ibuf_cells - 1)) ? '0 : addr + 1'b1;
  endfunction

  // The RAM output register doubles as the prefetched head.
  assign list_read = (list_count_q != '0) && (!list_head_valid_q || take_list);

  gr_ram_1r1w #(
      .DEPTH(CFG.ibuf_cells),
      .WIDTH(ADDR_W)
  ) u_list_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (list_push),
      .wr_addr(list_wr_ptr_q),
      .wr_data(list_push_addr),
      .rd_en  (list_read),
      .rd_addr(list_rd_ptr_q),
      .rd_data(list_head)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_wr_ptr_q     <= '0;
      list_rd_ptr_q     <= '0;
      list_count_q      <= '0;
      list_head_valid_q <= 1'b0;
    end else begin
      if (list_push) begin
        list_wr_ptr_q <= next_addr(list_wr_ptr_q);
      end
      if (list_read) begin
        list_rd_ptr_q <= next_addr(list_rd_ptr_q);
      end
      list_count_q <= list_count_q + COUNT_W'(list_push) - COUNT_W'(list_read);
      if (list_read) begin
        list_head_valid_q <= 1'b1;
      end else if (take_list) begin
        list_head_valid_q <= 1'b0;
      end
    end
  end

  assign alloc_valid = bump_avail || list_head_valid_q;
  assign alloc_addr  = bump_avail ? bump_q[ADDR_W-1:0] : list_head;
  assign free_cells  = (CAPACITY - bump_q) + list_count_q + COUNT_W'(list_head_valid_q);

  // ARRIVAL LOG
  // Every written cell address is logged in arrival order. A linked packet skips
  // its entries, a dropped one is walked back to the free list.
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

  gr_ram_1r1w #(
      .DEPTH(LOG_DEPTH),
      .WIDTH(ADDR_W)
  ) u_log_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (alloc_take),
      .wr_addr(log_wr_ptr_q[LOG_W-1:0]),
      .wr_data(alloc_addr),
      .rd_en  (log_read),
      .rd_addr(walk_ptr_q[LOG_W-1:0]),
      .rd_data(log_rd_data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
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

  assign job_push_data = '{start: log_record_ptr_q, cells: pkt_cells, in_vc: pkt_in_vc};
  assign job_pop       = !job_empty && !walk_active_q;

  gr_fifo #(
      .T    (job_t),
      .DEPTH(JOB_DEPTH)
  ) u_job_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (pkt_valid && pkt_drop),
      .push_data(job_push_data),
      .pop      (job_pop),
      .pop_data (job_head),
      .empty    (job_empty),
      .full     (job_full),
      .count    (job_count)
  );

  // DROP WALK
  // A log entry is read one cycle before its address is pushed, and only when
  // that push cycle is free: no deferred first cell in the second cycle of a
  // slot and no dequeue release in the first.
  assign log_read = walk_active_q && (slot_start ? !defer_valid : !deq_ahead);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_ptr_q        <= '0;
      walk_left_q       <= '0;
      walk_in_vc_q      <= '0;
      walk_active_q     <= 1'b0;
      walk_data_valid_q <= 1'b0;
      walk_data_in_vc_q <= '0;
    end else begin
      walk_data_valid_q <= log_read;
      if (log_read) begin
        walk_data_in_vc_q <= walk_in_vc_q;
      end
      if (job_pop) begin
        walk_ptr_q    <= job_head.start;
        walk_left_q   <= job_head.cells;
        walk_in_vc_q  <= job_head.in_vc;
        walk_active_q <= (job_head.cells != '0);
      end else if (log_read) begin
        walk_ptr_q    <= walk_ptr_q + 1'b1;
        walk_left_q   <= walk_left_q - 1'b1;
        walk_active_q <= (walk_left_q != CELLS_W'(1));
      end
    end
  end

  // DEFERRED FIRST CELLS
  logic              defer_held_q;
  logic [ADDR_W-1:0] defer_addr_q;
  logic [  VC_W-1:0] defer_in_vc_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      defer_held_q  <= 1'b0;
      defer_addr_q  <= '0;
      defer_in_vc_q <= '0;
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
    end else if (walk_data_valid_q) begin
      list_push       = 1'b1;
      list_push_addr  = log_rd_data;
      recycle_valid   = 1'b1;
      recycle_dropped = 1'b1;
      recycle_in_vc   = walk_data_in_vc_q;
    end
  end

  // ASSERTIONS
  log_ptr_t log_oldest;
  assign log_oldest = walk_active_q ? walk_ptr_q : (!job_empty ? job_head.start : log_record_ptr_q);

  a_alloc_available :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_take |-> alloc_valid)
  else $error("gr_ibuf_free: cell written with no free address");

  a_log_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    alloc_take |-> ((log_wr_ptr_q - log_oldest) < log_ptr_t'(LOG_DEPTH)))
  else $error("gr_ibuf_free: arrival log overflow");

  a_job_room :
  assert property (@(posedge clk) disable iff (!rst_n) (pkt_valid && pkt_drop) |-> !job_full)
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

  a_one_recycle :
  assert property (@(posedge clk) disable iff (!rst_n) !(defer_held_q && walk_data_valid_q))
  else $error("gr_ibuf_free: deferred cell and dropped cell in one cycle");

  a_list_bound :
  assert property (@(posedge clk) disable iff (!rst_n) free_cells <= CAPACITY)
  else $error("gr_ibuf_free: more free cells than the buffer holds");

endmodule
