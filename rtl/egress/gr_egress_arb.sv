// Class and VC arbitration of the egress over the heads its credits cover.
module gr_egress_arb #(
    parameter gr_pkg::gr_cfg_t CFG = gr_pkg::GR_CFG_FULL,
    parameter type ob_head_t = logic,
    localparam int unsigned VCS = gr_pkg::gr_vcs(CFG),
    localparam int unsigned CLASSES = CFG.classes,
    localparam int unsigned MAX_CELLS = CFG.max_pkt_cells,
    localparam int unsigned VC_INDEX_W = gr_pkg::gr_clog2(VCS),
    localparam int unsigned CLASS_INDEX_W = gr_pkg::gr_clog2(CLASSES),
    localparam int unsigned VPC_INDEX_W = gr_pkg::gr_clog2(CFG.vcs_per_class)
) (
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  ob_head_t [          VCS-1:0]                  head,
    input  logic     [          VCS-1:0][    MAX_CELLS:0] credit_cover,
    input  logic     [      CLASSES-1:0]                  class_strict,
    input  logic     [      CLASSES-1:0]                  deficit_ok,
    input  logic     [      CLASSES-1:0]                  refill_ok,
    input  logic     [CLASS_INDEX_W-1:0]                  class_pointer,
    input  logic     [      CLASSES-1:0][VPC_INDEX_W-1:0] vc_pointer,
    output logic                                          pick_valid,
    output logic                                          pick_drr,
    output logic     [CLASS_INDEX_W-1:0]                  pick_class,
    output logic     [   VC_INDEX_W-1:0]                  pick_vc,
    output logic     [      CLASSES-1:0][VPC_INDEX_W-1:0] vc_next,
    output logic                                          refill_only,
    output logic     [      CLASSES-1:0]                  stall,
    output logic     [      CLASSES-1:0]                  class_idle
);

  import gr_pkg::*;

  localparam int unsigned VPC = CFG.vcs_per_class;
  localparam int unsigned CELLS_W = gr_cells_w(CFG);

  // ELIGIBILITY
  // credit_cover[v][k] says that VC v holds at least k credits, so a head is checked by a mux on
  // its cell count instead of a compare. The mux selects by constant compares, because cell
  // count codes run past the last cover bit.
  logic [VCS-1:0] covered;
  logic [VCS-1:0] eligible;

  always_comb begin
    for (int vc = 0; vc < VCS; vc++) begin
      covered[vc] = 1'b0;
      for (int cells = 0; cells <= MAX_CELLS; cells++) begin
        if (head[vc].cells == CELLS_W'(cells)) begin
          covered[vc] = credit_cover[vc][cells];
        end
      end
      eligible[vc] = head[vc].valid && covered[vc];
    end
  end

  // CLASS REQUESTS
  logic [CLASSES-1:0] class_eligible;
  logic [CLASSES-1:0] strict_hit;
  logic [CLASSES-1:0] drr_eligible;
  logic [CLASSES-1:0] drr_request;
  logic [CLASSES-1:0] refill_request;
  logic               strict_any;

  for (genvar cls = 0; cls < CLASSES; cls++) begin : g_class_request
    assign class_eligible[cls] = |eligible[cls*VPC+:VPC];
    assign strict_hit[cls]     = class_strict[cls] && class_eligible[cls];
    assign drr_eligible[cls]   = !class_strict[cls] && class_eligible[cls];
  end

  assign strict_any     = |strict_hit;
  assign drr_request    = drr_eligible & deficit_ok;
  assign refill_request = drr_eligible & refill_ok;

  // CLASS ARBITERS
  logic                     drr_valid;
  logic [CLASS_INDEX_W-1:0] drr_index;
  logic                     refill_valid;
  logic [CLASS_INDEX_W-1:0] refill_index;
  /* verilator lint_off UNUSEDSIGNAL */
  // The class pointer stays on its grant, and the grant is used by index.
  logic [      CLASSES-1:0] drr_grant;
  logic [      CLASSES-1:0] refill_grant;
  logic [CLASS_INDEX_W-1:0] drr_next;
  logic [CLASS_INDEX_W-1:0] refill_next;
  /* verilator lint_on UNUSEDSIGNAL */

  gr_rr_arb #(
      .N(CLASSES)
  ) u_drr_arb (
      .request     (drr_request),
      .pointer     (class_pointer),
      .valid       (drr_valid),
      .grant       (drr_grant),
      .index       (drr_index),
      .next_pointer(drr_next)
  );

  gr_rr_arb #(
      .N(CLASSES)
  ) u_refill_arb (
      .request     (refill_request),
      .pointer     (class_pointer),
      .valid       (refill_valid),
      .grant       (refill_grant),
      .index       (refill_index),
      .next_pointer(refill_next)
  );

  // VC ARBITERS
  logic [CLASSES-1:0][VPC_INDEX_W-1:0] vc_index;

  for (genvar cls = 0; cls < CLASSES; cls++) begin : g_vc_arb
    /* verilator lint_off UNUSEDSIGNAL */
    // The class request already says whether the arbiter has a grant.
    logic           any;
    logic [VPC-1:0] grant;
    /* verilator lint_on UNUSEDSIGNAL */

    gr_rr_arb #(
        .N(VPC)
    ) u_vc_arb (
        .request     (eligible[cls*VPC+:VPC]),
        .pointer     (vc_pointer[cls]),
        .valid       (any),
        .grant       (grant),
        .index       (vc_index[cls]),
        .next_pointer(vc_next[cls])
    );
  end

  // PICK
  logic [CLASS_INDEX_W-1:0] strict_index;

  always_comb begin
    strict_index = '0;
    for (int cls = CLASSES - 1; cls >= 0; cls--) begin
      if (strict_hit[cls]) begin
        strict_index = CLASS_INDEX_W'(cls);
      end
    end
    if (strict_any) begin
      pick_class = strict_index;
    end else if (|drr_request) begin
      pick_class = drr_index;
    end else begin
      pick_class = refill_index;
    end
  end

  assign pick_valid = strict_any || drr_valid || refill_valid;
  assign pick_drr = !strict_any;
  assign pick_vc = VC_INDEX_W'(pick_class) * VC_INDEX_W'(VPC) + VC_INDEX_W'(vc_index[pick_class]);
  assign refill_only = !strict_any && !(|drr_request) && (|drr_eligible);

  // STALLS AND IDLE CLASSES
  logic [VCS-1:0] head_present;

  for (genvar vc = 0; vc < VCS; vc++) begin : g_head_present
    assign head_present[vc] = head[vc].valid;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stall      <= '0;
      class_idle <= '1;
    end else begin
      for (int cls = 0; cls < CLASSES; cls++) begin
        stall[cls]      <= |(head_present[cls*VPC+:VPC] & ~covered[cls*VPC+:VPC]);
        class_idle[cls] <= !(|head_present[cls*VPC+:VPC]);
      end
    end
  end

  // ASSERTIONS
  a_pick_range :
  assert property (@(posedge clk) disable iff (!rst_n) pick_valid |-> (32'(pick_vc) < VCS))
  else $error("gr_egress_arb: pick of a missing VC");

  a_pick_needs_eligible :
  assert property (@(posedge clk) disable iff (!rst_n) pick_valid |-> (eligible != '0))
  else $error("gr_egress_arb: pick with no eligible head");

  a_strict_first :
  assert property (@(posedge clk) disable iff (!rst_n) strict_any |-> pick_valid && !pick_drr)
  else $error("gr_egress_arb: eligible strict class not picked first");

  for (genvar vc = 0; vc < VCS; vc++) begin : g_vc_checks
    a_pick_eligible :
    assert property (@(posedge clk) disable iff (!rst_n)
      pick_valid && (pick_vc == VC_INDEX_W'(vc)) |-> eligible[vc])
    else $error("gr_egress_arb: pick of VC %0d, whose head is empty or not covered", vc);
  end

  for (genvar cls = 0; cls < CLASSES; cls++) begin : g_class_checks
    a_strict_pick :
    assert property (@(posedge clk) disable iff (!rst_n)
      pick_valid && !pick_drr && (pick_class == CLASS_INDEX_W'(cls)) |-> class_strict[cls])
    else $error("gr_egress_arb: strict pick of class %0d, which is not strict", cls);

    a_drr_pick :
    assert property (@(posedge clk) disable iff (!rst_n)
      pick_valid && pick_drr && (pick_class == CLASS_INDEX_W'(cls)) |->
          !class_strict[cls] && (deficit_ok[cls] || (refill_only && refill_ok[cls])))
    else $error("gr_egress_arb: round-robin pick of class %0d without deficit or refill", cls);

    a_idle_no_pick :
    assert property (@(posedge clk) disable iff (!rst_n)
      pick_valid && (pick_class == CLASS_INDEX_W'(cls)) |=> !class_idle[cls])
    else $error("gr_egress_arb: class %0d marked idle in the cycle after its pick", cls);
  end

endmodule
