// Proof harness of the scheduler at the FORMAL build, with the ibufs and obufs as free inputs.
`include "gr_typedef.svh"

module gr_sched_formal (
    input  logic          clk,
    input  logic [1023:0] free,       // a free value in every cycle
    output logic          started,
    output logic          rules_met,
    output logic [   4:0] holds
);

  localparam gr_pkg::gr_cfg_t CFG = gr_pkg::GR_CFG_FORMAL;
  localparam int unsigned P = CFG.ports;
  localparam int unsigned V = gr_pkg::gr_vcs(CFG);

  `GR_TYPEDEF_ALL(CFG)

  localparam int unsigned SETUP_W = $bits(csr_cfg_t) + $bits(csr_shadow_t);
  localparam int unsigned PORT_W = $bits(ann_t) + $bits(ob_free_t);
  localparam int unsigned FREE_W = SETUP_W + P * PORT_W;

  // RESET
  // The first cycle is in reset, every later one out of it.
  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q;

  // FREE INPUTS
  csr_cfg_t            cfg;
  csr_shadow_t         profile;
  ann_t        [P-1:0] ann;
  ob_free_t    [P-1:0] ob_free;

  assign {cfg, profile, ann, ob_free} = free[FREE_W-1:0];

  csr_cfg_t    cfg_q;
  csr_shadow_t profile_q;

  always_ff @(posedge clk) begin
    cfg_q     <= cfg;
    profile_q <= profile;
  end

  // Configuration is held and every port is enabled. Nothing is fenced or flushed.
  logic setup_met;

  assign setup_met = (!started_q || ((cfg == cfg_q) && (profile == profile_q))) &&
      (cfg.port_en == '1);

  // DESIGN
  deq_t    [P-1:0]        deq;
  xb_sel_t [P-1:0]        xb_sel;
  logic                   fl_busy;
  fl_cmd_t                fl_cmd;
  logic    [P-1:0][V-1:0] ob_fence;

  assign fl_cmd   = '0;
  assign ob_fence = '0;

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

  // CHECKER
  logic check_rules_met;

  gr_sched_match_check #(
      .CFG      (CFG),
      .ann_t    (ann_t),
      .deq_t    (deq_t),
      .ob_free_t(ob_free_t),
      .fl_cmd_t (fl_cmd_t)
  ) u_check (
      .clk      (clk),
      .rst_n    (rst_n),
      .ann      (ann),
      .deq      (deq),
      .ob_free  (ob_free),
      .ob_fence (ob_fence),
      .fl_cmd   (fl_cmd),
      .adm_count(u_sched.adm_count),
      .rules_met(check_rules_met),
      .holds    (holds)
  );

  assign started   = started_q;
  assign rules_met = setup_met && check_rules_met;

endmodule
