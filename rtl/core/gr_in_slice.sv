// Input port slice: ingress, route and input buffer of one port.
module gr_in_slice #(
    parameter gr_pkg::gr_cfg_t CFG = gr_pkg::GR_CFG_FULL,
    parameter type beat_t = logic,
    parameter type crd_t = logic,
    parameter type rt_req_t = logic,
    parameter type rt_rsp_t = logic,
    parameter type ib_cell_t = logic,
    parameter type ib_pkt_t = logic,
    parameter type ann_t = logic,
    parameter type deq_t = logic,
    parameter type cell_beat_t = logic,
    parameter type rt_wr_t = logic,
    parameter type rt_rd_t = logic,
    parameter type rt_rd_rsp_t = logic,
    parameter type drop_t = logic,
    parameter type csr_cfg_t = logic,
    parameter type csr_shadow_t = logic,
    parameter type st_pkt_t = logic,
    parameter type st_upd_t = logic,
    parameter type ecc_evt_t = logic,
    parameter type fl_cmd_t = logic,
    localparam int unsigned PORT_W = gr_pkg::gr_port_w(CFG)
) (
    input  logic                                                 clk,
    input  logic                                                 rst_n,
    input  logic        [   PORT_W-1:0]                          port_index,
    input  csr_cfg_t                                             cfg,
    input  csr_shadow_t [          1:0]                          shadow,
    input  logic                                                 init_done,
    input  logic                                                 link_up,
    output logic                                                 port_ready,
    input  logic                                                 rx_valid,
    output logic                                                 rx_ready,
    input  beat_t                                                rx_beat,
    output crd_t                                                 rx_crd,
    input  rt_wr_t                                               rt_wr,
    input  logic                                                 rt_swap,
    output logic                                                 rt_swap_busy,
    input  rt_rd_t                                               rt_rd,
    output rt_rd_rsp_t                                           rt_rd_rsp,
    input  logic        [CFG.ports-1:0][ gr_pkg::GR_DEPTH_W-1:0] depth,
    output drop_t                                                drop,
    output ann_t                                                 ann,
    input  deq_t                                                 deq,
    output cell_beat_t                                           xb_out,
    output logic                                                 route_init_done,
    output logic                                                 ibuf_init_done,
    input  crd_t                                                 rx_rls,
    input  logic        [CFG.ports-1:0][gr_pkg::gr_vcs(CFG)-1:0] ob_fence,
    input  fl_cmd_t                                              fl_cmd,
    output logic                                                 fl_busy,
    output drop_t                                                ib_drop,
    output st_upd_t                                              st_upd,
    output ecc_evt_t                                             ecc,
    output logic                                                 fenced,
    output logic                                                 fence_raised
);

  rt_req_t  rt_req;
  rt_rsp_t  rt_rsp;
  ib_cell_t ib_cell;
  ib_pkt_t  ib_pkt;
  crd_t     crd_grant;
  crd_t     crd_release;
  logic     crd_enable;
  st_pkt_t  rx_pkt;

  // INGRESS
  gr_ingress #(
      .CFG      (CFG),
      .beat_t   (beat_t),
      .crd_t    (crd_t),
      .rt_req_t (rt_req_t),
      .rt_rsp_t (rt_rsp_t),
      .ib_cell_t(ib_cell_t),
      .ib_pkt_t (ib_pkt_t),
      .drop_t   (drop_t),
      .csr_cfg_t(csr_cfg_t)
  ) u_ingress (
      .clk        (clk),
      .rst_n      (rst_n),
      .port_index (port_index),
      .cfg        (cfg),
      .init_done  (init_done),
      .link_up    (link_up),
      .port_ready (port_ready),
      .rx_valid   (rx_valid),
      .rx_ready   (rx_ready),
      .rx_beat    (rx_beat),
      .rx_crd     (rx_crd),
      .crd_grant  (crd_grant),
      .crd_enable (crd_enable),
      .rt_req     (rt_req),
      .rt_rsp     (rt_rsp),
      .ib_cell    (ib_cell),
      .ib_pkt     (ib_pkt),
      .drop       (drop),
      .rx_rls     (rx_rls),
      .crd_release(crd_release)
  );

  // ROUTE
  gr_route #(
      .CFG         (CFG),
      .rt_req_t    (rt_req_t),
      .rt_rsp_t    (rt_rsp_t),
      .rt_wr_t     (rt_wr_t),
      .rt_rd_t     (rt_rd_t),
      .rt_rd_rsp_t (rt_rd_rsp_t),
      .csr_cfg_t   (csr_cfg_t),
      .csr_shadow_t(csr_shadow_t)
  ) u_route (
      .clk       (clk),
      .rst_n     (rst_n),
      .port_index(port_index),
      .cfg       (cfg),
      .shadow    (shadow),
      .rt_wr     (rt_wr),
      .swap      (rt_swap),
      .swap_busy (rt_swap_busy),
      .rt_rd     (rt_rd),
      .rt_rd_rsp (rt_rd_rsp),
      .depth     (depth),
      .req       (rt_req),
      .rsp       (rt_rsp),
      .init_done (route_init_done)
  );

  // INPUT BUFFER
  gr_ibuf #(
      .CFG        (CFG),
      .ib_cell_t  (ib_cell_t),
      .ib_pkt_t   (ib_pkt_t),
      .crd_t      (crd_t),
      .ann_t      (ann_t),
      .deq_t      (deq_t),
      .cell_beat_t(cell_beat_t),
      .csr_cfg_t  (csr_cfg_t),
      .drop_t     (drop_t),
      .st_pkt_t   (st_pkt_t),
      .ecc_evt_t  (ecc_evt_t),
      .fl_cmd_t   (fl_cmd_t)
  ) u_ibuf (
      .clk        (clk),
      .rst_n      (rst_n),
      .port_index (port_index),
      .crd_enable (crd_enable),
      .crd_grant  (crd_grant),
      .ib_cell    (ib_cell),
      .ib_pkt     (ib_pkt),
      .ann        (ann),
      .deq        (deq),
      .xb_out     (xb_out),
      .init_done  (ibuf_init_done),
      .cfg        (cfg),
      .crd_release(crd_release),
      .ob_fence   (ob_fence),
      .fl_cmd     (fl_cmd),
      .fl_busy    (fl_busy),
      .drop       (ib_drop),
      .rx_pkt     (rx_pkt),
      .ecc        (ecc),
      .fenced     (fenced),
      .fence_raised(fence_raised)
  );

  // STATISTICS
  gr_stats_acc #(
      .CFG        (CFG),
      .OUTPUT_SIDE(1'b0),
      .st_pkt_t   (st_pkt_t),
      .drop_t     (drop_t),
      .st_upd_t   (st_upd_t)
  ) u_stats_acc (
      .clk  (clk),
      .rst_n(rst_n),
      .pkt  (rx_pkt),
      .drop ({ib_drop, drop}),
      .mark ('0),
      .stall('0),
      .upd  (st_upd)
  );

endmodule
