// Credit module, held cells per arrival VC and the cell accounting of the input buffer.
module gr_ibuf_account #(
    parameter gr_pkg::gr_cfg_t CFG = gr_pkg::GR_CFG_FULL,
    parameter type crd_t = logic,
    parameter type csr_cfg_t = logic,
    localparam int unsigned VCS = gr_pkg::gr_vcs(CFG),
    localparam int unsigned COUNT_W = gr_pkg::gr_ibuf_count_w(CFG),
    localparam int unsigned CELLS_W = gr_pkg::gr_cells_w(CFG),
    localparam int unsigned VC_W = gr_pkg::GR_VC_W
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   slot_start,
    input  csr_cfg_t               cfg,
    output crd_t                   crd_grant,
    input  crd_t                   crd_release,
    input  logic                   reinit,
    input  logic                   discard,
    input  logic                   enq_idle,
    input  logic                   crd_enable,
    // Cell events
    input  logic                   take_valid,            // cell presented
    input  logic     [   VC_W-1:0] take_in_vc,
    input  logic                   release_valid,         // dequeued cell freed
    input  logic     [   VC_W-1:0] release_in_vc,
    input  logic                   link_valid,
    input  logic     [CELLS_W-1:0] link_cells,
    input  logic     [   VC_W-1:0] link_in_vc,
    input  logic                   link_lost,             // linked packet lost with its tail
    input  logic                   free_recycle_valid,
    input  logic                   free_recycle_dropped,
    input  logic     [   VC_W-1:0] free_recycle_in_vc,
    input  logic                   lost_free,
    input  logic                   lost_dropped,
    input  logic     [   VC_W-1:0] lost_dropped_in_vc,
    output logic                   drain_done,
    // Free list, for the invariants
    input  logic     [COUNT_W-1:0] free_cells,
    input  logic                   hold_valid
);

  logic               recycle_valid;
  logic [   VC_W-1:0] recycle_in_vc;
  logic               out_valid;  // cells out of use, one arrival VC per cycle
  logic [   VC_W-1:0] out_vc;
  logic [COUNT_W-1:0] out_cells;
  logic               out_free;  // one free cell lost
  logic [COUNT_W-1:0] free_count;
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

  // CELLS OUT OF USE
  // A packet linked behind a lost tail is never reached, and a dropped cell lost
  // with its log entry is never freed. Both can come in one cycle for different
  // VCs, so the cells are gathered per VC and handed out one VC per cycle, lowest
  // first. A free cell lost with its list entry leaves the free count instead.
  // Nothing is handed out in the cycle of a reinit, which brings every cell back.
  logic [ VCS-1:0][COUNT_W-1:0] out_pending_q;
  logic [ VCS-1:0][COUNT_W-1:0] out_new;
  logic                         out_any;
  logic [VC_W-1:0]              out_pick;
  logic                         out_free_q;

  always_comb begin
    for (int vc = 0; vc < VCS; vc++) begin
      out_new[vc] = COUNT_W'((link_valid && link_lost && (link_in_vc == VC_W'(vc))) ?
          link_cells : '0) + COUNT_W'(lost_dropped && (lost_dropped_in_vc == VC_W'(vc)));
    end
  end

  always_comb begin
    out_any  = 1'b0;
    out_pick = '0;
    for (int vc = VCS - 1; vc >= 0; vc--) begin
      if (out_pending_q[vc] != '0) begin
        out_any  = 1'b1;
        out_pick = VC_W'(vc);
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
  assign out_cells = out_pending_q[out_pick[gr_pkg::gr_clog2(VCS)-1:0]];
  assign out_free  = out_free_q && !reinit;

  // ACCOUNTING
  // Cells left in a fenced VOQ stay in the queued count. Stranded cells are held
  // cells whose address was lost, waiting to be handed out, and out of use the cells
  // handed to the credit module. Discarded counts the cells of a reinit not yet
  // handed back.
  logic [COUNT_W-1:0] queued_q;
  logic [COUNT_W-1:0] assembly_q;
  logic [COUNT_W-1:0] stranded_q;
  logic [COUNT_W-1:0] out_of_use_q;
  logic [COUNT_W-1:0] discarded_q;
  logic [COUNT_W-1:0] linked_cells;
  logic [COUNT_W-1:0] lost_cells;
  logic [COUNT_W-1:0] handed_cells;
  logic [COUNT_W-1:0] held_total;

  assign linked_cells = link_valid ? COUNT_W'(link_cells) : '0;
  assign lost_cells   = link_lost ? linked_cells : '0;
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
      queued_q <= queued_q + linked_cells - lost_cells - COUNT_W'(release_valid)
          - COUNT_W'(free_recycle_valid && !free_recycle_dropped);
      assembly_q <= assembly_q + COUNT_W'(take_valid) - linked_cells
          - COUNT_W'(free_recycle_valid && free_recycle_dropped) - COUNT_W'(lost_dropped);
      stranded_q <= stranded_q + lost_cells + COUNT_W'(lost_dropped) - handed_cells;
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
      == COUNT_W'(CFG.ibuf_cells))
  else
    $error(
        "gr_ibuf_account: free + queued + assembly + credits + out of use differs from capacity"
    );

  // A held cell has used its credit but not yet its address. A lost free list entry
  // leaves the credit module's free count a cycle after it leaves the list.
  a_free_list :
  assert property (@(posedge clk) disable iff (!rst_n)
    (free_cells + COUNT_W'(out_free_q)) ==
        (free_count + credit_count + COUNT_W'(hold_valid) + discarded_q))
  else $error("gr_ibuf_account: free list disagrees with free and promised cells");

  a_occupancy :
  assert property (@(posedge clk) disable iff (!rst_n)
    occupied_count == (queued_q + assembly_q + stranded_q + discarded_q))
  else $error("gr_ibuf_account: per-VC occupancy disagrees with queued and assembly cells");

  a_held :
  assert property (@(posedge clk) disable iff (!rst_n) held_total == occupied_count)
  else $error("gr_ibuf_account: held cells per VC disagree with the credit module");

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
