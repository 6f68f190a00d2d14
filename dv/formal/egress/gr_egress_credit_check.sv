// Credit checker of the egress: the counters against the credits outstanding at the link partner.
module gr_egress_credit_check #(
    parameter gr_pkg::gr_cfg_t CFG = gr_pkg::GR_CFG_FULL,
    parameter type crd_t = logic,
    localparam int unsigned VCS = gr_pkg::gr_vcs(CFG),
    localparam int unsigned VC_INDEX_W = gr_pkg::gr_clog2(VCS),
    localparam int unsigned CELLS_W = gr_pkg::gr_cells_w(CFG),
    localparam int unsigned CREDIT_W = gr_pkg::gr_ibuf_count_w(CFG) + 1
) (
    input logic clk,
    input logic rst_n,
    input logic link_up,
    input crd_t tx_crd,
    input logic [VCS-1:0] start_select,  // one-hot VC of a start
    input logic [VCS-1:0][CELLS_W-1:0] take_cells,  // cells a start takes, per VC
    input crd_t tx_rls,
    input logic [VCS-1:0][CREDIT_W-1:0] credit_q,
    output logic [VCS-1:0][CREDIT_W-1:0] outstanding,  // at the partner, as seen at the ports
    output logic [1:0] holds
);

  localparam int unsigned WIDE = CREDIT_W + 2;

  // OUTSTANDING CREDITS
  // Granted by the partner, less the cells started and the credits given back on tx_rls.
  // Every count is void while link_up is low.
  logic [VCS-1:0][WIDE-1:0] outstanding_q;
  logic [VCS-1:0][WIDE-1:0] releasing;
  logic [VCS-1:0]           agrees;
  logic                     covered;

  always_comb begin
    for (int vc = 0; vc < VCS; vc++) begin
      releasing[vc] = (tx_rls.valid && (tx_rls.vc == gr_pkg::GR_VC_W'(vc))) ?
          WIDE'(tx_rls.count) : '0;
      outstanding[vc] = CREDIT_W'(outstanding_q[vc]);
      agrees[vc] = !link_up || (WIDE'(credit_q[vc]) + releasing[vc] == outstanding_q[vc]);
    end
    covered = 1'b1;
    for (int vc = 0; vc < VCS; vc++) begin
      covered = covered && (!start_select[vc] || (credit_q[vc] >= CREDIT_W'(take_cells[vc])));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else begin
      for (int vc = 0; vc < VCS; vc++) begin
        logic [WIDE-1:0] next;
        next = outstanding_q[vc] - releasing[vc];
        if (tx_crd.valid && (tx_crd.vc == gr_pkg::GR_VC_W'(vc))) begin
          next = next + WIDE'(tx_crd.count);
        end
        if (start_select[vc]) begin
          next = next - WIDE'(take_cells[vc]);
        end
        outstanding_q[vc] <= link_up ? next : '0;
      end
    end
  end

  // The proof reads these bits, because its front end takes no implication.
  assign holds[0] = &agrees;
  assign holds[1] = covered;

  // ASSERTIONS
  for (genvar vc = 0; vc < VCS; vc++) begin : g_assert
    a_credit_matches :
    assert property (@(posedge clk) !rst_n || agrees[vc])
    else $error("gr_egress_credit_check: VC %0d counter differs from the partner's credits", vc);
  end

  a_start_covered :
  assert property (@(posedge clk) !rst_n || covered)
  else $error("gr_egress_credit_check: packet started without credits for all its cells");

endmodule
