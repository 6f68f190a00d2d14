// Lint top for the full build's port slices, crossbar and register file, at full parameters.
`include "gr_typedef.svh"

module gr_lint_full;

  import gr_pkg::*;

  localparam gr_cfg_t CFG = GR_CFG_FULL;
  localparam int unsigned P = CFG.ports;
  localparam int unsigned VCS = gr_vcs(CFG);

  `GR_TYPEDEF_ALL(CFG)

  // Inputs are left undriven on purpose: this module only gives Verilator a
  // full-size context for the units below.
  logic                               clk;
  logic                               rst_n;
  port_t                              port_index;
  csr_cfg_t                           cfg;
  csr_shadow_t [1:0]                  shadow;
  logic                               init_done;
  logic                               link_up;
  logic                               port_ready;
  logic                               rx_valid;
  logic                               rx_ready;
  beat_t                              rx_beat;
  crd_t                               rx_crd;
  rt_wr_t                             rt_wr;
  logic                               rt_swap;
  logic                               rt_swap_busy;
  rt_rd_t                             rt_rd;
  rt_rd_rsp_t                         rt_rd_rsp;
  logic        [P-1:0][GR_DEPTH_W-1:0] depth;
  drop_t                              drop;
  ann_t                               ann;
  deq_t                               deq;
  cell_beat_t                         xb_beat;
  logic                               route_init_done;
  logic                               ibuf_init_done;
  ob_free_t                           ob_free;
  logic        [GR_DEPTH_W-1:0]       out_depth;
  logic                               tx_valid;
  logic                               tx_ready;
  beat_t                              tx_beat;
  crd_t                               tx_crd;
  logic                               obuf_init_done;
  cell_beat_t  [P-1:0]                xb_in;
  xb_sel_t     [P-1:0]                xb_sel;
  cell_beat_t  [P-1:0]                xb_out;
  axil_req_t                          axil_req;
  axil_rsp_t                          axil_rsp;
  rt_rd_rsp_t                         csr_rd_rsp;
  drop_t       [P-1:0]                drops;
  logic                               irq;

  // INPUT SLICE
  gr_in_slice #(
      .CFG         (CFG),
      .beat_t      (beat_t),
      .crd_t       (crd_t),
      .rt_req_t    (rt_req_t),
      .rt_rsp_t    (rt_rsp_t),
      .ib_cell_t   (ib_cell_t),
      .ib_pkt_t    (ib_pkt_t),
      .ann_t       (ann_t),
      .deq_t       (deq_t),
      .cell_beat_t (cell_beat_t),
      .rt_wr_t     (rt_wr_t),
      .rt_rd_t     (rt_rd_t),
      .rt_rd_rsp_t (rt_rd_rsp_t),
      .drop_t      (drop_t),
      .csr_cfg_t   (csr_cfg_t),
      .csr_shadow_t(csr_shadow_t)
  ) u_in_slice (
      .clk            (clk),
      .rst_n          (rst_n),
      .port_index     (port_index),
      .cfg            (cfg),
      .shadow         (shadow),
      .init_done      (init_done),
      .link_up        (link_up),
      .port_ready     (port_ready),
      .rx_valid       (rx_valid),
      .rx_ready       (rx_ready),
      .rx_beat        (rx_beat),
      .rx_crd         (rx_crd),
      .rt_wr          (rt_wr),
      .rt_swap        (rt_swap),
      .rt_swap_busy   (rt_swap_busy),
      .rt_rd          (rt_rd),
      .rt_rd_rsp      (rt_rd_rsp),
      .depth          (depth),
      .drop           (drop),
      .ann            (ann),
      .deq            (deq),
      .xb_out         (xb_beat),
      .route_init_done(route_init_done),
      .ibuf_init_done (ibuf_init_done)
  );

  // OUTPUT SLICE
  gr_out_slice #(
      .CFG        (CFG),
      .beat_t     (beat_t),
      .crd_t      (crd_t),
      .cell_beat_t(cell_beat_t),
      .ob_free_t  (ob_free_t),
      .ob_head_t  (ob_head_t),
      .ob_rd_t    (ob_rd_t),
      .csr_cfg_t  (csr_cfg_t)
  ) u_out_slice (
      .clk           (clk),
      .rst_n         (rst_n),
      .port_index    (port_index),
      .cfg           (cfg),
      .link_up       (link_up),
      .xb_in         (xb_beat),
      .ob_free       (ob_free),
      .depth         (out_depth),
      .tx_valid      (tx_valid),
      .tx_ready      (tx_ready),
      .tx_beat       (tx_beat),
      .tx_crd        (tx_crd),
      .obuf_init_done(obuf_init_done)
  );

  // CROSSBAR
  gr_xbar #(
      .CFG        (CFG),
      .cell_beat_t(cell_beat_t),
      .xb_sel_t   (xb_sel_t)
  ) u_xbar (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_beat (xb_in),
      .sel     (xb_sel),
      .out_beat(xb_out)
  );

  // REGISTER FILE
  gr_csr #(
      .CFG         (CFG),
      .axil_req_t  (axil_req_t),
      .axil_rsp_t  (axil_rsp_t),
      .csr_cfg_t   (csr_cfg_t),
      .csr_shadow_t(csr_shadow_t),
      .rt_wr_t     (rt_wr_t),
      .rt_rd_t     (rt_rd_t),
      .rt_rd_rsp_t (rt_rd_rsp_t),
      .drop_t      (drop_t)
  ) u_csr (
      .clk         (clk),
      .rst_n       (rst_n),
      .axil_req    (axil_req),
      .axil_rsp    (axil_rsp),
      .cfg         (cfg),
      .shadow      (shadow),
      .rt_wr       (rt_wr),
      .rt_swap     (rt_swap),
      .rt_swap_busy(rt_swap_busy),
      .rt_rd       (rt_rd),
      .rt_rd_rsp   (csr_rd_rsp),
      .drop        (drops),
      .init_done   (init_done),
      .irq         (irq)
  );

endmodule
