// Credits, held cells per arrival VC and per VOQ, and cell accounting of the input buffer.
module gr_ibuf_account #(
    parameter gr_pkg::gr_cfg_t CFG = gr_pkg::GR_CFG_FULL,
    parameter type crd_t = logic,
    parameter type csr_cfg_t = logic,
    localparam int unsigned VCS = gr_pkg::gr_vcs(CFG),
    localparam int unsigned COUNT_W = gr_pkg::gr_ibuf_count_w(CFG),
    localparam int unsigned CELLS_W = gr_pkg::gr_cells_w(CFG),
    localparam int unsigned VC_W = gr_pkg::GR_VC_W,
    localparam int unsigned PORT_W = gr_pkg::gr_port_w(CFG),
    localparam int unsigned VC_IDX_W = gr_pkg::gr_clog2(VCS),
    localparam int unsigned VOQ_W = gr_pkg::gr_voq_w(CFG)
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    slot_start,
    input  csr_cfg_t                cfg,
    output crd_t                    crd_grant,
    input  crd_t                    crd_release,
    input  logic                    reinit,
    input  logic                    discard,
    input  logic                    enq_idle,
    input  logic                    crd_enable,
    // Cell events
    input  logic                    take_valid,            // cell presented
    input  logic     [    VC_W-1:0] take_in_vc,
    input  logic                    release_valid,         // dequeued cell freed
    input  logic     [    VC_W-1:0] release_in_vc,
    input  logic                    link_valid,
    input  logic     [ CELLS_W-1:0] link_cells,
    input  logic     [    VC_W-1:0] link_in_vc,
    input  logic     [   VOQ_W-1:0] link_voq,
    input  logic     [VC_IDX_W-1:0] link_vc,
    input  logic                    link_empty,
    input  logic                    free_recycle_valid,
    input  logic                    free_recycle_dropped,
    input  logic     [    VC_W-1:0] free_recycle_in_vc,
    input  logic                    lost_free,
    input  logic                    lost_dropped,
    input  logic     [    VC_W-1:0] lost_dropped_in_vc,
    output logic                    drain_done,
    // Reads for the cells per VOQ: a record taken in the first cycle of a slot, a
    // dequeue in the second, and its free in the next first cycle
    input  logic                    rec_read,
    input  logic     [   VOQ_W-1:0] rec_voq,
    input  logic                    deq1_valid,
    input  logic                    deq1_read,
    input  logic     [   VOQ_W-1:0] deq1_voq,
    input  logic                    deq2_valid,
    input  logic     [   VOQ_W-1:0] deq2_voq,
    input  logic                    defer_valid,
    // Fenced VOQs whose cells are handed out
    output logic     [  PORT_W-1:0] scan_port,
    output logic     [VC_IDX_W-1:0] scan_vc,
    input  logic                    scan_stuck,            // fenced, cells kept for good
    input  logic                    flush_query,           // the flush queries a VOQ
    input  logic                    flush_fenced,          // and it is fenced
    input  logic     [VC_IDX_W-1:0] flush_vc,
    input  logic     [   VOQ_W-1:0] flush_voq,
    input  logic                    flushed,               // cell freed by the flush walk
    input  logic     [    VC_W-1:0] flushed_vc,
    input  logic                    flush_lost,            // flush walk stopped by a lost word
    output logic                    flush_wait,            // the query waits for the count
    output logic                    scan_hold,             // no record taken this cycle
    output logic     [         1:0] count_err,             // {uncorrectable, corrected}
    output logic                    count_ready,
    // Free list, for the invariants
    input  logic     [ COUNT_W-1:0] free_cells,
    input  logic     [ COUNT_W-1:0] unwritten_cells,       // taken without an address
    input  logic                    hold_valid
);

  logic               recycle_valid;
  logic [   VC_W-1:0] recycle_in_vc;
  logic               out_valid;  // cells out of use, one arrival VC per cycle
  logic [   VC_W-1:0] out_vc;
  logic [COUNT_W-1:0] out_cells;
  logic               out_free;  // one free cell lost
  logic [COUNT_W-1:0] free_count;
  logic [COUNT_W-1:0] debt_count;
  logic [COUNT_W-1:0] credit_count;
  logic [COUNT_W-1:0] occupied_count;

  // CREDITS
  gr_ibuf_credit #(
      .CFG      (CFG),
      .crd_t    (crd_t),
      .csr_cfg_t(csr_cfg_t)
  ) u_credit (
      .clk           (clk),
      .rst_n         (rst_n),
      .slot_start    (slot_start),
      .cfg           (cfg),
      .crd_enable    (crd_enable),
      .crd_grant     (crd_grant),
      .crd_release   (crd_release),
      .take_valid    (take_valid),
      .take_vc       (take_in_vc),
      .release_valid (release_valid),
      .release_vc    (release_in_vc),
      .recycle_valid (recycle_valid),
      .recycle_vc    (recycle_in_vc),
      .fence_valid   (out_valid),
      .fence_vc      (out_vc),
      .fence_cells   (out_cells),
      .lost_free     (out_free),
      .restore       (reinit),
      .free_count    (free_count),
      .debt_count    (debt_count),
      .credit_count  (credit_count),
      .occupied_count(occupied_count)
  );

  // HELD CELLS PER ARRIVAL VC
  // The credit module counts every cell held per arrival VC. After a reinit the
  // discarded cells are handed back to it one per cycle, while credits are disabled,
  // so its counts return to an empty buffer without a grant.
  logic [ VCS-1:0][COUNT_W-1:0] held_q;
  logic                         drain_valid;
  logic [VC_W-1:0]              drain_vc;

  always_comb begin
    drain_valid = 1'b0;
    drain_vc    = '0;
    for (int vc = VCS - 1; vc >= 0; vc--) begin
      if (held_q[vc] != '0) begin
        drain_valid = discard && !reinit;
        drain_vc    = VC_W'(vc);
      end
    end
  end

  assign recycle_valid = free_recycle_valid || drain_valid;
  assign recycle_in_vc = drain_valid ? drain_vc : free_recycle_in_vc;
  assign drain_done    = (held_q == '0) && enq_idle;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else begin
      for (int vc = 0; vc < VCS; vc++) begin
        held_q[vc] <= held_q[vc] + COUNT_W'(take_valid && (take_in_vc == VC_W'(vc)))
            - COUNT_W'(release_valid && (release_in_vc == VC_W'(vc)))
            - COUNT_W'(recycle_valid && (recycle_in_vc == VC_W'(vc)))
            - ((out_valid && (out_vc == VC_W'(vc))) ? out_cells : '0);
      end
    end
  end

  // CELLS PER VOQ
  // Each VOQ's word counts its cells by arrival VC within the class of its output VC,
  // which is the class of every packet the ingress passes for it. A deferred first
  // cell stays counted until it is freed. Updates are read-modify-write: a link reads
  // in the first cycle of a slot, a dequeue in the second and the scan in the first,
  // and each takes the word in the cycle after its read. A link into an empty VOQ
  // writes a fresh word, so stale words after a flush or reinit are never read. A word
  // that cannot be corrected is marked invalid, and its cells are then not handed out.
  localparam int unsigned VPC = CFG.vcs_per_class;
  localparam int unsigned SLOT_W = gr_pkg::gr_clog2(VPC);

  typedef struct packed {
    logic                        valid;
    logic [VPC-1:0][COUNT_W-1:0] cells;
  } voq_count_t;

  function automatic logic [SLOT_W-1:0] slot_of(logic [VC_W-1:0] vc);
    slot_of = '0;
    for (int index = 0; index < VCS; index++) begin
      if (vc == VC_W'(index)) begin
        slot_of = SLOT_W'(index % VPC);
      end
    end
  endfunction

  function automatic logic [VC_W-1:0] class_base(logic [VC_IDX_W-1:0] vc);
    class_base = '0;
    for (int index = 0; index < VCS; index++) begin
      if (vc == VC_IDX_W'(index)) begin
        class_base = VC_W'(index - index % VPC);
      end
    end
  endfunction

  logic                     count_wr_en;
  logic       [  VOQ_W-1:0] count_wr_addr;
  voq_count_t               count_wr_data;
  logic                     count_rd_en;
  logic       [  VOQ_W-1:0] count_rd_addr;
  voq_count_t               ram_rd_data;
  logic       [        1:0] ram_rd_err;
  voq_count_t               count_rd_data;  // read word, with the staged write forwarded
  logic                     count_rd_ok;
  logic                     deq_write;
  logic       [COUNT_W-1:0] deq_cells;

  // The scanner reads in the first cycle of a slot, holding the record intake, so that
  // neither a link's read nor its write in the next cycle can take the port. It hands
  // the cells out and clears the word in that next cycle.
  typedef enum logic [1:0] {
    SCAN_LOOK,
    SCAN_READ,
    SCAN_DATA
  } scan_state_e;

  scan_state_e                             scan_state_q;
  logic        [  PORT_W-1:0]              scan_port_q;
  logic        [VC_IDX_W-1:0]              scan_vc_q;
  logic        [   VOQ_W-1:0]              scan_voq_q;
  logic        [VC_IDX_W-1:0]              target_vc_q;
  logic        [   VOQ_W-1:0]              target_voq_q;
  logic                                    target_flush_q;
  logic                                    target_walked_q;
  logic        [     VPC-1:0][COUNT_W-1:0] walk_count_q;
  logic        [     VPC-1:0][COUNT_W-1:0] walk_count;
  logic        [     VPC-1:0][COUNT_W-1:0] walk_stop_count_q;
  logic                                    walk_stop_q;
  logic                                    scan_read;
  logic                                    scan_clear;
  logic                                    hand_out;
  logic                                    flush_counted;  // queried VOQ counted out of use
  logic                                    in_flight;
  logic                                    scan_done;

  assign count_rd_ok = !count_err[1] && count_rd_data.valid;
  assign deq_cells   = COUNT_W'(release_valid) + COUNT_W'(defer_valid);
  assign deq_write   = deq2_valid && (deq_cells != '0);
  assign scan_read   = (scan_state_q == SCAN_READ) && slot_start;
  assign scan_clear  = (scan_state_q == SCAN_DATA);
  assign scan_hold   = scan_read;

  always_comb begin
    count_rd_en   = 1'b0;
    count_rd_addr = target_voq_q;
    if (rec_read) begin
      count_rd_en   = 1'b1;
      count_rd_addr = rec_voq;
    end else if (deq1_read) begin
      count_rd_en   = 1'b1;
      count_rd_addr = deq1_voq;
    end else if (scan_read) begin
      count_rd_en = 1'b1;
    end
  end

  // UPDATE STAGE
  // An update is taken into a register in the cycle after its read and written one
  // cycle later, which keeps the link record, the add and the SECDED encoder in
  // separate cycles. A read of the VOQ being taken misses the word in the RAM, so the
  // next cycle forwards the staged word to it instead.
  logic                     update_take;
  logic                     update_valid_q;
  logic       [  VOQ_W-1:0] update_voq_q;
  voq_count_t               update_base_q;
  logic       [ SLOT_W-1:0] update_slot_q;
  logic                     update_add_q;  // cells added, else taken off
  logic       [COUNT_W-1:0] update_cells_q;
  logic       [  VOQ_W-1:0] read_voq_q;
  logic                     read_q;
  logic                     forward;
  logic       [  VOQ_W-1:0] update_voq;
  voq_count_t               update_base;
  logic       [ SLOT_W-1:0] update_slot;
  logic       [COUNT_W-1:0] update_cells;

  assign update_take = link_valid || deq_write || scan_clear;

  always_comb begin
    update_voq   = target_voq_q;
    update_base  = '{valid: 1'b1, cells: '0};
    update_slot  = slot_of(release_in_vc);
    update_cells = deq_cells;
    if (link_valid) begin
      update_voq = link_voq;
      if (!link_empty) begin
        update_base = count_rd_ok ? count_rd_data : '0;
      end
      update_slot  = slot_of(link_in_vc);
      update_cells = COUNT_W'(link_cells);
    end else if (deq_write) begin
      update_voq  = deq2_voq;
      update_base = count_rd_ok ? count_rd_data : '0;
    end else begin
      update_cells = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_valid_q <= 1'b0;
      read_q         <= 1'b0;
    end else begin
      update_valid_q <= update_take;
      read_q         <= count_rd_en;
    end
  end

  always_ff @(posedge clk) begin
    if (update_take) begin
      update_voq_q   <= update_voq;
      update_base_q  <= update_base;
      update_slot_q  <= update_slot;
      update_add_q   <= link_valid;
      update_cells_q <= update_cells;
    end
    if (count_rd_en) begin
      read_voq_q <= count_rd_addr;
    end
  end

  always_comb begin
    count_wr_en   = update_valid_q;
    count_wr_addr = update_voq_q;
    count_wr_data = update_base_q;
    for (int slot = 0; slot < VPC; slot++) begin
      if (update_slot_q == SLOT_W'(slot)) begin
        count_wr_data.cells[slot] = update_add_q ? update_base_q.cells[slot] + update_cells_q
            : update_base_q.cells[slot] - update_cells_q;
      end
    end
  end

  // A forwarded read drops the error of the array word, because that stale word is
  // overwritten in the same cycle.
  assign forward       = read_q && update_valid_q && (read_voq_q == update_voq_q);
  assign count_rd_data = forward ? count_wr_data : ram_rd_data;
  assign count_err     = forward ? 2'b00 : ram_rd_err;

  /* verilator lint_off PINCONNECTEMPTY */
  gr_ram_1r1w #(
      .DEPTH(gr_pkg::gr_voqs(CFG)),
      .WIDTH($bits(voq_count_t)),
      .INIT (1'b1)
  ) u_count_ram (
      .clk           (clk),
      .rst_n         (rst_n),
      .wr_en         (count_wr_en),
      .wr_addr       (count_wr_addr),
      .wr_data       (count_wr_data),
      .rd_en         (count_rd_en),
      .rd_addr       (count_rd_addr),
      .rd_data       (ram_rd_data),
      .rd_err        (ram_rd_err),
      .scrub_en      (1'b0),
      .scrub_interval('0),
      .scrub_err     (),
      .scrub_hold    (),
      .init_done     (count_ready)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // FENCED VOQ SCAN
  // The scanner walks the VOQs one per cycle. A fenced VOQ from which no announced
  // packet can leave the RAM any more, and which no dequeue or link is touching, keeps
  // its cells for good, so its word is read, its cells are handed out and the word is
  // cleared. A flush that reaches a fenced VOQ waits until its cells are handed out,
  // because it clears the fence.
  assign in_flight = (deq1_valid && (deq1_voq == scan_voq_q))
      || (deq2_valid && (deq2_voq == scan_voq_q))
      || (link_valid && (link_voq == scan_voq_q))
      || (rec_read && (rec_voq == scan_voq_q));

  // VOQs already handed out
  // A fenced VOQ takes no link, and its dequeues free nothing once it is stuck, so its
  // cleared word stays empty. The scan skips it until a link or dequeue writes the word
  // again, which keeps the record intake free of reads that would find nothing.
  localparam int unsigned VOQS = gr_pkg::gr_voqs(CFG);

  logic [VOQS-1:0] counted_q;

  always_comb begin
    scan_done = 1'b0;
    for (int voq = 0; voq < VOQS; voq++) begin
      if (scan_voq_q == VOQ_W'(voq)) begin
        scan_done = counted_q[voq];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counted_q <= '0;
    end else if (reinit) begin
      counted_q <= '0;
    end else begin
      for (int voq = 0; voq < VOQS; voq++) begin
        if (scan_clear && (target_voq_q == VOQ_W'(voq))) begin
          counted_q[voq] <= 1'b1;
        end else if ((link_valid && (link_voq == VOQ_W'(voq)))
            || (deq_write && (deq2_voq == VOQ_W'(voq)))) begin
          counted_q[voq] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_state_q    <= SCAN_LOOK;
      scan_port_q     <= '0;
      scan_vc_q       <= '0;
      scan_voq_q      <= '0;
      target_vc_q     <= '0;
      target_voq_q    <= '0;
      target_flush_q  <= 1'b0;
      target_walked_q <= 1'b0;
    end else if (reinit) begin
      scan_state_q <= SCAN_LOOK;
    end else begin
      case (scan_state_q)
        SCAN_LOOK: begin
          if (flush_query && (flush_fenced || walk_stop_q)) begin
            target_vc_q     <= flush_vc;
            target_voq_q    <= flush_voq;
            target_flush_q  <= 1'b1;
            target_walked_q <= walk_stop_q;
            scan_state_q    <= SCAN_READ;
          end else begin
            if (scan_stuck && !in_flight && !scan_done) begin
              target_vc_q    <= scan_vc_q;
              target_voq_q   <= scan_voq_q;
              target_flush_q  <= 1'b0;
              target_walked_q <= 1'b0;
              scan_state_q   <= SCAN_READ;
            end
            scan_voq_q <= (scan_voq_q == VOQ_W'(gr_pkg::gr_voqs(CFG) - 1)) ? '0 : scan_voq_q + 1'b1;
            if (scan_vc_q == VC_IDX_W'(VCS - 1)) begin
              scan_vc_q   <= '0;
              scan_port_q <= (scan_port_q == PORT_W'(CFG.ports - 1)) ? '0 : scan_port_q + 1'b1;
            end else begin
              scan_vc_q <= scan_vc_q + 1'b1;
            end
          end
        end

        SCAN_READ: begin
          if (slot_start) begin
            scan_state_q <= SCAN_DATA;
          end
        end

        SCAN_DATA: scan_state_q <= SCAN_LOOK;

        default: scan_state_q <= SCAN_LOOK;
      endcase
    end
  end

  assign scan_port     = scan_port_q;
  assign scan_vc       = scan_vc_q;
  assign hand_out      = (scan_state_q == SCAN_DATA) && count_rd_ok;
  assign flush_counted = scan_clear && target_flush_q;
  assign flush_wait    = flush_query && (flush_fenced || walk_stop_q) && !flush_counted;

  // FLUSH WALK STOPPED
  // A walk stopped by a lost head or link word leaves the rest of its VOQ's cells
  // where they are. The cells the walk freed are counted per slot, taken at the stop,
  // and taken off the VOQ's word when the flush query of the same VOQ has it counted.
  always_comb begin
    walk_count = walk_count_q;
    for (int slot = 0; slot < VPC; slot++) begin
      if (flushed && (slot_of(flushed_vc) == SLOT_W'(slot))) begin
        walk_count[slot] = walk_count_q[slot] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_count_q      <= '0;
      walk_stop_count_q <= '0;
      walk_stop_q       <= 1'b0;
    end else if (reinit) begin
      walk_count_q <= '0;
      walk_stop_q  <= 1'b0;
    end else begin
      walk_count_q <= flush_query ? '0 : walk_count;
      if (flush_lost) begin
        walk_stop_q       <= 1'b1;
        walk_stop_count_q <= walk_count;
      end else if (flush_counted) begin
        walk_stop_q <= 1'b0;
      end
    end
  end

  // CELLS OUT OF USE
  // The cells of a fenced VOQ, and a dropped cell lost with its log entry, are never
  // freed. Both can come in one cycle for different VCs, so the cells are gathered
  // per VC and handed out one VC per cycle, lowest first. A free cell lost with its
  // list entry leaves the free count instead. Nothing is handed out in the cycle of
  // a reinit, which brings every cell back.
  logic [    VCS-1:0][COUNT_W-1:0] out_pending_q;
  logic [    VCS-1:0][COUNT_W-1:0] out_new;
  logic                            out_any;
  logic [   VC_W-1:0]              out_pick;
  logic                            out_free_q;

  logic [COUNT_W-1:0]              fenced_cells;
  logic [    VPC-1:0][COUNT_W-1:0] kept_cells;  // cells of the VOQ no walk freed

  always_comb begin
    for (int slot = 0; slot < VPC; slot++) begin
      kept_cells[slot] = count_rd_data.cells[slot] - (target_walked_q ? walk_stop_count_q[slot] : '0);
    end
  end

  // The kept cells are registered before they are summed, so the sums do not follow
  // the count RAM's decoder in one cycle. They move from the queued to the stranded
  // count one cycle after the read, and a reinit in that cycle drops them as it
  // brings every cell back.
  logic                         hand_q;
  logic [ VPC-1:0][COUNT_W-1:0] hand_cells_q;
  logic [VC_W-1:0]              hand_base_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hand_q <= 1'b0;
    end else begin
      hand_q <= hand_out && !reinit;
    end
  end

  always_ff @(posedge clk) begin
    if (hand_out) begin
      hand_cells_q <= kept_cells;
      hand_base_q  <= class_base(target_vc_q);
    end
  end

  always_comb begin
    fenced_cells = '0;
    for (int vc = 0; vc < VCS; vc++) begin
      out_new[vc] = COUNT_W'(lost_dropped && (lost_dropped_in_vc == VC_W'(vc)));
    end
    if (hand_q) begin
      for (int slot = 0; slot < VPC; slot++) begin
        for (int vc = 0; vc < VCS; vc++) begin
          if (hand_base_q + VC_W'(slot) == VC_W'(vc)) begin
            out_new[vc] += hand_cells_q[slot];
          end
        end
        fenced_cells += hand_cells_q[slot];
      end
    end
  end

  always_comb begin
    out_any   = 1'b0;
    out_pick  = '0;
    out_cells = '0;
    for (int vc = VCS - 1; vc >= 0; vc--) begin
      if (out_pending_q[vc] != '0) begin
        out_any   = 1'b1;
        out_pick  = VC_W'(vc);
        out_cells = out_pending_q[vc];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_pending_q <= '0;
      out_free_q    <= 1'b0;
    end else if (reinit) begin
      out_pending_q <= '0;
      out_free_q    <= 1'b0;
    end else begin
      for (int vc = 0; vc < VCS; vc++) begin
        out_pending_q[vc] <= ((out_any && (out_pick == VC_W'(vc))) ? '0 : out_pending_q[vc])
            + out_new[vc];
      end
      out_free_q <= lost_free;
    end
  end

  assign out_valid = out_any && !reinit;
  assign out_vc    = out_pick;
  assign out_free  = out_free_q && !reinit;

  // ACCOUNTING
  // Cells left in a fenced VOQ stay in the queued count until they are handed out.
  // Stranded cells are held
  // cells whose address was lost, waiting to be handed out, and out of use the cells
  // handed to the credit module. Discarded counts the cells of a reinit not yet
  // handed back.
  logic [COUNT_W-1:0] queued_q;
  logic [COUNT_W-1:0] assembly_q;
  logic [COUNT_W-1:0] stranded_q;
  logic [COUNT_W-1:0] out_of_use_q;
  logic [COUNT_W-1:0] discarded_q;
  logic [COUNT_W-1:0] linked_cells;
  logic [COUNT_W-1:0] handed_cells;
  logic [COUNT_W-1:0] held_total;

  assign linked_cells = link_valid ? COUNT_W'(link_cells) : '0;
  assign handed_cells = out_valid ? out_cells : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queued_q     <= '0;
      assembly_q   <= '0;
      stranded_q   <= '0;
      out_of_use_q <= '0;
      discarded_q  <= '0;
    end else if (reinit) begin
      queued_q     <= '0;
      assembly_q   <= '0;
      stranded_q   <= '0;
      out_of_use_q <= '0;
      discarded_q  <= queued_q + assembly_q + stranded_q;
    end else begin
      queued_q <= queued_q + linked_cells - fenced_cells - COUNT_W'(release_valid)
          - COUNT_W'(free_recycle_valid && !free_recycle_dropped);
      assembly_q <= assembly_q + COUNT_W'(take_valid) - linked_cells
          - COUNT_W'(free_recycle_valid && free_recycle_dropped) - COUNT_W'(lost_dropped);
      stranded_q <= stranded_q + fenced_cells + COUNT_W'(lost_dropped) - handed_cells;
      out_of_use_q <= out_of_use_q + handed_cells + COUNT_W'(out_free);
      discarded_q <= discarded_q - COUNT_W'(drain_valid);
    end
  end

  always_comb begin
    held_total = '0;
    for (int vc = 0; vc < VCS; vc++) begin
      held_total = held_total + held_q[vc];
    end
  end

  // ASSERTIONS
  a_capacity :
  assert property (@(posedge clk) disable iff (!rst_n)
    (free_count + queued_q + assembly_q + stranded_q + out_of_use_q + credit_count + discarded_q)
      == COUNT_W'(CFG.ibuf_cells) + debt_count)
  else
    $error(
        "gr_ibuf_account: free + queued + assembly + credits + out of use differs from capacity"
    );

  // A held cell has used its credit but not yet its address, and an unwritten cell
  // never had one. A lost free list entry leaves the list in the cycle it is read and
  // the credit module's free count two cycles later.
  a_free_list :
  assert property (@(posedge clk) disable iff (!rst_n)
    (free_cells + COUNT_W'(lost_free) + COUNT_W'(out_free_q) + debt_count) ==
        (free_count + credit_count + COUNT_W'(hold_valid) + unwritten_cells + discarded_q))
  else $error("gr_ibuf_account: free list disagrees with free and promised cells");

  a_occupancy :
  assert property (@(posedge clk) disable iff (!rst_n)
    occupied_count == (queued_q + assembly_q + stranded_q + discarded_q))
  else $error("gr_ibuf_account: per-VC occupancy disagrees with queued and assembly cells");

  a_held :
  assert property (@(posedge clk) disable iff (!rst_n) held_total == occupied_count)
  else $error("gr_ibuf_account: held cells per VC disagree with the credit module");

  a_link_class :
  assert property (@(posedge clk) disable iff (!rst_n) link_valid |-> (link_in_vc >= class_base(
      link_vc
  )) && (link_in_vc < class_base(
      link_vc
  ) + VC_W'(VPC)))
  else $error("gr_ibuf_account: packet linked into a VOQ of another class");

  a_count_cover :
  assert property (@(posedge clk) disable iff (!rst_n)
    (deq_write && count_rd_ok) |-> (count_rd_data.cells[slot_of(
      release_in_vc
  )] >= deq_cells))
  else $error("gr_ibuf_account: VOQ frees more cells of a VC than it holds");

  a_scan_port :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(scan_read && rec_read) && !(scan_clear && link_valid))
  else $error("gr_ibuf_account: the scan meets a link on the VOQ counts");

  logic walk_covered;

  always_comb begin
    walk_covered = 1'b1;
    for (int slot = 0; slot < VPC; slot++) begin
      walk_covered &= (count_rd_data.cells[slot] >= walk_stop_count_q[slot]);
    end
  end

  a_walk_cover :
  assert property (@(posedge clk) disable iff (!rst_n)
    (hand_out && target_walked_q) |-> walk_covered)
  else $error("gr_ibuf_account: a flush walk freed more cells than its VOQ held");

  logic deq_counted;

  always_comb begin
    deq_counted = 1'b0;
    for (int voq = 0; voq < VOQS; voq++) begin
      if (deq2_voq == VOQ_W'(voq)) begin
        deq_counted = counted_q[voq];
      end
    end
  end

  a_counted_frees :
  assert property (@(posedge clk) disable iff (!rst_n) deq_write |-> !deq_counted)
  else $error("gr_ibuf_account: a VOQ already handed out frees a cell");

  a_count_writes :
  assert property (@(posedge clk) disable iff (!rst_n) !(link_valid && deq_write))
  else $error("gr_ibuf_account: link and dequeue write the VOQ counts in one cycle");

  a_drain_disabled :
  assert property (@(posedge clk) disable iff (!rst_n) drain_valid |-> !crd_enable)
  else $error("gr_ibuf_account: reinit cells handed back while credits are enabled");

  a_out_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid |-> (out_cells <= held_q[out_vc[gr_pkg::gr_clog2(
      VCS
  )-1:0]]))
  else $error("gr_ibuf_account: more cells out of use than the VC holds");

endmodule
