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
    input  logic                               clk,
    // The assertions' disable iff reads rst_n, which lint counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                               rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                               slot_phase,
    input  logic                               link_up,
    input  crd_t                               tx_crd,
    input  logic [       VCS-1:0]              head_valid,
    input  logic                               start,
    input  logic [VC_INDEX_W-1:0]              start_vc,
    input  logic [   CELLS_W-1:0]              start_cells,
    input  logic [    IDLE_W-1:0]              release_idle,
    input  logic [   COUNT_W-1:0]              release_keep,
    output logic [       VCS-1:0][MAX_CELLS:0] credit_cover,
    output crd_t                               tx_rls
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
  logic [           VCS-1:0][GR_IDLE_W-1:0] idle_q;
  logic [           VCS-1:0]                release_ready;
  logic                                     release_go;
  logic [    VC_INDEX_W-1:0]                release_vc;
  logic [GR_CRD_COUNT_W-1:0]                release_count;
  logic [      CREDIT_W-1:0]                release_excess;
  logic                                     release_pick_q;
  logic [    VC_INDEX_W-1:0]                release_vc_q;
  logic [GR_CRD_COUNT_W-1:0]                release_count_q;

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

  for (genvar vc = 0; vc < VCS; vc++) begin : g_release_ready
    assign release_ready[vc] = (release_idle != '0) && (idle_q[vc] >= release_idle) &&
        (credit_q[vc] > CREDIT_W'(release_keep));
  end

  always_comb begin
    release_vc = '0;
    for (int vc = VCS - 1; vc >= 0; vc--) begin
      if (release_ready[vc]) begin
        release_vc = VC_INDEX_W'(vc);
      end
    end
    release_excess = credit_q[release_vc] - CREDIT_W'(release_keep);
    release_count  = (release_excess > CREDIT_W'(GR_CRD_MAX)) ? GR_CRD_COUNT_W'(GR_CRD_MAX) :
        GR_CRD_COUNT_W'(release_excess);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_pick_q  <= 1'b0;
      release_vc_q    <= '0;
      release_count_q <= '0;
    end else begin
      release_pick_q  <= !slot_phase && link_up && (|release_ready);
      release_vc_q    <= release_vc;
      release_count_q <= release_count;
    end
  end

  assign release_go = slot_phase && link_up && release_pick_q && (idle_q[release_vc_q] != '0);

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
  // from the next value, which keeps the counters off the arbitration path.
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
        take = (start && (start_vc == VC_INDEX_W'(vc))) ? CREDIT_W'(start_cells) : '0;
        give_back = (release_go && (release_vc_q == VC_INDEX_W'(vc))) ?
            CREDIT_W'(release_count_q) : '0;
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
  a_credit_cover :
  assert property (@(posedge clk) disable iff (!rst_n)
    start |-> credit_q[start_vc] >= CREDIT_W'(start_cells))
  else $error("gr_egress_credit: packet started without credits for all its cells");

  for (genvar vc = 0; vc < VCS; vc++) begin : g_cover_checks
    for (genvar cells = 1; cells <= MAX_CELLS; cells++) begin : g_cover
      a_cover_matches :
      assert property (@(posedge clk) disable iff (!rst_n)
        cover_q[vc][cells] == (credit_q[vc] >= CREDIT_W'(cells)))
      else $error("gr_egress_credit: credit cover bit disagrees with the counter of VC %0d", vc);
    end
  end

  a_credit_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n)
    tx_crd.valid && link_up && (tx_crd.vc < GR_VC_W'(VCS)) |->
        ({1'b0, credit_q[tx_crd.vc[VC_INDEX_W-1:0]]} + (CREDIT_W + 1)'(tx_crd.count)) <
        (CREDIT_W + 1)'(2 ** CREDIT_W))
  else $error("gr_egress_credit: credit counter overflow");

  a_crd_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
    tx_crd.valid |-> (tx_crd.vc < GR_VC_W'(VCS)) && (tx_crd.count != '0) &&
        (tx_crd.count <= GR_CRD_COUNT_W'(GR_CRD_MAX)))
  else $error("gr_egress_credit: credit return with a bad VC or count");

  a_release_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
    tx_rls.valid |-> (tx_rls.count != '0) && (tx_rls.count <= GR_CRD_COUNT_W'(GR_CRD_MAX)))
  else $error("gr_egress_credit: credit release with a bad count");

  a_release_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    release_go |-> (credit_q[release_vc_q] >= CREDIT_W'(release_count_q)) &&
        !(start && (start_vc == release_vc_q)))
  else $error("gr_egress_credit: credits released from a VC with a packet waiting");

endmodule
