// Lint top of the scheduler at the configuration named by LINT_CFG.
`include "gr_typedef.svh"

`ifndef LINT_CFG
`define LINT_CFG GR_CFG_FULL
`endif

module gr_sched_lint #(
    parameter gr_pkg::gr_cfg_t CFG = gr_pkg::`LINT_CFG,
    localparam int unsigned P = CFG.ports
) (
    input  logic clk,
    input  logic rst_n,
    input  logic stimulus,
    output logic observe
);

  `GR_TYPEDEF_ALL(CFG)

  csr_cfg_t                                     cfg;
  ann_t        [P-1:0]                          ann;
  deq_t        [P-1:0]                          deq;
  xb_sel_t     [P-1:0]                          xb_sel;
  ob_free_t    [P-1:0]                          ob_free;
  csr_shadow_t                                  profile;
  logic        [P-1:0][gr_pkg::gr_vcs(CFG)-1:0] ob_fence;
  fl_cmd_t                                      fl_cmd;
  logic                                         fl_busy;

  // Every input and output bit of the unit is used, so that nothing folds away
  always_ff @(posedge clk) begin
    cfg      <= {$bits(csr_cfg_t) {stimulus}};
    ann      <= {($bits(ann_t) * P) {stimulus}};
    ob_free  <= {($bits(ob_free_t) * P) {stimulus}};
    profile  <= {$bits(csr_shadow_t) {stimulus}};
    ob_fence <= {$bits(ob_fence) {stimulus}};
    fl_cmd   <= {$bits(fl_cmd_t) {stimulus}};
  end

  assign observe = ^{deq, xb_sel, fl_busy};

  gr_sched #(
      .CFG         (CFG),
      .ann_t       (ann_t),
      .deq_t       (deq_t),
      .xb_sel_t    (xb_sel_t),
      .ob_free_t   (ob_free_t),
      .csr_cfg_t   (csr_cfg_t),
      .csr_shadow_t(csr_shadow_t),
      .fl_cmd_t    (fl_cmd_t)
  ) u_sched (
      .clk     (clk),
      .rst_n   (rst_n),
      .cfg     (cfg),
      .ann     (ann),
      .deq     (deq),
      .xb_sel  (xb_sel),
      .ob_free (ob_free),
      .profile (profile),
      .ob_fence(ob_fence),
      .fl_cmd  (fl_cmd),
      .fl_busy (fl_busy)
  );

endmodule
