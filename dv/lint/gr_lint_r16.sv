// Lint top for the whole core at radix 16, the largest radix Verilator lints in CI memory.
module gr_lint_r16;

  import gr_pkg::*;

  localparam gr_cfg_t CFG = GR_CFG_R16;
  localparam int unsigned P = CFG.ports;

  // Inputs are left undriven on purpose, as in the full-size lint top.
  logic                                          clk;
  logic                                          rst_n;
  logic [             P-1:0]                     rx_tvalid;
  logic [             P-1:0]                     rx_tready;
  logic [             P-1:0][ CFG.beat_bits-1:0] rx_tdata;
  logic [             P-1:0][gr_keep_w(CFG)-1:0] rx_tkeep;
  logic [             P-1:0]                     rx_tlast;
  logic [             P-1:0][    GR_TUSER_W-1:0] rx_tuser;
  logic [             P-1:0]                     rx_crd_valid;
  logic [             P-1:0][       GR_VC_W-1:0] rx_crd_vc;
  logic [             P-1:0][GR_CRD_COUNT_W-1:0] rx_crd_count;
  logic [             P-1:0]                     rx_rls_valid;
  logic [             P-1:0][       GR_VC_W-1:0] rx_rls_vc;
  logic [             P-1:0][GR_CRD_COUNT_W-1:0] rx_rls_count;
  logic [             P-1:0]                     tx_tvalid;
  logic [             P-1:0]                     tx_tready;
  logic [             P-1:0][ CFG.beat_bits-1:0] tx_tdata;
  logic [             P-1:0][gr_keep_w(CFG)-1:0] tx_tkeep;
  logic [             P-1:0]                     tx_tlast;
  logic [             P-1:0][    GR_TUSER_W-1:0] tx_tuser;
  logic [             P-1:0]                     tx_crd_valid;
  logic [             P-1:0][       GR_VC_W-1:0] tx_crd_vc;
  logic [             P-1:0][GR_CRD_COUNT_W-1:0] tx_crd_count;
  logic [             P-1:0]                     tx_rls_valid;
  logic [             P-1:0][       GR_VC_W-1:0] tx_rls_vc;
  logic [             P-1:0][GR_CRD_COUNT_W-1:0] tx_rls_count;
  logic [             P-1:0]                     link_up;
  logic [             P-1:0]                     port_ready;
  logic                                          awvalid;
  logic                                          awready;
  logic [GR_AXIL_ADDR_W-1:0]                     awaddr;
  logic [               2:0]                     awprot;
  logic                                          wvalid;
  logic                                          wready;
  logic [              31:0]                     wdata;
  logic [               3:0]                     wstrb;
  logic                                          bvalid;
  logic                                          bready;
  logic [               1:0]                     bresp;
  logic                                          arvalid;
  logic                                          arready;
  logic [GR_AXIL_ADDR_W-1:0]                     araddr;
  logic [               2:0]                     arprot;
  logic                                          rvalid;
  logic                                          rready;
  logic [              31:0]                     rdata;
  logic [               1:0]                     rresp;
  logic                                          irq;

  gr_core #(
      .CFG(CFG)
  ) u_core (
      .clk           (clk),
      .rst_n         (rst_n),
      .rx_tvalid     (rx_tvalid),
      .rx_tready     (rx_tready),
      .rx_tdata      (rx_tdata),
      .rx_tkeep      (rx_tkeep),
      .rx_tlast      (rx_tlast),
      .rx_tuser      (rx_tuser),
      .rx_crd_valid  (rx_crd_valid),
      .rx_crd_vc     (rx_crd_vc),
      .rx_crd_count  (rx_crd_count),
      .rx_rls_valid  (rx_rls_valid),
      .rx_rls_vc     (rx_rls_vc),
      .rx_rls_count  (rx_rls_count),
      .tx_tvalid     (tx_tvalid),
      .tx_tready     (tx_tready),
      .tx_tdata      (tx_tdata),
      .tx_tkeep      (tx_tkeep),
      .tx_tlast      (tx_tlast),
      .tx_tuser      (tx_tuser),
      .tx_crd_valid  (tx_crd_valid),
      .tx_crd_vc     (tx_crd_vc),
      .tx_crd_count  (tx_crd_count),
      .tx_rls_valid  (tx_rls_valid),
      .tx_rls_vc     (tx_rls_vc),
      .tx_rls_count  (tx_rls_count),
      .link_up       (link_up),
      .port_ready    (port_ready),
      .s_axil_awvalid(awvalid),
      .s_axil_awready(awready),
      .s_axil_awaddr (awaddr),
      .s_axil_awprot (awprot),
      .s_axil_wvalid (wvalid),
      .s_axil_wready (wready),
      .s_axil_wdata  (wdata),
      .s_axil_wstrb  (wstrb),
      .s_axil_bvalid (bvalid),
      .s_axil_bready (bready),
      .s_axil_bresp  (bresp),
      .s_axil_arvalid(arvalid),
      .s_axil_arready(arready),
      .s_axil_araddr (araddr),
      .s_axil_arprot (arprot),
      .s_axil_rvalid (rvalid),
      .s_axil_rready (rready),
      .s_axil_rdata  (rdata),
      .s_axil_rresp  (rresp),
      .irq           (irq)
  );

endmodule
