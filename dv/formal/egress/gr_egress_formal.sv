// Proof harness of the egress credits at the FORMAL build, with the pick and the link partner as models.
`include "gr_typedef.svh"

module gr_egress_formal (
    input  logic          clk,
    input  logic [1023:0] free,       // a free value in every cycle
    output logic          started,
    output logic          rules_met,
    output logic [   5:0] holds
);

  localparam gr_pkg::gr_cfg_t CFG = gr_pkg::GR_CFG_FORMAL;
  localparam int unsigned VCS = gr_pkg::gr_vcs(CFG);
  localparam int unsigned VC_INDEX_W = gr_pkg::gr_clog2(VCS);
  localparam int unsigned CELLS_W = gr_pkg::gr_cells_w(CFG);
  localparam int unsigned MAX_CELLS = CFG.max_pkt_cells;
  localparam int unsigned CREDIT_W = gr_pkg::gr_ibuf_count_w(CFG) + 1;
  localparam int unsigned CAPACITY = CFG.ibuf_cells;  // partner cells per VC
  localparam int unsigned WIDE = CREDIT_W + 2;

  `GR_TYPEDEF_ALL(CFG)

  // RESET AND SLOT PHASE
  logic started_q = 1'b0;
  logic rst_n;
  logic slot_phase_q;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_phase_q <= 1'b0;
    end else begin
      slot_phase_q <= !slot_phase_q;
    end
  end

  // FREE INPUTS
  logic                                           link_up;
  crd_t                                           tx_crd;
  logic [                   VCS-1:0]              head_valid;
  logic                                           pick;
  logic [            VC_INDEX_W-1:0]              pick_vc;
  logic [               CELLS_W-1:0]              pick_cells;
  logic [     gr_pkg::GR_IDLE_W-1:0]              release_idle;
  logic [gr_pkg::GR_CRD_COUNT_W-1:0]              release_keep;
  logic [                   VCS-1:0][CELLS_W-1:0] drain;
  logic [                   VCS-1:0][CELLS_W-1:0] other_cells;

  localparam int unsigned CRD_W = $bits(crd_t);
  localparam int unsigned PICK_W = 1 + VC_INDEX_W + CELLS_W;
  localparam int unsigned RELEASE_W = gr_pkg::GR_IDLE_W + gr_pkg::GR_CRD_COUNT_W;
  localparam int unsigned FREE_W = 1 + CRD_W + VCS + PICK_W + RELEASE_W + 2 * VCS * CELLS_W;

  assign {link_up, tx_crd, head_valid, pick, pick_vc, pick_cells, release_idle, release_keep,
          drain, other_cells} = free[FREE_W-1:0];

  // PICK
  // As in gr_egress, a packet is picked in the first cycle of a slot from a valid head
  // that its VC's credits cover, and its credits are taken in the second cycle.
  logic                               start_q;
  logic [VC_INDEX_W-1:0]              start_vc_q;
  logic [   CELLS_W-1:0]              start_cells_q;
  logic [       VCS-1:0][MAX_CELLS:0] credit_cover;
  crd_t                               tx_rls;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_q       <= 1'b0;
      start_vc_q    <= '0;
      start_cells_q <= '0;
    end else begin
      start_q       <= pick;
      start_vc_q    <= pick_vc;
      start_cells_q <= pick_cells;
    end
  end

  // HEAD COUNTS
  // Each VC shows its head's cell count. The picked head shows the picked count, and the
  // obuf holds it until the start has taken it. Other heads change at will.
  logic [VCS-1:0]              start_select;
  logic [VCS-1:0][CELLS_W-1:0] head_cells;

  always_comb begin
    for (int vc = 0; vc < VCS; vc++) begin
      start_select[vc] = start_q && (start_vc_q == VC_INDEX_W'(vc));
      if (pick && (pick_vc == VC_INDEX_W'(vc))) begin
        head_cells[vc] = pick_cells;
      end else if (start_select[vc]) begin
        head_cells[vc] = start_cells_q;
      end else begin
        head_cells[vc] = other_cells[vc];
      end
    end
  end

  // DESIGN
  gr_egress_credit #(
      .CFG  (CFG),
      .crd_t(crd_t)
  ) u_credit (
      .clk         (clk),
      .rst_n       (rst_n),
      .slot_phase  (slot_phase_q),
      .link_up     (link_up),
      .tx_crd      (tx_crd),
      .head_valid  (head_valid),
      .head_cells  (head_cells),
      .start_select(start_select),
      .release_idle(release_idle),
      .release_keep(release_keep),
      .credit_cover(credit_cover),
      .tx_rls      (tx_rls)
  );

  // LINK PARTNER
  // Per VC, credits not yet granted and cells received and not yet freed. Both return to
  // their reset values while link_up is low, as the partner voids its grants.
  logic [VCS-1:0][WIDE-1:0] ungranted_q;
  logic [VCS-1:0][WIDE-1:0] held_q;
  logic [VCS-1:0][WIDE-1:0] releasing;

  always_comb begin
    for (int vc = 0; vc < VCS; vc++) begin
      releasing[vc] = (tx_rls.valid && (tx_rls.vc == gr_pkg::GR_VC_W'(vc))) ?
          WIDE'(tx_rls.count) : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ungranted_q <= '{default: WIDE'(CAPACITY)};
      held_q      <= '0;
    end else begin
      for (int vc = 0; vc < VCS; vc++) begin
        logic [WIDE-1:0] ungranted;
        logic [WIDE-1:0] held;
        ungranted = ungranted_q[vc] + releasing[vc] + WIDE'(drain[vc]);
        held      = held_q[vc] - WIDE'(drain[vc]);
        if (tx_crd.valid && (tx_crd.vc == gr_pkg::GR_VC_W'(vc))) begin
          ungranted = ungranted - WIDE'(tx_crd.count);
        end
        if (start_q && (start_vc_q == VC_INDEX_W'(vc))) begin
          held = held + WIDE'(start_cells_q);
        end
        ungranted_q[vc] <= link_up ? ungranted : WIDE'(CAPACITY);
        held_q[vc]      <= link_up ? held : '0;
      end
    end
  end

  // RULES OF THE NEIGHBOURS
  logic pick_ok;
  logic grant_ok;
  logic drain_ok;

  assign pick_ok = !pick || (!slot_phase_q && link_up && head_valid[pick_vc] &&
      (32'(pick_vc) < VCS) && (pick_cells != '0) && (32'(pick_cells) <= MAX_CELLS) &&
      credit_cover[pick_vc][pick_cells]);
  assign grant_ok = !tx_crd.valid || (link_up && (32'(tx_crd.vc) < VCS) &&
      (tx_crd.count != '0) && (32'(tx_crd.count) <= gr_pkg::GR_CRD_MAX) &&
      (WIDE'(tx_crd.count) <= ungranted_q[tx_crd.vc[VC_INDEX_W-1:0]]));

  always_comb begin
    drain_ok = 1'b1;
    for (int vc = 0; vc < VCS; vc++) begin
      drain_ok = drain_ok && (WIDE'(drain[vc]) <= held_q[vc]);
    end
  end

  assign rules_met = pick_ok && grant_ok && drain_ok;

  // CHECKER
  logic [VCS-1:0][CREDIT_W-1:0] outstanding;
  logic [    1:0]               check_holds;

  gr_egress_credit_check #(
      .CFG  (CFG),
      .crd_t(crd_t)
  ) u_check (
      .clk        (clk),
      .rst_n      (rst_n),
      .link_up    (link_up),
      .tx_crd     (tx_crd),
      .start_select(start_select),
      .take_cells  (u_credit.head_cells_q),
      .tx_rls     (tx_rls),
      .credit_q   (u_credit.credit_q),
      .outstanding(outstanding),
      .holds      (check_holds)
  );

  // CAPACITY
  // The egress count, a release on its way, and the partner's held and ungranted cells
  // always make up the partner's buffer.
  logic sums_match;

  always_comb begin
    sums_match = 1'b1;
    for (int vc = 0; vc < VCS; vc++) begin
      sums_match = sums_match && (!link_up || (WIDE'(u_credit.credit_q[vc]) + releasing[vc] +
          held_q[vc] + ungranted_q[vc] == WIDE'(CAPACITY)));
      sums_match = sums_match && (32'(u_credit.credit_q[vc]) <= CAPACITY) &&
          (32'(held_q[vc]) <= CAPACITY) && (32'(ungranted_q[vc]) <= CAPACITY);
    end
  end

  // HELPERS
  // Invariants of the unit that the induction needs: the cover bits follow the counters, a
  // start comes in the second cycle of a slot, and its VC has not been idle since the pick.
  logic covers_agree;
  logic start_in_phase;
  logic start_not_idle;

  always_comb begin
    covers_agree = 1'b1;
    for (int vc = 0; vc < VCS; vc++) begin
      for (int cells = 1; cells <= MAX_CELLS; cells++) begin
        covers_agree = covers_agree &&
            (credit_cover[vc][cells] == (u_credit.credit_q[vc] >= CREDIT_W'(cells)));
      end
    end
  end

  assign start_in_phase = !start_q || slot_phase_q;
  assign start_not_idle = !start_q || (u_credit.idle_q[start_vc_q] == '0);

  assign started = started_q;
  assign holds = {start_not_idle, start_in_phase, covers_agree, sums_match, check_holds};

endmodule
