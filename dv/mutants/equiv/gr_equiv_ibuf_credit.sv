// Input buffer credit module with the interface types of one build, for equivalence runs.
`include "gr_typedef.svh"

module gr_equiv_ibuf_credit #(
    parameter gr_pkg::gr_cfg_t CFG = gr_pkg::GR_CFG_R8,
    localparam int unsigned VC_W = gr_pkg::GR_VC_W,
    localparam int unsigned COUNT_W = gr_pkg::gr_ibuf_count_w(CFG)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               slot_start,
    input  logic [     2047:0] cfg_bits,   // wider than any build's configuration
    input  logic               crd_enable,
    output logic [        9:0] crd_grant_bits,
    input  logic [        9:0] crd_release_bits,
    input  logic               take_valid,
    input  logic [   VC_W-1:0] take_vc,
    input  logic               release_valid,
    input  logic [   VC_W-1:0] release_vc,
    input  logic               recycle_valid,
    input  logic [   VC_W-1:0] recycle_vc,
    input  logic               fence_valid,
    input  logic [   VC_W-1:0] fence_vc,
    input  logic [COUNT_W-1:0] fence_cells,
    input  logic               lost_free,
    input  logic               restore,
    output logic [COUNT_W-1:0] free_count,
    output logic [COUNT_W-1:0] credit_count,
    output logic [COUNT_W-1:0] occupied_count
);

  `GR_TYPEDEF_ALL(CFG)

  csr_cfg_t cfg;
  crd_t     crd_grant;
  crd_t     crd_release;

  assign cfg            = csr_cfg_t'(cfg_bits);
  assign crd_release    = crd_t'(crd_release_bits);
  assign crd_grant_bits = 10'(crd_grant);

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
      .take_vc       (take_vc),
      .release_valid (release_valid),
      .release_vc    (release_vc),
      .recycle_valid (recycle_valid),
      .recycle_vc    (recycle_vc),
      .fence_valid   (fence_valid),
      .fence_vc      (fence_vc),
      .fence_cells   (fence_cells),
      .lost_free     (lost_free),
      .restore       (restore),
      .free_count    (free_count),
      .credit_count  (credit_count),
      .occupied_count(occupied_count)
  );

endmodule
