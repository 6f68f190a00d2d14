// Output buffer cell counters, returns to the scheduler, and drop and mark reports.
module gr_obuf_account #(
    parameter gr_pkg::gr_cfg_t CFG = gr_pkg::GR_CFG_FULL,
    parameter type ob_free_t = logic,
    parameter type drop_t = logic,
    parameter type st_pkt_t = logic,
    parameter type desc_t = logic,
    localparam int unsigned VCS = gr_pkg::gr_vcs(CFG),
    localparam int unsigned FRONT = 2,
    localparam int unsigned COUNT_W = gr_pkg::gr_obuf_count_w(CFG),
    localparam int unsigned CELLS_W = gr_pkg::gr_cells_w(CFG),
    localparam int unsigned VC_W = gr_pkg::GR_VC_W,
    localparam int unsigned LEN_W = gr_pkg::GR_LEN_W,
    localparam int unsigned ECN_W = gr_pkg::GR_ECN_W
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    reinit,
    // ARRIVALS
    input  logic                                    store,
    input  logic     [        VCS-1:0]              arrival_select,
    input  logic                                    first_arrival,
    input  logic     [    CELLS_W-1:0]              arrival_pkt_cells,
    input  logic     [       VC_W-1:0]              arrival_vc,
    input  logic                                    arrival_ect,
    input  logic     [CFG.classes-1:0][  ECN_W-1:0] ecn_threshold,
    output logic                                    ecn_mark,
    // SPLICE STAGE
    input  logic                                    splice_valid,
    input  logic     [       VC_W-1:0]              splice_vc,
    input  logic     [    CELLS_W-1:0]              splice_cells,
    input  logic     [    CELLS_W-1:0]              splice_total,
    input  logic                                    splice_fenced,
    input  logic                                    splice_enqueue,
    input  logic                                    to_drop_queue,
    input  logic     [        VCS-1:0]              splice_queued,
    input  logic                                    splice_dropped,
    input  logic                                    splice_flush,
    input  logic                                    splice_poison,
    input  logic                                    splice_mark,
    input  logic     [      LEN_W-1:0]              splice_bytes,
    // READS AND THE DROP WALKER
    input  logic                                    read_cell,
    input  logic     [        VCS-1:0]              rd_select,
    input  logic                                    walk_active,
    input  logic                                    walk_step,
    input  logic                                    walk_error,
    input  logic     [       VC_W-1:0]              walk_vc,
    input  logic     [    CELLS_W-1:0]              walk_left,
    input  logic                                    release_report,
    input  logic     [       VC_W-1:0]              release_vc,
    // QUEUES, FENCES AND LOST CELLS
    input  logic     [        VCS-1:0]              fence,
    input  logic     [        VCS-1:0]              fence_new,
    input  logic     [        VCS-1:0][COUNT_W-1:0] packets,
    input  logic     [        VCS-1:0]              pop,
    input  desc_t    [      FRONT-1:0]              drop_front,
    input  logic     [      FRONT-1:0]              drop_front_valid,
    input  logic                                    drop_refill_error,
    input  logic                                    free_lost,
    input  logic                                    take,
    // COUNTS AND REPORTS
    output logic     [        VCS-1:0][COUNT_W-1:0] held_count,
    output logic     [    COUNT_W-1:0]              out_of_use,
    output logic     [    COUNT_W+4:0]              stored_total,
    output logic                                    reports_idle,
    output ob_free_t                                ob_free,
    output drop_t                                   drop,
    output st_pkt_t                                 mark
);

  localparam int unsigned MAX_CELLS = CFG.max_pkt_cells;
  localparam int unsigned VPC = CFG.vcs_per_class;
  localparam int unsigned WIDE_W = COUNT_W + 1;
  localparam int unsigned SUM_W = COUNT_W + 5;
  localparam int unsigned OPTIONS = 3;  // outcomes of the free report
  localparam int unsigned OPTION_NONE = 0;
  localparam int unsigned OPTION_RECORD = 1;
  localparam int unsigned OPTION_CELL = 2;

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [WIDE_W-1:0] wide_t;
  typedef logic [CELLS_W-1:0] cells_t;
  typedef logic [VC_W-1:0] vc_t;
  typedef logic [gr_pkg::GR_CLASS_W-1:0] cls_t;
  typedef logic [SUM_W-1:0] sum_t;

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

  count_t [VCS-1:0] reassembly_q;
  count_t [VCS-1:0] queued_q;

  // ECN
  // A packet is marked when its last cell arrives, from the cells of its VC
  // held here (this cell included) against the threshold of its class.
  wide_t vc_cells;

  always_comb begin
    vc_cells = wide_t'(1);
    for (int v = 0; v < VCS; v++) begin
      if (arrival_select[v]) begin
        vc_cells = vc_cells + wide_t'(reassembly_q[v]) + wide_t'(queued_q[v]);
      end
    end
    ecn_mark = arrival_ect && (vc_cells > wide_t'(ecn_threshold[class_of(arrival_vc)]));
  end

  // CELL COUNTERS
  // Every cell is in exactly one place: free, in reassembly or queued on its
  // VC, on the drop queue, on its way back to the free list, or out of use
  // (fenced). A fence moves the VC's stored cells out of use at once.
  count_t [VCS-1:0] dropping_vc_q;
  count_t           fenced_q;
  count_t [VCS-1:0] reassembly_base;  // after this cycle's splice
  count_t [VCS-1:0] reassembly_more;
  count_t [VCS-1:0] reassembly_vc_next;
  count_t [VCS-1:0] queued_kept;
  count_t [VCS-1:0] queued_less;
  count_t [VCS-1:0] queued_vc_next;
  count_t [VCS-1:0] dropping_vc_next;
  logic             taken_lost;  // a cell was taken for a lost context
  count_t [VCS-1:0] drop_lost;  // linked drop-queue cells lost to a packet RAM error
  count_t           fence_moved;
  count_t           lost_total;
  count_t           withhold_add;  // cells leaving use this cycle

  always_comb begin
    for (int v = 0; v < VCS; v++) begin
      logic   splice_here;
      count_t kept;
      splice_here = splice_valid && (splice_vc == vc_t'(v)) && !splice_fenced;
      reassembly_base[v] = reassembly_q[v] - ((splice_here) ? count_t'(splice_cells) : '0);
      reassembly_more[v] = reassembly_base[v] + 1'b1;
      reassembly_vc_next[v] = reassembly_base[v] + count_t'(store && arrival_select[v]);
      // The read comes from the link RAM decode late in the cycle, so it selects between
      // counts formed ahead.
      queued_kept[v] = queued_q[v]
          + ((splice_here && !to_drop_queue) ? count_t'(splice_cells) : '0);
      queued_less[v] = queued_kept[v] - 1'b1;
      queued_vc_next[v] = (read_cell && rd_select[v]) ? queued_less[v] : queued_kept[v];
      dropping_vc_next[v] = dropping_vc_q[v]
          + ((splice_here && to_drop_queue) ? count_t'(splice_cells) : '0)
          - count_t'(walk_step && (walk_vc == vc_t'(v)))
          - ((walk_error && (walk_vc == vc_t'(v))) ? count_t'(walk_left) : '0);

      // What survives an error in the drop queue's packet RAMs: the front,
      // the packet being walked and a splice in this cycle.
      kept = (splice_here && to_drop_queue) ? count_t'(splice_cells) : '0;
      for (int k = 0; k < FRONT; k++) begin
        if (drop_front_valid[k] && (drop_front[k].info.vc == vc_t'(v))) begin
          kept = kept + count_t'(drop_front[k].info.cells);
        end
      end
      if (walk_active && !walk_error && (walk_vc == vc_t'(v))) begin
        kept = kept + count_t'(walk_left) - count_t'(walk_step);
      end
      drop_lost[v] = drop_refill_error ? dropping_vc_next[v] - kept : '0;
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

  assign taken_lost = take && !store;
  assign withhold_add = fence_moved + lost_total + count_t'(free_lost) + count_t'(taken_lost)
      + (walk_error ? count_t'(walk_left) : '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reassembly_q  <= '0;
      queued_q      <= '0;
      dropping_vc_q <= '0;
      fenced_q      <= '0;
    end else if (reinit) begin
      reassembly_q  <= '0;
      queued_q      <= '0;
      dropping_vc_q <= '0;
      fenced_q      <= '0;
    end else begin
      for (int v = 0; v < VCS; v++) begin
        // Store and fence follow the context decode, so they only select.
        if (fence_new[v]) begin
          reassembly_q[v] <= '0;
        end else if (store && arrival_select[v]) begin
          reassembly_q[v] <= reassembly_more[v];
        end else begin
          reassembly_q[v] <= reassembly_base[v];
        end
        queued_q[v]      <= fence_new[v] ? '0 : queued_vc_next[v];
        dropping_vc_q[v] <= dropping_vc_next[v] - drop_lost[v];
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
  count_t   [    VCS-1:0]          withhold_vc_q;
  count_t                          withhold_q;
  wide_t    [    VCS-1:0]          pending_q;  // cells for ob_free outside the release path
  logic     [    VCS-1:0]          pending_pick;
  wide_t    [    VCS-1:0]          pending_add;
  ob_free_t                        ob_free_q;
  logic                            pending_found;
  vc_t                             pending_vc;
  cells_t                          pending_count;
  count_t   [    VCS-1:0]          reassembly_held;
  ob_free_t [OPTIONS-1:0]          option_free;
  count_t   [OPTIONS-1:0]          option_withhold;
  count_t   [OPTIONS-1:0][VCS-1:0] option_withhold_vc;
  count_t   [OPTIONS-1:0][VCS-1:0] option_fenced_vc;
  wide_t    [    VCS-1:0]          pending_base;

  always_comb begin
    for (int v = 0; v < VCS; v++) begin
      logic splice_here;
      splice_here = splice_valid && (splice_vc == vc_t'(v));
      pending_add[v] = '0;
      if (splice_here && splice_fenced) begin
        pending_add[v] = pending_add[v] + wide_t'(splice_total);
      end else if (splice_here && splice_flush) begin
        pending_add[v] = pending_add[v] + wide_t'(splice_total) - wide_t'(splice_cells);
      end
      reassembly_held[v] = reassembly_base[v] + count_t'(take && arrival_select[v]);
      pending_base[v] = pending_q[v] + pending_add[v];
    end
  end

  // Lowest VC first, at most a largest packet per record. The pick is
  // registered and used in the next cycle, and a cycle that sends one makes
  // the next pick invalid, so a pick never covers more than is pending.
  logic   [VCS-1:0] pending_pick_q;
  logic             pending_ready_q;
  vc_t              pending_vc_q;
  cells_t           pending_count_q;
  logic             pending_send;

  always_comb begin
    pending_found = 1'b0;
    pending_pick  = '0;
    pending_vc    = '0;
    pending_count = '0;
    for (int v = 0; v < VCS; v++) begin
      if (!pending_found && (pending_q[v] != '0)) begin
        pending_found = 1'b1;
        pending_pick[v] = 1'b1;
        pending_vc = vc_t'(v);
        pending_count   = (pending_q[v] > wide_t'(MAX_CELLS)) ? cells_t'(MAX_CELLS)
            : cells_t'(pending_q[v]);
      end
    end
  end

  // A pending record waits for any rd, filler included, so that the link RAM
  // decode behind a filler decision does not reach the pending counts.
  assign pending_send = pending_ready_q && !(|rd_select) && !walk_step;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_ready_q <= 1'b0;
      pending_pick_q  <= '0;
      pending_vc_q    <= '0;
      pending_count_q <= '0;
    end else begin
      pending_ready_q <= pending_found && !pending_send && !reinit;
      pending_pick_q  <= pending_pick;
      pending_vc_q    <= pending_vc;
      pending_count_q <= pending_count;
    end
  end

  // Every outcome is prepared: no report, the pending record, and a released
  // cell. The registers pick one by release_report, which comes from the link
  // RAM decode behind a filler read, and by pending_send, which waits on the
  // drop walker's step. Both arrive too late for the withhold arithmetic.
  // Every VC's differences are formed in parallel, so the VC select comes
  // after the subtracts.
  always_comb begin
    for (int option = 0; option < OPTIONS; option++) begin
      vc_t   vc;
      wide_t count;
      wide_t rest;  // cells of the record past the VC's own withheld cells
      wide_t spare;
      logic  fenced;
      vc = (option == OPTION_CELL) ? release_vc : pending_vc_q;
      case (option)
        OPTION_CELL:   count = wide_t'(1);
        OPTION_RECORD: count = wide_t'(pending_count_q);
        default:       count = '0;
      endcase
      rest   = '0;
      fenced = 1'b0;
      for (int v = 0; v < VCS; v++) begin
        wide_t own_left;
        wide_t own_short;
        own_left = wide_t'(withhold_vc_q[v]) - count;
        own_short = count - wide_t'(withhold_vc_q[v]);
        option_withhold_vc[option][v] = withhold_vc_q[v];
        if (vc == vc_t'(v)) begin
          rest |= own_short[WIDE_W-1] ? '0 : own_short;
          fenced |= fence[v];
          option_withhold_vc[option][v] = own_left[WIDE_W-1] ? '0 : count_t'(own_left);
        end
      end

      for (int v = 0; v < VCS; v++) begin
        option_fenced_vc[option][v] = option_withhold_vc[option][v] + reassembly_held[v];
      end

      spare = rest - wide_t'(withhold_q);
      if (fenced) begin
        option_free[option].count = cells_t'(rest);
        option_withhold[option]   = withhold_q + count_t'(free_lost);
      end else if (!spare[WIDE_W-1]) begin
        option_free[option].count = cells_t'(spare);
        option_withhold[option]   = count_t'(free_lost);
      end else begin
        option_free[option].count = '0;
        option_withhold[option]   = withhold_q - count_t'(rest) + count_t'(free_lost);
      end
      option_free[option].valid = (option_free[option].count != '0);
      option_free[option].vc    = vc;
    end
  end

  // The outcome is picked by AND-OR of a one-hot select rather than a mux, so
  // synthesis does not share the adders of the outcomes behind the select.
  logic [OPTIONS-1:0] option_hot;

  always_comb begin
    option_hot                = '0;
    option_hot[OPTION_CELL]   = release_report;
    option_hot[OPTION_RECORD] = !release_report && pending_send;
    option_hot[OPTION_NONE]   = !release_report && !pending_send;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
      ob_free_q <= '0;
      held_count <= '0;
      withhold_vc_q <= '0;
      withhold_q <= '0;
    end else if (reinit) begin
      pending_q <= '0;
      ob_free_q <= '0;
      held_count <= '0;
      withhold_vc_q <= '0;
      withhold_q <= '0;
    end else begin
      withhold_q <= (option_hot[OPTION_CELL] ? option_withhold[OPTION_CELL] : '0)
          | (option_hot[OPTION_RECORD] ? option_withhold[OPTION_RECORD] : '0)
          | (option_hot[OPTION_NONE] ? option_withhold[OPTION_NONE] : '0);
      ob_free_q <= (option_hot[OPTION_CELL] ? option_free[OPTION_CELL] : '0)
          | (option_hot[OPTION_RECORD] ? option_free[OPTION_RECORD] : '0)
          | (option_hot[OPTION_NONE] ? option_free[OPTION_NONE] : '0);
      for (int v = 0; v < VCS; v++) begin
        // A new fence and the filler decision both come late, so they select
        // between sums formed ahead. A cell taken for a lost context always
        // fences its VC in the same cycle, so it is counted with the fence.
        logic   [OPTIONS-1:0] kept_hot;
        logic   [OPTIONS-1:0] fenced_hot;
        count_t               withhold_vc;
        kept_hot    = fence_new[v] ? '0 : option_hot;
        fenced_hot  = fence_new[v] ? option_hot : '0;
        withhold_vc = '0;
        for (int option = 0; option < OPTIONS; option++) begin
          withhold_vc |= kept_hot[option] ? option_withhold_vc[option][v] : '0;
          withhold_vc |= fenced_hot[option] ? option_fenced_vc[option][v] : '0;
        end
        withhold_vc_q[v] <= withhold_vc;
        pending_q[v] <= (pending_pick_q[v] && pending_send)
            ? pending_base[v] - wide_t'(pending_count_q) : pending_base[v];
        held_count[v] <= held_count[v]
            + ((first_arrival && arrival_select[v])
               ? count_t'(arrival_pkt_cells) : '0)
            - ((ob_free_q.valid && (ob_free_q.vc == vc_t'(v))) ? count_t'(ob_free_q.count) : '0);
      end
    end
  end

  assign ob_free = ob_free_q;

  // DROPS, MARKS AND MEMORY ERRORS
  // A splice reports its own drop. Packets emptied from a fenced queue are
  // reported one per cycle in the cycles between.
  count_t  [VCS-1:0] fence_drops_q;
  logic    [VCS-1:0] fence_drop_pick;
  count_t  [VCS-1:0] fence_drops_fenced;
  count_t  [VCS-1:0] fence_drops_sent;
  logic              splice_drop;
  drop_t             drop_q;
  st_pkt_t           mark_out_q;

  assign splice_drop = splice_dropped;

  // The first VC with drops to report is found ahead of the splice, and the
  // counts after a new fence are prepared with and without that report,
  // because the fence comes from a packet RAM decode late in the cycle.
  logic [VCS-1:0] fence_drop_first;

  always_comb begin
    logic found;
    found            = 1'b0;
    fence_drop_first = '0;
    for (int v = 0; v < VCS; v++) begin
      if (!found && (fence_drops_q[v] != '0)) begin
        found               = 1'b1;
        fence_drop_first[v] = 1'b1;
      end
    end
    fence_drop_pick = splice_drop ? '0 : fence_drop_first;
  end

  // The pop comes from the egress rd late in the cycle, so it selects between sums
  // formed ahead.
  always_comb begin
    for (int v = 0; v < VCS; v++) begin
      count_t queued_drops;
      count_t queued_drops_less;
      count_t queued_drops_less_two;
      queued_drops          = fence_drops_q[v] + packets[v] + count_t'(splice_queued[v]);
      queued_drops_less     = queued_drops - count_t'(1);
      queued_drops_less_two = queued_drops - count_t'(2);
      fence_drops_fenced[v] = pop[v] ? queued_drops_less : queued_drops;
      fence_drops_sent[v]   = pop[v] ? queued_drops_less_two : queued_drops_less;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fence_drops_q <= '0;
      drop_q        <= '0;
      mark_out_q    <= '0;
    end else if (reinit) begin
      fence_drops_q <= '0;
      drop_q        <= '0;
      mark_out_q    <= '0;
    end else begin
      for (int v = 0; v < VCS; v++) begin
        if (fence_new[v]) begin
          fence_drops_q[v] <= fence_drop_pick[v] ? fence_drops_sent[v] : fence_drops_fenced[v];
        end else if (fence_drop_pick[v]) begin
          fence_drops_q[v] <= fence_drops_q[v] - 1'b1;
        end
      end

      drop_q.valid <= splice_drop || (fence_drop_pick != '0);
      drop_q.cls   <= class_of(splice_vc);
      if (!splice_drop || splice_fenced) begin
        drop_q.cause <= gr_pkg::GR_DROP_FENCED;
      end else if (splice_poison) begin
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
      mark_out_q.valid <= splice_enqueue && !to_drop_queue && splice_mark;
      mark_out_q.cls   <= class_of(splice_vc);
      mark_out_q.bytes <= splice_bytes;
    end
  end

  assign drop         = drop_q;
  assign mark         = mark_out_q;

  assign out_of_use   = fenced_q;
  assign reports_idle = (pending_q == '0);

  always_comb begin
    stored_total = '0;
    for (int v = 0; v < VCS; v++) begin
      stored_total = stored_total + sum_t'(reassembly_q[v]) + sum_t'(queued_q[v])
          + sum_t'(dropping_vc_q[v]);
    end
  end

  // ASSERTIONS
  a_held_covers_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    ob_free_q.valid |-> (held_count[ob_free_q.vc] >= count_t'(ob_free_q.count)))
  else $error("gr_obuf_account: ob_free reports more cells than are held for the VC");

  a_lost_cell_fences :
  assert property (@(posedge clk) disable iff (!rst_n)
    (taken_lost && !reinit) |-> |(fence_new & arrival_select))
  else $error("gr_obuf_account: cell taken for a lost context without a new fence");

  a_reports_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {ob_free.valid, drop.valid, mark.valid}
  ))
  else $error("gr_obuf_account: unknown report valid");

  a_inputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        store,
        take,
        splice_valid,
        read_cell,
        walk_step,
        walk_error,
        fence_new,
        free_lost,
        release_report
      }
  ))
  else $error("gr_obuf_account: unknown control input");

endmodule
