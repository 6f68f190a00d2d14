// Link credits of the egress VCs and the release of idle credits to the partner.
module gr_egress_credit #(
    parameter gr_pkg::gr_cfg_t CFG = gr_pkg::GR_CFG_FULL,
    parameter type crd_t = logic,
    localparam int unsigned VCS = gr_pkg::gr_vcs(CFG),
    localparam int unsigned MAX_CELLS = CFG.max_pkt_cells,
    localparam int unsigned VC_INDEX_W = gr_pkg::gr_clog2(VCS),
    localparam int unsigned CELLS_W = gr_pkg::gr_cells_w(CFG),
    localparam int unsigned IDLE_W = gr_pkg::GR_IDLE_W,
    localparam int unsigned COUNT_W = gr_pkg::GR_CRD_COUNT_W
) (
    input  logic                            clk,
    // The assertions' disable iff reads rst_n, which lint counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                            rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                            slot_phase,
    input  logic                            link_up,
    input  crd_t                            tx_crd,
    input  logic [    VCS-1:0]              head_valid,
    input  logic [    VCS-1:0][CELLS_W-1:0] head_cells,
    input  logic [    VCS-1:0]              start_select,  // one-hot in a start cycle
    input  logic [ IDLE_W-1:0]              release_idle,
    input  logic [COUNT_W-1:0]              release_keep,
    output logic [    VCS-1:0][MAX_CELLS:0] credit_cover,
    output crd_t                            tx_rls
);

  import gr_pkg::*;

  localparam int unsigned CREDIT_W = gr_ibuf_count_w(CFG) + 1;  // partner buffer plus headroom

  logic [VCS-1:0][CREDIT_W-1:0] credit_q;
  logic [VCS-1:0][ MAX_CELLS:0] cover_q;

  assign credit_cover = cover_q;

  // CREDIT RELEASE
  // The VC and count are picked in the first cycle of a slot and the release goes out in
  // the second, if the VC's head was still empty in the first cycle. Such a VC cannot have
  // been picked for a start, so a release never meets a take. Only returns can change its
  // count in between, so the picked count is still covered.
  logic [           VCS-1:0][     GR_IDLE_W-1:0] idle_q;
  logic [           VCS-1:0]                     idle_seen;
  logic [           VCS-1:0]                     release_ready;
  logic [           VCS-1:0]                     release_first;
  logic                                          release_go;
  logic [           VCS-1:0]                     release_give;
  logic [    VC_INDEX_W-1:0]                     release_vc;
  logic [           VCS-1:0][GR_CRD_COUNT_W-1:0] release_counts;
  logic [GR_CRD_COUNT_W-1:0]                     release_count;
  logic                                          release_pick_q;
  logic [           VCS-1:0]                     release_select_q;
  logic [    VC_INDEX_W-1:0]                     release_vc_q;
  logic [GR_CRD_COUNT_W-1:0]                     release_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_q <= '0;
    end else begin
      for (int vc = 0; vc < VCS; vc++) begin
        if (head_valid[vc]) begin
          idle_q[vc] <= '0;
        end else if (idle_q[vc] != '1) begin
          idle_q[vc] <= idle_q[vc] + 1'b1;
        end
      end
    end
  end

  // Every VC's count is formed in parallel, so the pick only selects.
  for (genvar vc = 0; vc < VCS; vc++) begin : g_release_ready
    logic [CREDIT_W-1:0] excess;

    assign excess = credit_q[vc] - CREDIT_W'(release_keep);
    assign idle_seen[vc] = (idle_q[vc] != '0);
    assign release_ready[vc] = (release_idle != '0) && (idle_q[vc] >= release_idle) &&
        (credit_q[vc] > CREDIT_W'(release_keep));
    assign release_counts[vc] = (excess > CREDIT_W'(GR_CRD_MAX)) ?
        GR_CRD_COUNT_W'(GR_CRD_MAX) : GR_CRD_COUNT_W'(excess);
  end

  // Lowest ready VC, as a one-hot select and an index.
  always_comb begin
    logic found;
    found         = 1'b0;
    release_first = '0;
    release_vc    = '0;
    release_count = '0;
    for (int vc = 0; vc < VCS; vc++) begin
      if (!found && release_ready[vc]) begin
        found             = 1'b1;
        release_first[vc] = 1'b1;
        release_vc        = VC_INDEX_W'(vc);
      end
    end
    for (int vc = 0; vc < VCS; vc++) begin
      if (release_first[vc]) begin
        release_count |= release_counts[vc];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_pick_q   <= 1'b0;
      release_select_q <= '0;
      release_vc_q     <= '0;
      release_count_q  <= '0;
    end else begin
      release_pick_q   <= !slot_phase && link_up && (|release_ready);
      release_select_q <= release_first;
      release_vc_q     <= release_vc;
      release_count_q  <= release_count;
    end
  end

  // Each VC's give-back is formed from its own select and idle flag, so no VC index
  // reaches the counter updates.
  assign release_give = (slot_phase && link_up && release_pick_q) ?
      (release_select_q & idle_seen) : '0;
  assign release_go = |release_give;

  // The record is dropped at the port if link_up has fallen since it was decided, because
  // the partner voids the counts on the same edge.
  crd_t rls_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rls_q <= '0;
    end else begin
      rls_q.valid <= release_go;
      rls_q.vc    <= release_go ? GR_VC_W'(release_vc_q) : '0;
      rls_q.count <= release_go ? release_count_q : '0;
    end
  end

  assign tx_rls = link_up ? rls_q : '0;

  // CREDITS
  // A return, a start and a release meet in one update. The cover bits are registered
  // from the next value, which keeps the counters off the arbitration path. The take comes
  // from each VC's head count registered in the first cycle of the slot, which the obuf
  // holds until the start is taken, so no head select sits in front of the subtract.
  logic [VCS-1:0][CELLS_W-1:0] head_cells_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_cells_q <= '0;
    end else begin
      head_cells_q <= head_cells;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q <= '0;
      cover_q  <= '0;
    end else begin
      for (int vc = 0; vc < VCS; vc++) begin
        logic [CREDIT_W-1:0] grant;
        logic [CREDIT_W-1:0] take;
        logic [CREDIT_W-1:0] give_back;
        logic [CREDIT_W-1:0] next;
        grant = (tx_crd.valid && (tx_crd.vc == GR_VC_W'(vc))) ? CREDIT_W'(tx_crd.count) : '0;
        take = start_select[vc] ? CREDIT_W'(head_cells_q[vc]) : '0;
        give_back = release_give[vc] ? CREDIT_W'(release_count_q) : '0;
        if (!link_up) begin
          next = '0;
        end else begin
          next = credit_q[vc] + grant - take - give_back;
        end
        credit_q[vc] <= next;
        for (int cells = 0; cells <= MAX_CELLS; cells++) begin
          cover_q[vc][cells] <= (next >= CREDIT_W'(cells));
        end
      end
    end
  end

  // ASSERTIONS
  a_start_one_vc :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(start_select))
  else $error("gr_egress_credit: start on more than one VC");

  a_release_one_vc :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(release_select_q))
  else $error("gr_egress_credit: release picked more than one VC");

  for (genvar vc = 0; vc < VCS; vc++) begin : g_vc_checks
    a_take_current :
    assert property (@(posedge clk) disable iff (!rst_n)
      start_select[vc] |-> (head_cells_q[vc] == head_cells[vc]))
    else $error("gr_egress_credit: head of VC %0d changed between pick and take", vc);

    a_credit_cover :
    assert property (@(posedge clk) disable iff (!rst_n)
      start_select[vc] |-> credit_q[vc] >= CREDIT_W'(head_cells_q[vc]))
    else $error("gr_egress_credit: packet started on VC %0d without credits for all its cells", vc);

    for (genvar cells = 1; cells <= MAX_CELLS; cells++) begin : g_cover
      a_cover_matches :
      assert property (@(posedge clk) disable iff (!rst_n)
        cover_q[vc][cells] == (credit_q[vc] >= CREDIT_W'(cells)))
      else $error("gr_egress_credit: credit cover bit disagrees with the counter of VC %0d", vc);
    end

    a_credit_no_wrap :
    assert property (@(posedge clk) disable iff (!rst_n)
      tx_crd.valid && link_up && (tx_crd.vc == GR_VC_W'(vc)) |->
          ({1'b0, credit_q[vc]} + (CREDIT_W + 1)'(tx_crd.count)) < (CREDIT_W + 1)'(2 ** CREDIT_W))
    else $error("gr_egress_credit: credit counter overflow on VC %0d", vc);

    a_release_idle :
    assert property (@(posedge clk) disable iff (!rst_n)
      release_give[vc] |-> (credit_q[vc] >= CREDIT_W'(release_count_q)) &&
          (release_vc_q == VC_INDEX_W'(vc)) && !start_select[vc])
    else $error("gr_egress_credit: credits released from VC %0d with a packet waiting", vc);
  end

  a_crd_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
    tx_crd.valid |-> (tx_crd.vc < GR_VC_W'(VCS)) && (tx_crd.count != '0) &&
        (tx_crd.count <= GR_CRD_COUNT_W'(GR_CRD_MAX)))
  else $error("gr_egress_credit: credit return with a bad VC or count");

  a_release_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
    tx_rls.valid |-> (tx_rls.count != '0) && (tx_rls.count <= GR_CRD_COUNT_W'(GR_CRD_MAX)))
  else $error("gr_egress_credit: credit release with a bad count");

endmodule
