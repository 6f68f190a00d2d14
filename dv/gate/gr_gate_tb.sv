// Reset bench of the layout build: control outputs known from an unknown start.
module gr_gate_tb;
  import gr_pkg::*;

  localparam gr_cfg_t CFG = GR_CFG_LAYOUT;
  localparam int P = CFG.ports;
  localparam int DATA_W = CFG.beat_bits;
  localparam int KEEP_W = DATA_W / 8;
  localparam int ADDR_W = GR_AXIL_ADDR_W;

  localparam int RESET_CYCLES = 8;
  localparam int WATCH_CYCLES = 64;
  localparam int AXI_TIMEOUT = 2000;
  localparam logic [ADDR_W-1:0] REG_ID = 'h0000;
  localparam logic [31:0] ID_VALUE = 32'h4752_5452;
  localparam logic [1:0] RESP_OKAY = 2'b00;

  // DUT SIGNALS
  logic clk = 1'b0;
  logic rst_n;

  logic [P-1:0] rx_tvalid;
  logic [P-1:0] rx_tready;
  logic [P-1:0][DATA_W-1:0] rx_tdata;
  logic [P-1:0][KEEP_W-1:0] rx_tkeep;
  logic [P-1:0] rx_tlast;
  logic [P-1:0][GR_TUSER_W-1:0] rx_tuser;
  logic [P-1:0] rx_crd_valid;
  logic [P-1:0][GR_VC_W-1:0] rx_crd_vc;
  logic [P-1:0][GR_CRD_COUNT_W-1:0] rx_crd_count;
  logic [P-1:0] rx_rls_valid;
  logic [P-1:0][GR_VC_W-1:0] rx_rls_vc;
  logic [P-1:0][GR_CRD_COUNT_W-1:0] rx_rls_count;

  logic [P-1:0] tx_tvalid;
  logic [P-1:0] tx_tready;
  logic [P-1:0][DATA_W-1:0] tx_tdata;
  logic [P-1:0][KEEP_W-1:0] tx_tkeep;
  logic [P-1:0] tx_tlast;
  logic [P-1:0][GR_TUSER_W-1:0] tx_tuser;
  logic [P-1:0] tx_crd_valid;
  logic [P-1:0][GR_VC_W-1:0] tx_crd_vc;
  logic [P-1:0][GR_CRD_COUNT_W-1:0] tx_crd_count;
  logic [P-1:0] tx_rls_valid;
  logic [P-1:0][GR_VC_W-1:0] tx_rls_vc;
  logic [P-1:0][GR_CRD_COUNT_W-1:0] tx_rls_count;

  logic [P-1:0] link_up;
  logic [P-1:0] port_ready;

  logic s_axil_awvalid;
  logic s_axil_awready;
  logic [ADDR_W-1:0] s_axil_awaddr;
  logic [2:0] s_axil_awprot;
  logic s_axil_wvalid;
  logic s_axil_wready;
  logic [31:0] s_axil_wdata;
  logic [3:0] s_axil_wstrb;
  logic s_axil_bvalid;
  logic s_axil_bready;
  logic [1:0] s_axil_bresp;
  logic s_axil_arvalid;
  logic s_axil_arready;
  logic [ADDR_W-1:0] s_axil_araddr;
  logic [2:0] s_axil_arprot;
  logic s_axil_rvalid;
  logic s_axil_rready;
  logic [31:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;
  logic irq;

  gr_core_layout dut (
      .clk(clk),
      .rst_n(rst_n),
      .rx_tvalid(rx_tvalid),
      .rx_tready(rx_tready),
      .rx_tdata(rx_tdata),
      .rx_tkeep(rx_tkeep),
      .rx_tlast(rx_tlast),
      .rx_tuser(rx_tuser),
      .rx_crd_valid(rx_crd_valid),
      .rx_crd_vc(rx_crd_vc),
      .rx_crd_count(rx_crd_count),
      .rx_rls_valid(rx_rls_valid),
      .rx_rls_vc(rx_rls_vc),
      .rx_rls_count(rx_rls_count),
      .tx_tvalid(tx_tvalid),
      .tx_tready(tx_tready),
      .tx_tdata(tx_tdata),
      .tx_tkeep(tx_tkeep),
      .tx_tlast(tx_tlast),
      .tx_tuser(tx_tuser),
      .tx_crd_valid(tx_crd_valid),
      .tx_crd_vc(tx_crd_vc),
      .tx_crd_count(tx_crd_count),
      .tx_rls_valid(tx_rls_valid),
      .tx_rls_vc(tx_rls_vc),
      .tx_rls_count(tx_rls_count),
      .link_up(link_up),
      .port_ready(port_ready),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_awprot(s_axil_awprot),
      .s_axil_wvalid(s_axil_wvalid),
      .s_axil_wready(s_axil_wready),
      .s_axil_wdata(s_axil_wdata),
      .s_axil_wstrb(s_axil_wstrb),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(s_axil_bready),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr(s_axil_araddr),
      .s_axil_arprot(s_axil_arprot),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(s_axil_rready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .irq(irq)
  );

  always #5 clk = !clk;

  // CHECKS
  int passed = 0;
  int failed = 0;

  function automatic void expect_known(string name, logic [P-1:0] value, string when);
    if (!$isunknown(value)) begin
      passed++;
    end else begin
      failed++;
      $error("%s: %s is %b", when, name, value);
    end
  endfunction

  function automatic void expect_low(string name, logic [P-1:0] value, string when);
    if (value === '0) begin
      passed++;
    end else begin
      failed++;
      $error("%s: %s is %b, must be low", when, name, value);
    end
  endfunction

  // Every control output must be known. The stream and register handshakes
  // must also be low while the core is held in reset and in the cycles the
  // synchronizer still holds it, because nothing has been offered yet.
  function automatic void check_outputs(string when, bit quiet);
    expect_known("rx_tready", rx_tready, when);
    expect_known("rx_crd_valid", rx_crd_valid, when);
    expect_known("tx_tvalid", tx_tvalid, when);
    expect_known("tx_rls_valid", tx_rls_valid, when);
    expect_known("port_ready", port_ready, when);
    expect_known("irq", P'(irq), when);
    expect_known("s_axil_awready", P'(s_axil_awready), when);
    expect_known("s_axil_wready", P'(s_axil_wready), when);
    expect_known("s_axil_arready", P'(s_axil_arready), when);
    expect_known("s_axil_bvalid", P'(s_axil_bvalid), when);
    expect_known("s_axil_bresp", P'(s_axil_bresp), when);
    expect_known("s_axil_rvalid", P'(s_axil_rvalid), when);
    expect_known("s_axil_rresp", P'(s_axil_rresp), when);
    if (quiet) begin
      expect_low("rx_tready", rx_tready, when);
      expect_low("rx_crd_valid", rx_crd_valid, when);
      expect_low("tx_tvalid", tx_tvalid, when);
      expect_low("s_axil_bvalid", P'(s_axil_bvalid), when);
      expect_low("s_axil_rvalid", P'(s_axil_rvalid), when);
    end
  endfunction

  // STIMULUS
  task automatic quiet_inputs();
    rx_tvalid = '0;
    rx_tdata = '0;
    rx_tkeep = '0;
    rx_tlast = '0;
    rx_tuser = '0;
    rx_rls_valid = '0;
    rx_rls_vc = '0;
    rx_rls_count = '0;
    tx_tready = '1;
    tx_crd_valid = '0;
    tx_crd_vc = '0;
    tx_crd_count = '0;
    link_up = '1;
    s_axil_awvalid = 1'b0;
    s_axil_awaddr = '0;
    s_axil_awprot = '0;
    s_axil_wvalid = 1'b0;
    s_axil_wdata = '0;
    s_axil_wstrb = '0;
    s_axil_bready = 1'b1;
    s_axil_arvalid = 1'b0;
    s_axil_araddr = '0;
    s_axil_arprot = '0;
    s_axil_rready = 1'b1;
  endtask

  // The read of ID is offered in the first cycle after reset, and every
  // control output is checked in each cycle until it is answered.
  task automatic read_id();
    int cycles = 0;
    bit answered = 1'b0;
    bit address_taken;
    logic [1:0] resp;
    logic [31:0] data;
    s_axil_araddr = REG_ID;
    s_axil_arvalid = 1'b1;
    while (!answered && cycles < AXI_TIMEOUT) begin
      @(negedge clk);
      check_outputs($sformatf("cycle %0d after reset", cycles + 1), 1'b0);
      address_taken = s_axil_arvalid && s_axil_arready === 1'b1;
      answered = s_axil_rvalid === 1'b1;
      resp = s_axil_rresp;
      data = s_axil_rdata;
      @(posedge clk);
      #1;
      if (address_taken) begin
        s_axil_arvalid = 1'b0;
      end
      cycles++;
    end
    if (answered && resp === RESP_OKAY && data === ID_VALUE) begin
      passed++;
    end else begin
      failed++;
      $error("ID read: answered %b rresp %b rdata %h after %0d cycles", answered, resp, data,
             cycles);
    end
  endtask

  initial begin
    rst_n = 1'b0;
    quiet_inputs();

    // IN RESET
    repeat (RESET_CYCLES) @(posedge clk);
    #1;
    check_outputs("in reset", 1'b1);

    // FIRST CYCLE AFTER RESET
    @(negedge clk);
    rst_n = 1'b1;
    #1;
    check_outputs("at reset release", 1'b1);
    @(posedge clk);
    #1;
    check_outputs("first cycle after reset", 1'b1);

    read_id();
    repeat (WATCH_CYCLES) begin
      @(posedge clk);
      #1;
      check_outputs("after the ID read", 1'b0);
    end

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
