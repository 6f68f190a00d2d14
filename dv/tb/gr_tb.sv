// Top-level testbench of the switching core.
`ifdef GR_TB_CFG_FULL
`define GR_TB_CFG gr_pkg::GR_CFG_FULL
`elsif GR_TB_CFG_LAYOUT
`define GR_TB_CFG gr_pkg::GR_CFG_LAYOUT
`else
`define GR_TB_CFG gr_pkg::GR_CFG_R8
`endif

module gr_tb #(
    parameter gr_pkg::gr_cfg_t CFG = `GR_TB_CFG
);
  import gr_tb_pkg::*;

  localparam int P = CFG.ports;
  localparam int DATA_W = CFG.beat_bits;
  localparam int KEEP_W = DATA_W / 8;
  localparam int BEAT_BYTES = DATA_W / 8;
  localparam int CELL_BEATS = CFG.cell_beats;
  localparam int MAX_BYTES = CFG.max_pkt_cells * BEAT_BYTES * CELL_BEATS;
  localparam int ADDR_W = 16;
  localparam int IBUF_CELLS = (P == 8 && DATA_W == 128) ? 256 : 1024;
  localparam int OBUF_CELLS = (P == 8 && DATA_W == 128) ? 256 : 512;

  localparam int WATCHDOG_CYCLES = 20000;
  localparam int RESET_MIN_CYCLES = 4;
  localparam int AXI_TIMEOUT = 4000;
  localparam int OWN_GROUP = 8'h21;
  localparam int OWN_SWITCH = 6'h05;

  // REGISTER MAP
  localparam int REG_ID = 'h0000;
  localparam int REG_BUILD = 'h0004;
  localparam int REG_STATUS = 'h0008;
  localparam int REG_CTRL = 'h000C;
  localparam int REG_IDENTITY = 'h0010;
  localparam int REG_SWAP = 'h0014;
  localparam int REG_CLASS_STRICT = 'h0018;
  localparam int REG_RELEASE = 'h001C;
  localparam int REG_IRQ_STATUS = 'h0020;
  localparam int REG_IRQ_ENABLE = 'h0024;
  localparam int REG_ECC_CTRL = 'h0028;
  localparam int REG_DROP_COUNT = 'h0040;
  localparam int REG_CLASS_PROFILE = 'h0080;
  localparam int REG_CLASS_QUANTUM = 'h0090;
  localparam int REG_THRESHOLD = 'h00A0;
  localparam int REG_ECN_THRESHOLD = 'h00B0;
  localparam int REG_UGAL_COUNT = 'h00C0;
  localparam int REG_PORT_CTRL = 'h0100;
  localparam int REG_PORT_STATUS = 'h0200;
  localparam int REG_GROUP_TABLE = 'h1000;
  localparam int REG_SWITCH_TABLE = 'h1400;
  localparam int REG_ENDPOINT_TABLE = 'h1500;
  localparam int REG_UGAL_LIST = 'h1600;
  localparam int REG_ECC_COUNT = 'h2000;
  localparam int REG_STATS = 'h8000;
  localparam int RELEASE_IDLE_DEFAULT = 'h1000;
  localparam int RELEASE_KEEP_DEFAULT = 16;
  localparam logic [31:0] IRQ_DROPS = 32'h0000_3FFF;
  localparam logic [31:0] IRQ_ALL = 32'h000F_3FFF;
  localparam logic [31:0] ID_VALUE = 32'h4752_5452;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  // DUT SIGNALS
  logic clk;
  logic rst_n;

  logic [P-1:0] rx_tvalid;
  logic [P-1:0] rx_tready;
  logic [P-1:0][DATA_W-1:0] rx_tdata;
  logic [P-1:0][KEEP_W-1:0] rx_tkeep;
  logic [P-1:0] rx_tlast;
  logic [P-1:0][4:0] rx_tuser;
  logic [P-1:0] rx_crd_valid;
  logic [P-1:0][3:0] rx_crd_vc;
  logic [P-1:0][4:0] rx_crd_count;
  logic [P-1:0] rx_rls_valid;
  logic [P-1:0][3:0] rx_rls_vc;
  logic [P-1:0][4:0] rx_rls_count;

  logic [P-1:0] tx_tvalid;
  logic [P-1:0] tx_tready;
  logic [P-1:0][DATA_W-1:0] tx_tdata;
  logic [P-1:0][KEEP_W-1:0] tx_tkeep;
  logic [P-1:0] tx_tlast;
  logic [P-1:0][4:0] tx_tuser;
  logic [P-1:0] tx_crd_valid;
  logic [P-1:0][3:0] tx_crd_vc;
  logic [P-1:0][4:0] tx_crd_count;
  logic [P-1:0] tx_rls_valid;
  logic [P-1:0][3:0] tx_rls_vc;
  logic [P-1:0][4:0] tx_rls_count;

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

  gr_core #(
      .CFG(CFG)
  ) dut (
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

  // CLOCK
  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ENVIRONMENT
  gr_tb_model model;
  gr_tb_scoreboard sb;
  gr_tb_partner partners[P];
  gr_tb_receiver receivers[P];
  gr_tb_rand rng;

  longint cycle;
  bit env_ready;
  bit running;
  bit link_want[P];
  bit in_reset_check;
  bit startup_reset;
  int reset_edges;
  int unsigned next_tag;
  int unsigned drop_base[CAUSES];
  string test_name;
  int seed;
  int iterations;

  // PORT MODELS
  always @(posedge clk) begin
    cycle = cycle + 1;
    gr_tb_log::cycle = cycle;
    if (env_ready) begin
      for (int p = 0; p < P; p++) begin
        bit link_now;
        bit link_next;
        link_now = (link_up[p] === 1'b1);
        link_next = link_want[p] && (port_ready[p] === 1'b1);

        partners[p].step(rx_tready[p] === 1'b1, rx_crd_valid[p] === 1'b1, int'(rx_crd_vc[p]),
                         int'(rx_crd_count[p]), link_now, link_next, cycle);
        rx_tvalid[p] <= partners[p].out_valid;
        rx_tdata[p] <= partners[p].out_data[DATA_W-1:0];
        rx_tkeep[p] <= partners[p].out_keep[KEEP_W-1:0];
        rx_tlast[p] <= partners[p].out_last;
        rx_tuser[p] <= partners[p].out_user;
        rx_rls_valid[p] <= partners[p].out_rls_valid;
        rx_rls_vc[p] <= 4'(partners[p].out_rls_vc);
        rx_rls_count[p] <= 5'(partners[p].out_rls_count);

        receivers[p].step(tx_tvalid[p] === 1'b1, beat_t'(tx_tdata[p]), keep_t'(tx_tkeep[p]), tx_tlast[p] === 1'b1,
                          tx_tuser[p], tx_rls_valid[p] === 1'b1, int'(tx_rls_vc[p]), int'(tx_rls_count[p]),
                          link_now, link_next, cycle);
        tx_tready[p] <= receivers[p].out_ready;
        tx_crd_valid[p] <= receivers[p].out_crd_valid;
        tx_crd_vc[p] <= 4'(receivers[p].out_crd_vc);
        tx_crd_count[p] <= 5'(receivers[p].out_crd_count);

        link_up[p] <= link_next;
        check_credit_bound(p);
      end
    end

    // nothing moves while the core is in reset
    // From a random two-state start the reset net inside the core can already be low when rst_n falls, so
    // asynchronous flops see no edge and keep their start values until the first clock edge. The start-up
    // reset is therefore checked on the values after that edge. A later reset is checked from its first edge.
    if (rst_n === 1'b1) begin
      startup_reset = 0;
      reset_edges = 0;
    end
    if (in_reset_check && rst_n === 1'b0 && (reset_edges != 0 || !startup_reset)) begin
      gr_tb_log::check(rx_tready === '0 && tx_tvalid === '0 && rx_crd_valid === '0,
                       $sformatf("stream or credit output active in reset: rx_tready %b tx_tvalid %b rx_crd_valid %b",
                                 rx_tready, tx_tvalid, rx_crd_valid));
      gr_tb_log::check(s_axil_awready !== 1'b1 && s_axil_wready !== 1'b1 && s_axil_arready !== 1'b1 &&
                       s_axil_bvalid !== 1'b1 && s_axil_rvalid !== 1'b1,
                       "AXI4-Lite ready or valid high in reset");
    end
    if (rst_n === 1'b0) reset_edges = reset_edges + 1;

    if (running && cycle - gr_tb_log::last_progress > WATCHDOG_CYCLES) begin
      gr_tb_log::fail($sformatf("watchdog: no progress for %0d cycles", WATCHDOG_CYCLES));
      dump_state();
      finish_run();
    end
  end

  // Every VC may hold its reserve, and the rest of the input buffer is the shared pool, so the credits the core
  // counts as outstanding can never exceed the buffer.
  bit credit_bound_failed[P];

  function automatic void check_credit_bound(input int p);
    int total;
    int worst;
    total = 0;
    worst = 0;
    for (int v = 0; v < VCS; v++) begin
      int count;
      count = partners[p].outstanding[v];
      total += (count > CREDIT_RESERVE) ? count : CREDIT_RESERVE;
      if (count > worst) worst = count;
    end
    if ((total > IBUF_CELLS || worst > IBUF_CELLS - (VCS - 1) * CREDIT_RESERVE) && !credit_bound_failed[p]) begin
      credit_bound_failed[p] = 1;
      gr_tb_log::fail($sformatf("input %0d: %0d credits outstanding counting reserves, one VC at %0d, buffer %0d",
                                p, total, worst, IBUF_CELLS));
    end
  endfunction

  // PROTOCOL CHECKS
  for (genvar p = 0; p < P; p++) begin : g_port_check
    property tx_hold;
      @(posedge clk) disable iff (rst_n !== 1'b1)
      tx_tvalid[p] && !tx_tready[p] |=> tx_tvalid[p] && $stable(tx_tdata[p]) && $stable(tx_tkeep[p]) &&
          $stable(tx_tlast[p]) && $stable(tx_tuser[p]);
    endproperty

    a_tx_hold :
    assert property (tx_hold)
    else gr_tb_log::fail($sformatf("port %0d tx beat changed or withdrawn before tready", p));

    a_outputs_known :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
        !$isunknown({tx_tvalid[p], rx_tready[p], rx_crd_valid[p], port_ready[p]}))
    else gr_tb_log::fail($sformatf("port %0d control output unknown", p));

    a_credit_known :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
        rx_crd_valid[p] |-> !$isunknown({rx_crd_vc[p], rx_crd_count[p]}))
    else gr_tb_log::fail($sformatf("port %0d credit grant fields unknown", p));

    a_release_known :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
        !$isunknown(tx_rls_valid[p]) && (!tx_rls_valid[p] || !$isunknown({tx_rls_vc[p], tx_rls_count[p]})))
    else gr_tb_log::fail($sformatf("port %0d credit release unknown", p));
  end

  a_b_hold :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(s_axil_bresp))
  else gr_tb_log::fail("bvalid or bresp changed before bready");

  a_r_hold :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(s_axil_rdata) && $stable(s_axil_rresp))
  else gr_tb_log::fail("rvalid or rdata changed before rready");

  a_irq_known :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) !$isunknown(irq))
  else gr_tb_log::fail("irq unknown");

  // AXI4-LITE HOST
  function automatic bit mapped(int address, bit write);
    if (address[1:0] != 2'b00) return 0;
    if (address == REG_ID || address == REG_BUILD || address == REG_STATUS) return !write;
    if (address >= REG_DROP_COUNT && address < REG_DROP_COUNT + 4 * CAUSES) return !write;
    if (address >= REG_PORT_STATUS && address < REG_PORT_STATUS + 4 * P) return !write;
    if (address >= REG_STATS && address < REG_STATS + 128 * 4 * P) return !write && (address % 128) < 64;
    if (address == REG_CTRL || address == REG_IDENTITY || address == REG_CLASS_STRICT) return 1;
    if (address == REG_SWAP || address == REG_RELEASE || address == REG_ECC_CTRL) return 1;
    if (address == REG_IRQ_STATUS || address == REG_IRQ_ENABLE) return 1;
    if (address >= REG_CLASS_PROFILE && address < REG_CLASS_PROFILE + 16) return 1;
    if (address >= REG_CLASS_QUANTUM && address < REG_CLASS_QUANTUM + 16) return 1;
    if (address >= REG_THRESHOLD && address < REG_THRESHOLD + 16) return 1;
    if (address >= REG_ECN_THRESHOLD && address < REG_ECN_THRESHOLD + 16) return 1;
    if (address == REG_UGAL_COUNT) return 1;
    if (address >= REG_PORT_CTRL && address < REG_PORT_CTRL + 4 * P) return 1;
    if (address >= REG_GROUP_TABLE && address < REG_UGAL_LIST + 4 * 256) return 1;
    if (address >= REG_ECC_COUNT && address < REG_ECC_COUNT + 32 * P) return 1;
    return 0;
  endfunction

  task automatic axil_write(input int address, input logic [31:0] data, input logic [3:0] strobe = 4'hF,
                            input bit expect_error = 0);
    bit address_done;
    bit data_done;
    longint start;
    logic [1:0] response;
    if (address == REG_SWAP && data[0] && strobe != 0 && !expect_error) model.swap_issued(cycle);
    if (!expect_error && strobe != 0) model.table_write(address, data, strobe);
    s_axil_awvalid <= 1'b1;
    s_axil_awaddr <= ADDR_W'(address);
    s_axil_wvalid <= 1'b1;
    s_axil_wdata <= data;
    s_axil_wstrb <= strobe;
    address_done = 0;
    data_done = 0;
    start = cycle;
    while (!(address_done && data_done)) begin
      @(posedge clk);
      if (s_axil_awvalid && s_axil_awready === 1'b1) begin
        address_done = 1;
        s_axil_awvalid <= 1'b0;
      end
      if (s_axil_wvalid && s_axil_wready === 1'b1) begin
        data_done = 1;
        s_axil_wvalid <= 1'b0;
      end
      if (cycle - start > AXI_TIMEOUT) begin
        gr_tb_log::fail($sformatf("write 0x%04h not accepted", address));
        s_axil_awvalid <= 1'b0;
        s_axil_wvalid <= 1'b0;
        return;
      end
    end
    s_axil_bready <= 1'b1;
    do begin
      @(posedge clk);
      if (cycle - start > AXI_TIMEOUT) begin
        gr_tb_log::fail($sformatf("write 0x%04h got no response", address));
        s_axil_bready <= 1'b0;
        return;
      end
    end while (s_axil_bvalid !== 1'b1);
    response = s_axil_bresp;
    s_axil_bready <= 1'b0;
    gr_tb_log::progress();
    gr_tb_log::check(response === (expect_error ? RESP_SLVERR : RESP_OKAY),
                     $sformatf("write 0x%04h answered %b, expected %s", address, response,
                               expect_error ? "SLVERR" : "OKAY"));
    if (address == REG_SWAP && data[0] && strobe != 0 && !expect_error) model.swap_answered(cycle);
  endtask

  task automatic axil_read(input int address, output logic [31:0] data, input bit expect_error = 0);
    longint start;
    logic [1:0] response;
    s_axil_arvalid <= 1'b1;
    s_axil_araddr <= ADDR_W'(address);
    start = cycle;
    data = 'x;
    do begin
      @(posedge clk);
      if (cycle - start > AXI_TIMEOUT) begin
        gr_tb_log::fail($sformatf("read 0x%04h not accepted", address));
        s_axil_arvalid <= 1'b0;
        return;
      end
    end while (s_axil_arready !== 1'b1);
    s_axil_arvalid <= 1'b0;
    s_axil_rready <= 1'b1;
    do begin
      @(posedge clk);
      if (cycle - start > AXI_TIMEOUT) begin
        gr_tb_log::fail($sformatf("read 0x%04h got no data", address));
        s_axil_rready <= 1'b0;
        return;
      end
    end while (s_axil_rvalid !== 1'b1);
    data = s_axil_rdata;
    response = s_axil_rresp;
    s_axil_rready <= 1'b0;
    gr_tb_log::progress();
    gr_tb_log::check(response === (expect_error ? RESP_SLVERR : RESP_OKAY),
                     $sformatf("read 0x%04h answered %b, expected %s", address, response,
                               expect_error ? "SLVERR" : "OKAY"));
    if (expect_error) gr_tb_log::check(data === 32'h0, $sformatf("refused read 0x%04h returned %h", address, data));
  endtask

  task automatic read_expect(input int address, input logic [31:0] expect_value, input logic [31:0] mask = '1);
    logic [31:0] data;
    axil_read(address, data);
    gr_tb_log::check((data & mask) === (expect_value & mask),
                     $sformatf("register 0x%04h reads %h, expected %h (mask %h)", address, data, expect_value, mask));
  endtask

  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  // RESET AND BRING-UP
  task automatic clear_bus();
    s_axil_awvalid <= 1'b0;
    s_axil_awaddr <= '0;
    s_axil_awprot <= '0;
    s_axil_wvalid <= 1'b0;
    s_axil_wdata <= '0;
    s_axil_wstrb <= '0;
    s_axil_bready <= 1'b0;
    s_axil_arvalid <= 1'b0;
    s_axil_araddr <= '0;
    s_axil_arprot <= '0;
    s_axil_rready <= 1'b0;
  endtask

  task automatic apply_reset(input int cycles);
    if (cycles < RESET_MIN_CYCLES) cycles = RESET_MIN_CYCLES;
    // Assert between edges, so the first checked edge sees outputs that have already left the last transfer.
    #2;
    in_reset_check = 1;
    rst_n = 1'b0;
    model.reset();
    sb.clear();
    foreach (partners[p]) begin
      foreach (partners[p].queue[v]) partners[p].queue[v].delete();
    end
    foreach (receivers[p]) receivers[p].core_reset = 1;
    clear_bus();
    wait_cycles(cycles);
    @(posedge clk);
    gr_tb_log::check(reset_edges >= RESET_MIN_CYCLES,
                     $sformatf("rst_n held low for %0d edges, at least %0d needed", reset_edges, RESET_MIN_CYCLES));
    rst_n <= 1'b1;
  endtask

  task automatic wait_init();
    logic [31:0] status;
    longint start;
    start = cycle;
    status = '0;
    while (status[0] !== 1'b1) begin
      axil_read(REG_STATUS, status);
      if (cycle - start > 3000) begin
        gr_tb_log::fail("STATUS.init_done not set within 3000 cycles");
        return;
      end
    end
    gr_tb_log::check(cycle - start <= 1024 + 64, $sformatf("initialization took %0d cycles", cycle - start));
  endtask

  task automatic wait_swap_idle();
    logic [31:0] status;
    longint start;
    start = cycle;
    status = 32'h4;
    while (status[2] !== 1'b0) begin
      axil_read(REG_STATUS, status);
      if (cycle - start > 3000) begin
        gr_tb_log::fail("STATUS.swap_busy stuck");
        return;
      end
    end
  endtask

  task automatic write_port(input int port, input bit enable, input int kind);
    axil_write(REG_PORT_CTRL + 4 * port, {29'd0, 2'(kind), enable});
    model.port_enable[port] = enable;
    model.port_type[port] = kind;
  endtask

  task automatic write_identity(input int group, input int switch_id);
    axil_write(REG_IDENTITY, {18'd0, 6'(switch_id), 8'(group)});
    model.own_group = group;
    model.own_switch = switch_id;
  endtask

  // Endpoint table maps endpoint e to port e mod P, the other tables get fixed patterns
  task automatic write_tables(input bit randomize_ports, input int miss_percent);
    for (int e = 0; e < 64; e++) begin
      int port;
      port = randomize_ports ? int'(rng.below(P)) : e % P;
      axil_write(REG_ENDPOINT_TABLE + 4 * e, {1'b1, 23'd0, 8'(port)});
    end
    for (int s = 0; s < 64; s++) begin
      bit valid;
      valid = !rng.chance(miss_percent);
      axil_write(REG_SWITCH_TABLE + 4 * s, {valid, 23'd0, 8'(rng.below(P))});
    end
    for (int g = 0; g < 256; g++) begin
      bit valid;
      valid = !rng.chance(miss_percent);
      axil_write(REG_GROUP_TABLE + 4 * g, {valid, 15'd0, 8'(rng.below(P)), 8'(rng.below(P))});
    end
  endtask

  task automatic write_profiles(input logic [2:0] profile0, input logic [2:0] profile1, input logic [2:0] profile2,
                                input logic [2:0] profile3);
    axil_write(REG_CLASS_PROFILE + 0, {29'd0, profile0});
    axil_write(REG_CLASS_PROFILE + 4, {29'd0, profile1});
    axil_write(REG_CLASS_PROFILE + 8, {29'd0, profile2});
    axil_write(REG_CLASS_PROFILE + 12, {29'd0, profile3});
  endtask

  task automatic swap_tables();
    axil_write(REG_SWAP, 32'h1);
    wait_swap_idle();
  endtask

  task automatic read_drop_counts(output int unsigned counts[CAUSES]);
    for (int c = 0; c < CAUSES; c++) begin
      logic [31:0] value;
      axil_read(REG_DROP_COUNT + 4 * c, value);
      counts[c] = value;
    end
  endtask

  // Mixed port types, every port enabled
  task automatic write_ports(input bit mixed_types);
    for (int p = 0; p < P; p++) write_port(p, 1'b1, mixed_types ? p % 3 : PORT_ENDPOINT);
  endtask

  task automatic bring_up(input bit random_tables, input bit mixed_types);
    logic [31:0] value;
    apply_reset(16);
    wait_init();
    read_expect(REG_ID, ID_VALUE);
    read_expect(REG_BUILD, {16'(DATA_W), 4'd3, 4'd4, 8'(P)});
    write_identity(OWN_GROUP, OWN_SWITCH);
    write_ports(mixed_types);
    write_tables(random_tables, random_tables ? 5 : 0);
    write_profiles(3'b000, 3'b001, 3'b010, 3'b101);
    swap_tables();
    axil_write(REG_CTRL, 32'(iterations));
    foreach (link_want[p]) link_want[p] = 1;
    wait_cycles(64);
    read_drop_counts(drop_base);
    axil_write(REG_IRQ_STATUS, IRQ_ALL);
    axil_write(REG_IRQ_ENABLE, IRQ_DROPS);
    gr_tb_log::progress();
  endtask

  // STIMULUS
  function automatic gr_tb_packet make_packet(input int source, input int vc, input fields_t fields,
                                              input int wire_length);
    gr_tb_packet p;
    hdr_t head;
    p = new();
    p.tag = next_tag++;
    p.source = source;
    p.wire_vc = vc;
    p.fault = "";
    p.mark = -1;
    p.minimal_only = 0;
    p.target = -1;
    p.forced_cause = -1;
    p.bytes = new[wire_length];
    head = '0;
    head[8*0+:8] = fields.group;
    head[8*1+:8] = {fields.cls, fields.switch_id};
    head[8*2+:8] = {fields.phase, fields.endpoint};
    head[8*3+:8] = {rng.chance(50) ? 1'b1 : 1'b0, fields.ce, fields.ect, fields.nonmin, fields.vc};
    head[8*4+:8] = fields.inter;
    head[8*5+:8] = fields.length[7:0];
    head[8*6+:8] = {4'(rng.below(16)), fields.length[11:8]};
    head[8*7+:32] = p.tag;
    head[8*11+:24] = 24'(rng.next());
    head = with_crc(head);
    for (int i = 0; i < wire_length; i++) p.bytes[i] = (i < HDR_BYTES) ? head[8*i+:8] : 8'(rng.next());
    return p;
  endfunction

  // A header that the endpoint table sends to one output
  function automatic fields_t to_port(input int port, input int vc, input int length);
    fields_t f;
    f = '0;
    f.group = 8'(model.own_group);
    f.switch_id = 6'(model.own_switch);
    f.endpoint = 6'(port);
    f.cls = 2'(vc / VCS_PER_CLASS);
    f.vc = 4'(vc);
    f.phase = 2'(vc % VCS_PER_CLASS);
    f.ect = rng.chance(30);
    f.length = 12'(length);
    return f;
  endfunction

  // A header drawn over every route kind
  function automatic fields_t random_fields(input int vc, input int length);
    fields_t f;
    int kind;
    f = '0;
    f.cls = 2'(vc / VCS_PER_CLASS);
    f.vc = 4'(vc);
    f.phase = rng.chance(60) ? 2'd0 : (rng.chance(70) ? 2'd1 : 2'd2);
    f.ect = rng.chance(30);
    f.ce = rng.chance(10);
    f.length = 12'(length);
    f.endpoint = 6'(rng.below(64));
    f.switch_id = 6'(rng.below(64));
    f.group = 8'(rng.below(256));
    f.inter = 8'(rng.below(256));
    kind = rng.below(100);
    if (kind < 45) begin
      f.group = 8'(model.own_group);
      f.switch_id = 6'(model.own_switch);
    end else if (kind < 65) begin
      f.group = 8'(model.own_group);
    end else if (kind < 90) begin
      if (f.group == 8'(model.own_group)) f.group = f.group + 1;
    end else if (kind < 95) begin
      f.nonmin = 1'b1;
      f.inter = 8'(model.own_group);
    end else begin
      f.nonmin = 1'b1;
    end
    return f;
  endfunction

  function automatic int random_length(input int short_percent);
    int pick;
    pick = rng.below(100);
    if (pick < short_percent) return 64;
    if (pick < short_percent + (100 - short_percent) / 2) return rng.range(16, 256);
    return rng.range(16, MAX_BYTES);
  endfunction

  function automatic void send(input gr_tb_packet p);
    partners[p.source].push(p);
  endfunction

  function automatic void set_receivers(input int stall_percent, input int round_trip_min, input int round_trip_max,
                                        input int grant_min, input int grant_max);
    foreach (receivers[p]) begin
      receivers[p].stall_percent = stall_percent;
      receivers[p].round_trip_min = round_trip_min;
      receivers[p].round_trip_max = round_trip_max;
      foreach (receivers[p].initial_grant[v]) receivers[p].initial_grant[v] = rng.range(grant_min, grant_max);
    end
  endfunction

  // Input credit round trip and partner release time, the plusargs winning over the test's choice
  function automatic void set_credit_loop(input int round_trip);
    int release_idle;
    void'($value$plusargs("credit_rtt=%d", round_trip));
    if (!$value$plusargs("release_idle=%d", release_idle)) release_idle = 512;
    foreach (partners[p]) begin
      partners[p].round_trip = round_trip;
      partners[p].release_idle = release_idle;
    end
  endfunction

  function automatic void set_gaps(input int gap_percent);
    foreach (partners[p]) partners[p].gap_percent = gap_percent;
  endfunction

  function automatic bit partners_idle();
    foreach (partners[p]) if (!partners[p].idle()) return 0;
    return 1;
  endfunction

  // Simulation speed since the last report, for the long runs
  localparam int DRAIN_REPORT_CYCLES = 20000;
  longint report_ms;
  longint report_cycle;

  task automatic report_speed(input string phase);
    longint now_ms;
    now_ms = wall_ms();
    if (report_ms != 0 && now_ms > report_ms)
      $display("[%0d] %s: %0d cycles in %0d s, %0d cycles per second", cycle, phase, cycle - report_cycle,
               (now_ms - report_ms) / 1000, (cycle - report_cycle) * 1000 / (now_ms - report_ms));
    report_ms = now_ms;
    report_cycle = cycle;
    $fflush();
  endtask

  // Wait until everything that must arrive has arrived, then a quiet tail for late or extra packets
  task automatic drain(input int timeout);
    longint start;
    start = cycle;
    forever begin
      wait_cycles(64);
      if ((cycle - start) % DRAIN_REPORT_CYCLES < 64 && cycle > start + 64)
        report_speed($sformatf("drain, %0d packets outstanding", sb.pending()));
      if (partners_idle() && !sb.any_pending()) break;
      if (cycle - start > timeout) begin
        int queued;
        queued = 0;
        foreach (partners[p]) queued += partners[p].queued();
        gr_tb_log::fail($sformatf("drain timeout after %0d cycles: %0d packets outstanding, %0d not yet sent", timeout,
                                  sb.pending(), queued));
        dump_state();
        break;
      end
      if (partners_idle()) gr_tb_log::progress();
    end
    wait_cycles(400);
  endtask

  task automatic check_counters(input bit check_irq);
    int unsigned counts[CAUSES];
    int unsigned delta[CAUSES];
    logic [31:0] status;
    logic [31:0] enable;
    read_drop_counts(counts);
    foreach (delta[c]) delta[c] = counts[c] - drop_base[c];
    axil_read(REG_IRQ_STATUS, status);
    axil_read(REG_IRQ_ENABLE, enable);
    sb.final_check(delta, status, check_irq);
    wait_cycles(2);
    gr_tb_log::check(irq === ((status & enable & IRQ_ALL) != 0),
                     $sformatf("irq is %b with IRQ_STATUS %h and IRQ_ENABLE %h", irq, status, enable));
    $display("drops counted:");
    for (int c = 0; c < CAUSES; c++) if (delta[c] != 0) $display("  %s %0d", cause_name(c), delta[c]);
  endtask

  // Port state for a stuck run
  function automatic void dump_state();
    foreach (partners[p]) begin
      string credit_text;
      credit_text = "";
      foreach (partners[p].credits[v]) credit_text = {credit_text, $sformatf(" %0d", partners[p].credits[v])};
      if (!partners[p].idle())
        $display("  input %0d: %0d packets waiting, current %s beat %0d, credits%s, link %b ready %b", p,
                 partners[p].queued(), partners[p].current == null ? "none" : partners[p].current.describe(),
                 partners[p].beat, credit_text, link_up[p], port_ready[p]);
    end
    foreach (receivers[p]) begin
      string held_text;
      held_text = "";
      foreach (receivers[p].held[v]) held_text = {held_text, $sformatf(" %0d", receivers[p].held[v])};
      $display("  output %0d: in packet %b, beats %0d, credits held by the core%s", p, receivers[p].in_packet,
               receivers[p].beats, held_text);
    end
  endfunction

  function automatic void finish_run();
    $display("%s: %0d packets arrived, %0d delivered, %0d aborted by link, %0d cut on input", test_name,
             sb.arrived.size(), sb.delivered, sb.lost_count, sb.cut_count);
    $display("cover: %0d deliveries inside a swap window, %0d with an adaptive choice, %0d on the alternate port",
             sb.cover_swap_window, sb.cover_adaptive_choice, sb.cover_alternate);
    $display("%0d passed, %0d failed", gr_tb_log::passed, gr_tb_log::failed);
    if (gr_tb_log::failed != 0) $fatal(1, "%s failed", test_name);
    $finish;
  endfunction

  // TESTS
  task automatic test_smoke();
    bring_up(0, 0);
    send(make_packet(0, 0, to_port(1, 0, 64), 64));
    drain(5000);
    check_counters(1);
    gr_tb_log::check(sb.delivered == 1, $sformatf("smoke delivered %0d packets", sb.delivered));
  endtask

  task automatic test_regs();
    logic [31:0] value;
    apply_reset(16);

    // reset values
    read_expect(REG_ID, ID_VALUE);
    read_expect(REG_CTRL, 32'h1);
    read_expect(REG_IDENTITY, 32'h0);
    read_expect(REG_CLASS_STRICT, 32'h1);
    read_expect(REG_RELEASE, 32'h0010_1000, 32'h001F_FFFF);
    read_expect(REG_IRQ_STATUS, 32'h0);
    read_expect(REG_IRQ_ENABLE, 32'h0);
    read_expect(REG_ECC_CTRL, 32'h0100_0001, 32'hFFFF_0001);
    for (int c = 0; c < 4; c++) read_expect(REG_THRESHOLD + 4 * c, 32'h303);
    for (int c = 0; c < 4; c++) read_expect(REG_ECN_THRESHOLD + 4 * c, 32'h3FF, 32'h3FF);
    for (int c = 0; c < CAUSES; c++) read_expect(REG_DROP_COUNT + 4 * c, 32'h0);
    for (int p = 0; p < P; p++) read_expect(REG_PORT_CTRL + 4 * p, 32'h0);
    wait_init();
    read_expect(REG_STATUS, 32'h1, 32'h7);
    for (int c = 0; c < 4; c++) read_expect(REG_CLASS_PROFILE + 4 * c, 32'h0);
    for (int c = 0; c < 4; c++) read_expect(REG_CLASS_QUANTUM + 4 * c, 32'h0800_0010, 32'hFFFF_00FF);
    read_expect(REG_UGAL_COUNT, 32'h1, 32'h1FF);
    read_expect(REG_GROUP_TABLE + 4 * 17, 32'h0);
    read_expect(REG_ENDPOINT_TABLE + 4 * 63, 32'h0);
    read_expect(REG_UGAL_LIST + 4 * 255, 32'h0, 32'hFF);
    for (int p = 0; p < P; p++) read_expect(REG_PORT_STATUS + 4 * p, 32'h0, 32'h0FFF_000F);
    read_expect(REG_ECC_COUNT + 32 * (P - 1) + 4 * 7, 32'h0);
    read_expect(REG_STATS + 8 * (16 * (4 * (P - 1) + 3) + 7), 32'h0);
    read_expect(REG_STATS + 8 * (16 * (4 * (P - 1) + 3) + 7) + 4, 32'h0);

    // read-write fields and strobes
    axil_write(REG_IDENTITY, 32'h0000_2A5C);
    read_expect(REG_IDENTITY, 32'h0000_2A5C, 32'h3FFF);
    axil_write(REG_IDENTITY, 32'h0000_1100, 4'b0010);
    read_expect(REG_IDENTITY, 32'h0000_115C, 32'h3FFF);
    axil_write(REG_CTRL, 32'h3);
    read_expect(REG_CTRL, 32'h3, 32'h3);
    axil_write(REG_THRESHOLD + 8, 32'h0000_0506);
    read_expect(REG_THRESHOLD + 8, 32'h0000_0506, 32'h707);
    axil_write(REG_PORT_CTRL + 4 * (P - 1), 32'h25);
    read_expect(REG_PORT_CTRL + 4 * (P - 1), 32'h25, 32'h37);
    axil_write(REG_PORT_CTRL + 4 * (P - 1), 32'h0);
    axil_write(REG_RELEASE, 32'h0008_0200);
    read_expect(REG_RELEASE, 32'h0008_0200, 32'h001F_FFFF);
    axil_write(REG_RELEASE, 32'h0010_3400, 4'b0010);
    read_expect(REG_RELEASE, 32'h0008_3400, 32'h001F_FFFF);
    axil_write(REG_RELEASE, 32'h0010_1000);
    axil_write(REG_ECC_CTRL, 32'h0040_0000, 4'b0100);
    read_expect(REG_ECC_CTRL, 32'h0140_0001, 32'hFFFF_0001);
    axil_write(REG_ECC_CTRL, 32'h0100_0001);
    axil_write(REG_ECN_THRESHOLD + 4, 32'h0000_0123);
    read_expect(REG_ECN_THRESHOLD + 4, 32'h0000_0123, 32'h3FF);
    axil_write(REG_CLASS_PROFILE + 8, 32'h0000_00A6);
    read_expect(REG_CLASS_PROFILE + 8, 32'h0000_00A6, 32'hF7);
    axil_write(REG_CLASS_QUANTUM + 12, 32'h0040_0002);
    read_expect(REG_CLASS_QUANTUM + 12, 32'h0040_0002, 32'hFFFF_00FF);
    axil_write(REG_CLASS_QUANTUM + 12, 32'h0000_0005, 4'b0001);
    read_expect(REG_CLASS_QUANTUM + 12, 32'h0040_0005, 32'hFFFF_00FF);
    axil_write(REG_UGAL_COUNT, 32'h0000_0100);
    read_expect(REG_UGAL_COUNT, 32'h0000_0100, 32'h1FF);
    axil_write(REG_IRQ_ENABLE, IRQ_ALL);
    read_expect(REG_IRQ_ENABLE, IRQ_ALL, IRQ_ALL);
    axil_write(REG_IRQ_ENABLE, 32'h0);
    axil_write(REG_ECC_COUNT + 4 * 3, 32'hFFFF_FFFF);
    read_expect(REG_ECC_COUNT + 4 * 3, 32'h0);

    // table windows write the whole word on any strobe
    axil_write(REG_GROUP_TABLE + 4 * 200, 32'h8000_0302, 4'b0001);
    read_expect(REG_GROUP_TABLE + 4 * 200, 32'h8000_0302, 32'h8000_FFFF);
    axil_write(REG_SWITCH_TABLE + 4 * 9, 32'h8000_0004);
    read_expect(REG_SWITCH_TABLE + 4 * 9, 32'h8000_0004, 32'h8000_00FF);
    axil_write(REG_UGAL_LIST + 4 * 77, 32'h0000_00C5, 4'b1000);
    read_expect(REG_UGAL_LIST + 4 * 77, 32'h0000_00C5, 32'hFF);

    // read-only and unmapped
    axil_write(REG_ID, 32'hFFFF_FFFF, 4'hF, 1);
    read_expect(REG_ID, ID_VALUE);
    axil_write(REG_DROP_COUNT, 32'h1234, 4'hF, 1);
    read_expect(REG_DROP_COUNT, 32'h0);
    axil_write(REG_DROP_COUNT + 4 * 13, 32'h1234, 4'hF, 1);
    read_expect(REG_DROP_COUNT + 4 * 13, 32'h0);
    axil_write(REG_STATUS, 32'h0, 4'hF, 1);
    axil_write(REG_PORT_STATUS, 32'h7, 4'hF, 1);
    read_expect(REG_PORT_STATUS, 32'h0, 32'h0FFF_000F);
    axil_write(REG_STATS, 32'h1, 4'hF, 1);
    axil_write(REG_STATS + 4, 32'h1, 4'hF, 1);
    read_expect(REG_STATS, 32'h0);
    axil_read(REG_DROP_COUNT + 4 * CAUSES, value, 1);
    axil_write(REG_DROP_COUNT + 4 * CAUSES, 32'h1, 4'hF, 1);
    axil_read('h002C, value, 1);
    axil_read('h00C4, value, 1);
    axil_read(REG_STATS + 8 * 8, value, 1);
    axil_read(REG_STATS + 8 * 15 + 4, value, 1);
    if (P < 64) begin
      axil_read(REG_PORT_CTRL + 4 * P, value, 1);
      axil_write(REG_PORT_CTRL + 4 * P, 32'h1, 4'hF, 1);
      axil_read(REG_PORT_STATUS + 4 * P, value, 1);
      axil_read(REG_ECC_COUNT + 32 * P, value, 1);
      axil_write(REG_ECC_COUNT + 32 * P, 32'h0, 4'hF, 1);
      axil_read(REG_STATS + 8 * 16 * 4 * P, value, 1);
    end
    axil_read(REG_UGAL_LIST + 4 * 256, value, 1);
    axil_read('h3FFC, value, 1);

    // every word of the low map reads or refuses as the map says
    for (int address = 0; address < 'h300; address += 4) begin
      if (address != REG_SWAP) axil_read(address, value, !mapped(address, 0));
    end
    axil_write('h0002, 32'h0, 4'hF, !mapped('h0002, 1));
    drain(200);
  endtask

  task automatic test_lengths();
    int stride;
    if (!$value$plusargs("stride=%d", stride)) stride = 1;
    bring_up(0, 0);
    set_receivers(10, 6, 40, 16, 32);
    for (int length = 16; length <= MAX_BYTES; length += stride) begin
      for (int p = 0; p < P; p++) begin
        int vc;
        int out;
        vc = (length + 5 * p) % VCS;
        out = (p + length) % P;
        send(make_packet(p, vc, to_port(out, vc, length), length));
      end
    end
    drain(400000);
    check_counters(1);
  endtask

  // Drop every cause at least once, alone and under a lower cause
  task automatic test_drops();
    int global_port;
    int disabled_port;
    int dead_port;
    int overrun_port;
    int link_port;
    fields_t f;
    gr_tb_packet p;
    logic [31:0] status;

    bring_up(0, 0);
    global_port = P - 1;
    disabled_port = P - 2;
    dead_port = P - 3;
    overrun_port = 4;
    link_port = 3;
    write_port(global_port, 1'b1, PORT_GLOBAL);
    write_port(disabled_port, 1'b0, PORT_ENDPOINT);
    write_port(dead_port, 1'b0, PORT_GLOBAL);
    link_want[disabled_port] = 0;
    link_want[dead_port] = 0;
    axil_write(REG_ENDPOINT_TABLE + 4 * 40, 32'h0000_0001);
    axil_write(REG_ENDPOINT_TABLE + 4 * 41, 32'h8000_00C8);
    axil_write(REG_ENDPOINT_TABLE + 4 * 42, {24'h800000, 8'(global_port)});
    axil_write(REG_ENDPOINT_TABLE + 4 * 43, {24'h800000, 8'(disabled_port)});
    axil_write(REG_ENDPOINT_TABLE + 4 * 44, {24'h800000, 8'(dead_port)});
    for (int i = 1; i <= 4; i++) begin
      axil_write(REG_GROUP_TABLE + 4 * (OWN_GROUP + i), 32'h0000_0101);
      axil_write(REG_SWITCH_TABLE + 4 * (OWN_SWITCH + i), 32'h0000_0001);
    end
    swap_tables();
    wait_cycles(50);

    for (int source = 0; source < 4; source++) begin
      int vc;
      vc = (source * 4) % VCS;
      // good
      send(make_packet(source, vc, to_port(1, vc, 200), 200));
      // ERR, and ERR over CRC
      p = make_packet(source, vc, to_port(1, vc, 100), 100);
      p.err_last = 1;
      p.fault = "err";
      send(p);
      p = make_packet(source, vc, to_port(1, vc, 300), 300);
      p.err_last = 1;
      p.bytes[15] ^= 8'h01;
      p.fault = "err+crc";
      send(p);
      // CRC, and CRC over VC
      p = make_packet(source, vc, to_port(1, vc, 64), 64);
      p.bytes[14] ^= 8'h80;
      p.fault = "crc";
      send(p);
      f = to_port(1, vc, 64);
      f.vc = 4'((vc + 1) % VCS);
      p = make_packet(source, vc, f, 64);
      p.bytes[15] ^= 8'h10;
      p.fault = "crc+vc";
      send(p);
      // VC, and VC over CLASS
      f = to_port(1, vc, 80);
      f.vc = 4'((vc + 1) % VCS);
      f.cls = 2'(((vc + 1) % VCS) / VCS_PER_CLASS);
      p = make_packet(source, vc, f, 80);
      p.fault = "vc";
      send(p);
      f = to_port(1, vc, 80);
      f.vc = 4'((vc + 3) % VCS);
      p = make_packet(source, vc, f, 80);
      p.fault = "vc+class";
      send(p);
      // CLASS, and CLASS over LENGTH
      f = to_port(1, vc, 64);
      f.cls = 2'(f.cls + 1);
      send(make_packet(source, vc, f, 64));
      f = to_port(1, vc, 8);
      f.cls = 2'(f.cls + 1);
      p = make_packet(source, vc, f, 16);
      p.fault = "class+length";
      send(p);
      // LENGTH, short and long, and LENGTH over FRAMING
      p = make_packet(source, vc, to_port(1, vc, 12), 16);
      p.fault = "length short";
      send(p);
      p = make_packet(source, vc, to_port(1, vc, MAX_BYTES + 1 + source * 100), MAX_BYTES);
      p.fault = "length long";
      send(p);
      p = make_packet(source, vc, to_port(1, vc, 0), 3 * BEAT_BYTES);
      p.fault = "length zero+framing";
      send(p);
      // FRAMING: tlast early, tlast late, last tkeep
      p = make_packet(source, vc, to_port(1, vc, 5 * BEAT_BYTES), 3 * BEAT_BYTES);
      p.fault = "tlast early";
      send(p);
      p = make_packet(source, vc, to_port(1, vc, BEAT_BYTES), 4 * BEAT_BYTES + 5);
      p.fault = "tlast late";
      send(p);
      p = make_packet(source, vc, to_port(1, vc, BEAT_BYTES + 40), BEAT_BYTES + 30);
      p.fault = "tkeep";
      send(p);
      // FRAMING over MISS
      p = make_packet(source, vc, to_port(40, vc, 2 * BEAT_BYTES), 3 * BEAT_BYTES);
      p.fault = "framing+miss";
      send(p);
      // MISS: invalid entry, port that does not exist, group and switch tables
      p = make_packet(source, vc, to_port(40, vc, 64), 64);
      p.fault = "miss invalid";
      send(p);
      p = make_packet(source, vc, to_port(41, vc, 64), 64);
      p.fault = "miss port";
      send(p);
      f = to_port(1, vc, 64);
      f.group = 8'(OWN_GROUP + 1 + source);
      p = make_packet(source, vc, f, 64);
      p.fault = "miss group";
      send(p);
      f = to_port(1, vc, 64);
      f.switch_id = 6'(OWN_SWITCH + 1 + source);
      p = make_packet(source, vc, f, 64);
      p.fault = "miss switch";
      send(p);
      // PHASE, and PHASE over DISABLED
      f = to_port(42, vc, 64);
      f.phase = 2'd2;
      p = make_packet(source, vc, f, 64);
      p.fault = "phase";
      send(p);
      f = to_port(44, vc, 64);
      f.phase = 2'd2;
      p = make_packet(source, vc, f, 64);
      p.fault = "phase+disabled";
      send(p);
      // a global hop below phase 2 is fine
      f = to_port(42, vc, 64);
      f.phase = 2'd1;
      send(make_packet(source, vc, f, 64));
      // DISABLED
      p = make_packet(source, vc, to_port(43, vc, 64), 64);
      p.fault = "disabled";
      send(p);
      send(make_packet(source, vc, to_port(2, vc, 500), 500));
    end

    // OVERRUN: a cell sent in the cycle the link comes up, before any grant
    link_want[overrun_port] = 0;
    wait_cycles(40);
    p = make_packet(overrun_port, VCS - 1, to_port(1, VCS - 1, BEAT_BYTES * 2), BEAT_BYTES * 2);
    p.force_overrun = 1;
    p.fault = "overrun";
    send(p);
    send(make_packet(overrun_port, 0, to_port(1, 0, 64), 64));
    wait_cycles(4);
    link_want[overrun_port] = 1;

    // LINK: link_up falls under a long packet
    begin
      longint start;
      start = cycle;
      while (!partners[link_port].idle() && cycle - start < 60000) @(posedge clk);
      send(make_packet(link_port, 2, to_port(1, 2, MAX_BYTES), MAX_BYTES));
      start = cycle;
      while (!(partners[link_port].current != null && partners[link_port].current.beats_accepted >= 3)) begin
        @(posedge clk);
        if (cycle - start > 5000) break;
      end
    end
    gr_tb_log::check(partners[link_port].current != null, "link drop did not land inside a packet");
    link_want[link_port] = 0;
    wait_cycles(100);
    link_want[link_port] = 1;
    send(make_packet(link_port, 2, to_port(1, 2, 256), 256));

    drain(60000);
    check_counters(1);

    // every cause seen
    begin
      int unsigned counts[CAUSES];
      read_drop_counts(counts);
      for (int c = 0; c <= CAUSE_LINK; c++)
        gr_tb_log::check(counts[c] - drop_base[c] != 0, $sformatf("no drop counted for cause %s", cause_name(c)));
    end

    // IRQ_STATUS is write-one-to-clear and irq follows the enables
    axil_read(REG_IRQ_STATUS, status);
    axil_write(REG_IRQ_ENABLE, 32'h001);
    wait_cycles(2);
    gr_tb_log::check(irq === status[0], $sformatf("irq %b with only ERR enabled, status %h", irq, status));
    axil_write(REG_IRQ_STATUS, 32'h001);
    read_expect(REG_IRQ_STATUS, status & (IRQ_DROPS & ~32'h1), IRQ_DROPS);
    wait_cycles(2);
    gr_tb_log::check(irq === 1'b0, "irq still high after its only enabled bit was cleared");
    axil_write(REG_IRQ_ENABLE, IRQ_DROPS);
    wait_cycles(2);
    gr_tb_log::check(irq === ((status & (IRQ_DROPS & ~32'h1)) != 0), "irq does not follow IRQ_ENABLE");
    axil_write(REG_IRQ_STATUS, IRQ_ALL);
    read_expect(REG_IRQ_STATUS, 32'h0, IRQ_ALL);
    wait_cycles(2);
    gr_tb_log::check(irq === 1'b0, "irq high with IRQ_STATUS clear");
  endtask

  // Hop phase 3, and adaptive and UGAL choices that must avoid a disabled port
  task automatic test_route_rules();
    int off_port;
    fields_t f;
    gr_tb_packet p;
    bring_up(0, 0);
    off_port = P - 2;
    write_port(off_port, 1'b0, PORT_ENDPOINT);
    link_want[off_port] = 0;
    axil_write(REG_GROUP_TABLE + 4 * (OWN_GROUP + 8), {16'h8000, 8'd1, 8'(off_port)});
    axil_write(REG_GROUP_TABLE + 4 * (OWN_GROUP + 9), {16'h8000, 8'(off_port), 8'd2});
    axil_write(REG_GROUP_TABLE + 4 * (OWN_GROUP + 10), {16'h8000, 8'(off_port), 8'(off_port)});
    swap_tables();
    wait_cycles(50);
    for (int source = 0; source < 4; source++) begin
      for (int cls = 0; cls < 4; cls++) begin
        int vc;
        vc = cls * VCS_PER_CLASS + source % VCS_PER_CLASS;
        f = to_port(1, vc, 64);
        f.phase = 2'd3;
        p = make_packet(source, vc, f, 64);
        p.fault = "phase 3";
        send(p);
        for (int g = 8; g <= 10; g++) begin
          f = to_port(1, vc, 128);
          f.group = 8'(OWN_GROUP + g);
          send(make_packet(source, vc, f, 128));
        end
      end
    end
    drain(20000);
    check_counters(1);
  endtask

  // Uniform or hotspot traffic; hotspot sends the given share to port 0
  task automatic random_traffic(input int packets_per_port, input int hotspot_percent);
    for (int i = 0; i < packets_per_port; i++) begin
      for (int p = 0; p < P; p++) begin
        int vc;
        int length;
        fields_t f;
        vc = rng.below(VCS);
        length = random_length(40);
        if (hotspot_percent != 0 && rng.chance(hotspot_percent)) f = to_port(0, vc, length);
        else f = random_fields(vc, length);
        send(make_packet(p, vc, f, length));
      end
    end
  endtask

  task automatic test_random();
    int packets;
    if (!$value$plusargs("packets=%d", packets)) packets = (P > 8) ? 8 : 150;
    if (!$value$plusargs("iterations=%d", iterations)) iterations = 3;
    bring_up(1, 1);
    set_receivers(20, 4, 64, 16, 40);
    set_gaps(10);
    random_traffic(packets, 0);
    drain(200000);

    // hotspot at alpha 8, with the iteration count changed under load
    for (int c = 0; c < 4; c++) axil_write(REG_THRESHOLD + 4 * c, 32'h0606);
    set_receivers(35, 4, 100, 16, 24);
    random_traffic(packets, 50);
    for (int i = 0; i < 6; i++) begin
      wait_cycles(rng.range(100, 600));
      axil_write(REG_CTRL, 32'(1 + (i + iterations) % 3));
    end
    axil_write(REG_CTRL, 32'(iterations));
    drain(400000);

    // slow partners with long credit round trips fill the output and input buffers
    for (int c = 0; c < 4; c++) axil_write(REG_THRESHOLD + 4 * c, 32'h0303);
    set_receivers(50, 200, 600, 16, 16);
    random_traffic(packets / 2, 70);
    drain(800000);
    check_counters(1);
  endtask

  // Reset under traffic, AXI4-Lite in the first cycle after reset, then traffic again
  task automatic test_reset();
    logic [31:0] value;
    bit write_done;
    bit read_done;
    longint start;

    bring_up(0, 0);
    set_receivers(20, 8, 40, 16, 24);
    for (int i = 0; i < 60; i++) begin
      for (int p = 0; p < P; p++) begin
        int vc;
        int length;
        vc = rng.below(VCS);
        length = random_length(30);
        send(make_packet(p, vc, to_port(rng.below(P), vc, length), length));
      end
    end
    wait_cycles(1200);

    // assert reset between edges and hold it
    #2;
    in_reset_check = 1;
    rst_n = 1'b0;
    model.reset();
    sb.clear();
    foreach (partners[p]) foreach (partners[p].queue[v]) partners[p].queue[v].delete();
    foreach (receivers[p]) receivers[p].core_reset = 1;
    clear_bus();
    wait_cycles(24);

    // release, with a write and a read of IRQ_ENABLE presented in the first cycle
    @(posedge clk);
    rst_n <= 1'b1;
    s_axil_awvalid <= 1'b1;
    s_axil_awaddr <= ADDR_W'(REG_IRQ_ENABLE);
    s_axil_wvalid <= 1'b1;
    s_axil_wdata <= 32'h0000_0155;
    s_axil_wstrb <= 4'hF;
    s_axil_bready <= 1'b1;
    s_axil_arvalid <= 1'b1;
    s_axil_araddr <= ADDR_W'(REG_IRQ_ENABLE);
    s_axil_rready <= 1'b1;
    write_done = 0;
    read_done = 0;
    value = 'x;
    start = cycle;
    while (!(write_done && read_done) && cycle - start < 200) begin
      @(posedge clk);
      if (s_axil_awvalid && s_axil_awready === 1'b1) s_axil_awvalid <= 1'b0;
      if (s_axil_wvalid && s_axil_wready === 1'b1) s_axil_wvalid <= 1'b0;
      if (s_axil_arvalid && s_axil_arready === 1'b1) s_axil_arvalid <= 1'b0;
      if (s_axil_bvalid === 1'b1 && !write_done) begin
        write_done = 1;
        s_axil_bready <= 1'b0;
        gr_tb_log::check(s_axil_bresp === RESP_OKAY, "first-cycle write not OKAY");
      end
      if (s_axil_rvalid === 1'b1 && !read_done) begin
        read_done = 1;
        value = s_axil_rdata;
        s_axil_rready <= 1'b0;
      end
    end
    gr_tb_log::check(write_done && read_done,
                     $sformatf("AXI4-Lite access in the first cycle after reset: write %b read %b answered",
                               write_done, read_done));
    gr_tb_log::check(value === 32'h0000_0155,
                     $sformatf("read meeting a write after reset returned %h, expected the written 00000155", value));
    clear_bus();
    in_reset_check = 0;

    // configure again and run traffic that must all arrive
    wait_init();
    read_expect(REG_ID, ID_VALUE);
    read_expect(REG_IRQ_ENABLE, 32'h155, IRQ_ALL);
    write_identity(OWN_GROUP, OWN_SWITCH);
    write_ports(0);
    write_tables(0, 0);
    write_profiles(3'b000, 3'b001, 3'b010, 3'b101);
    swap_tables();
    wait_cycles(64);
    read_drop_counts(drop_base);
    foreach (drop_base[c]) gr_tb_log::check(drop_base[c] == 0, $sformatf("DROP_COUNT[%0d] not cleared by reset", c));
    axil_write(REG_IRQ_STATUS, IRQ_ALL);
    for (int i = 0; i < 60; i++) begin
      for (int p = 0; p < P; p++) begin
        int vc;
        int length;
        vc = rng.below(VCS);
        length = random_length(30);
        send(make_packet(p, vc, to_port(rng.below(P), vc, length), length));
      end
    end
    drain(200000);
    check_counters(1);
  endtask

  // Route tables swapped under traffic
  task automatic test_swap();
    int swaps;
    logic [31:0] value;
    if (!$value$plusargs("swaps=%d", swaps)) swaps = 24;
    if (!$value$plusargs("iterations=%d", iterations)) iterations = 3;
    bring_up(1, 0);
    set_receivers(10, 4, 40, 16, 32);
    random_traffic((P > 8) ? 4 : 40, 0);
    for (int s = 0; s < swaps; s++) begin
      wait_cycles(rng.range(20, 100));
      // edit a slice of each table in the shadow bank
      for (int i = 0; i < 24; i++) begin
        int index;
        index = rng.below(256);
        axil_write(REG_GROUP_TABLE + 4 * index, {!rng.chance(5), 15'd0, 8'(rng.below(P)), 8'(rng.below(P))});
      end
      for (int i = 0; i < 16; i++) axil_write(REG_SWITCH_TABLE + 4 * rng.below(64), {1'b1, 23'd0, 8'(rng.below(P))});
      for (int e = 0; e < 64; e++) axil_write(REG_ENDPOINT_TABLE + 4 * e, {1'b1, 23'd0, 8'(rng.below(P))});
      axil_write(REG_CLASS_PROFILE + 4 * rng.below(4), {29'd0, 1'(rng.below(2)), 2'(rng.below(3))});

      // swap while a fresh burst is on the links
      random_traffic((P > 8) ? 1 : 12, 0);
      wait_cycles(rng.range(30, 200));
      axil_write(REG_SWAP, 32'h1);
      if (s % 4 == 3) axil_write(REG_SWAP, 32'h1);
      // writes straight after the swap land in the new shadow bank, one entry twice
      begin
        int index;
        index = rng.below(64);
        axil_write(REG_ENDPOINT_TABLE + 4 * index, {1'b1, 23'd0, 8'(rng.below(P))});
        axil_write(REG_ENDPOINT_TABLE + 4 * index, {1'b1, 23'd0, 8'(rng.below(P))});
        axil_write(REG_GROUP_TABLE + 4 * rng.below(256), {1'b1, 15'd0, 8'(rng.below(P)), 8'(rng.below(P))});
        read_expect(REG_ENDPOINT_TABLE + 4 * index, model.table_read(REG_ENDPOINT_TABLE + 4 * index),
                    32'h8000_00FF);
      end
      // the shadow holds a copy of the bank in force
      for (int i = 0; i < 4; i++) begin
        int address;
        address = REG_GROUP_TABLE + 4 * rng.below(256);
        read_expect(address, model.table_read(address), 32'h8000_FFFF);
      end
    end
    wait_swap_idle();
    axil_read(REG_STATUS, value);
    drain(300000);
    check_counters(1);
    $display("swap: %0d table versions", model.versions.size());
  endtask

  // link_up falls under a packet on an input and under a packet on an output
  task automatic test_link();
    int in_port;
    int out_port;
    longint start;
    bring_up(0, 0);
    set_receivers(10, 6, 30, 16, 24);
    in_port = 2;
    out_port = 6;
    for (int i = 0; i < 12; i++) begin
      send(make_packet(in_port, i % VCS, to_port(3, i % VCS, MAX_BYTES), MAX_BYTES));
      send(make_packet(4, i % VCS, to_port(out_port, i % VCS, MAX_BYTES - 8 * i), MAX_BYTES - 8 * i));
      send(make_packet(5, (i + 3) % VCS, to_port(out_port, (i + 3) % VCS, MAX_BYTES / 2), MAX_BYTES / 2));
    end

    // input side
    start = cycle;
    while (!(partners[in_port].current != null && partners[in_port].current.beats_accepted >= 5)) begin
      @(posedge clk);
      if (cycle - start > 20000) break;
    end
    gr_tb_log::check(partners[in_port].current != null, "input link drop missed its packet");
    link_want[in_port] = 0;
    wait_cycles(150);
    link_want[in_port] = 1;

    // output side
    start = cycle;
    while (!(receivers[out_port].in_packet && receivers[out_port].beats >= 4)) begin
      @(posedge clk);
      if (cycle - start > 20000) break;
    end
    gr_tb_log::check(receivers[out_port].in_packet, "output link drop missed its packet");
    link_want[out_port] = 0;
    wait_cycles(300);
    link_want[out_port] = 1;

    for (int i = 0; i < 8; i++) begin
      send(make_packet(in_port, i, to_port(out_port, i, 300), 300));
      send(make_packet(out_port, i, to_port(in_port, i, 300), 300));
    end
    drain(100000);
    check_counters(1);
    gr_tb_log::check(sb.cut_count >= 1, "no input packet was cut by link_up");
    gr_tb_log::check(receivers[out_port].aborted >= 1, "no output packet was aborted by link_up");
  endtask

  // Short case: one input link drop in mid-packet, then two packets on the same input
  task automatic test_link_rx();
    longint start;
    bring_up(0, 0);
    send(make_packet(0, 0, to_port(1, 0, MAX_BYTES), MAX_BYTES));
    start = cycle;
    while (!(partners[0].current != null && partners[0].current.beats_accepted >= 3) && cycle - start < 5000)
      @(posedge clk);
    link_want[0] = 0;
    wait_cycles(100);
    link_want[0] = 1;
    wait_cycles(100);
    send(make_packet(0, 0, to_port(1, 0, 256), 256));
    send(make_packet(0, 1, to_port(1, 1, 256), 256));
    drain(5000);
    check_counters(1);
    gr_tb_log::check(sb.cut_count == 1, "link_up did not fall inside the packet");
  endtask

  // Idle switch, one 64-byte packet, first rx beat accepted to first tx beat valid
  task automatic test_latency();
    int worst;
    bring_up(0, 0);
    set_receivers(0, 4, 4, 16, 16);
    worst = 0;
    for (int i = 0; i < 4; i++) begin
      int source;
      int target;
      source = (i * 5) % P;
      target = (i * 11 + 1) % P;
      if (target == source) target = (target + 1) % P;
      wait_cycles(200);
      send(make_packet(source, 0, to_port(target, 0, 64), 64));
      drain(5000);
      $display("latency port %0d to port %0d: %0d cycles", source, target, sb.latency_last);
      if (sb.latency_last > worst) worst = sb.latency_last;
    end
    $display("latency: %0d cycles worst, limit 32", worst);
    gr_tb_log::check(sb.delivered == 4, "latency packets not delivered");
    gr_tb_log::check(worst <= 32, $sformatf("latency %0d cycles is over the limit of 32", worst));
    check_counters(1);
  endtask

  // Simulated cycles per wall-clock second under uniform load
  function automatic longint wall_ms();
    int fd;
    longint value;
    string file;
    // The clock is read through a scratch file in /tmp so that nothing lands in the working directory.
    file = $sformatf("/tmp/gr_tb_clock_%0d_%0d.txt", seed, P);
    void'($system($sformatf("date +%%s%%3N > %s", file)));
    fd = $fopen(file, "r");
    value = 0;
    if (fd != 0) begin
      void'($fscanf(fd, "%d", value));
      $fclose(fd);
    end
    void'($system($sformatf("rm -f %s", file)));
    return value;
  endfunction

  task automatic test_speed();
    int cycles;
    longint start_ms;
    longint stop_ms;
    longint start_cycle;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 2000;
    bring_up(0, 0);
    set_receivers(5, 8, 30, 16, 32);
    for (int i = 0; i < 40; i++) begin
      for (int p = 0; p < P; p++) begin
        int vc;
        int length;
        vc = rng.below(VCS);
        length = 64 + 64 * rng.below(4);
        send(make_packet(p, vc, to_port(rng.below(P), vc, length), length));
      end
    end
    wait_cycles(100);
    start_ms = wall_ms();
    start_cycle = cycle;
    wait_cycles(cycles);
    stop_ms = wall_ms();
    $display("speed: %0d cycles in %0d ms, %0d cycles per second (%0d ports)", cycle - start_cycle,
             stop_ms - start_ms, (stop_ms > start_ms) ? (cycle - start_cycle) * 1000 / (stop_ms - start_ms) : 0, P);
    gr_tb_log::check(stop_ms > start_ms, "wall clock not readable");
    drain(200000);
    check_counters(1);
  endtask

  // TARGET TESTS
  // A 64-byte packet with its line overhead, in pacing units
  localparam int SHORT_PACKET_COST = (64 + LINE_OVERHEAD_BYTES) * PACE_BYTE_COST;

  function automatic void set_pacing(input bit on);
    foreach (partners[p]) begin
      partners[p].paced = on;
      partners[p].pace_budget = 0;
    end
  endfunction

  // Bernoulli draw that offers load_percent of the line rate in 64-byte packets
  function automatic bit offer_now(input gr_tb_rand source, input int load_percent);
    return source.below(100 * SHORT_PACKET_COST) < load_percent * PACE_CYCLE_GAIN;
  endfunction

  function automatic gr_tb_packet offer(input int source, input int vc, input int target, input int length);
    gr_tb_packet p;
    p = make_packet(source, vc, to_port(target, vc, length), length);
    p.t_offer = cycle;
    send(p);
    return p;
  endfunction

  // Keep a VC of an input backlogged, so the input saturates whatever it is sent to
  function automatic void keep_backlog(input int source, input int vc, input int target, input int length,
                                       ref gr_tb_packet sent[$]);
    while (partners[source].queue[vc].size() < 4) sent.push_back(offer(source, vc, target, length));
  endfunction

  // End of a saturated window: the partners stop offering and take back what they have not started to send.
  // Those packets never reached the core, so only what the core and the links hold is left to drain.
  function automatic void withdraw_offers();
    int withdrawn;
    withdrawn = 0;
    foreach (partners[p]) begin
      foreach (partners[p].queue[v]) begin
        withdrawn += partners[p].queue[v].size();
        partners[p].queue[v].delete();
      end
    end
    $display("[%0d] %0d packets withdrawn at the partners", cycle, withdrawn);
  endfunction

  // After a drain every input credit is back at its reserve, and every output VC is left with RELEASE.keep
  // credits once the release idle time has passed.
  task automatic check_returned(input string when);
    longint idle_until;
    idle_until = cycle + RELEASE_IDLE_DEFAULT + 256;
    check_reserve_held(when);
    while (cycle < idle_until) @(posedge clk);
    foreach (receivers[p]) begin
      if (link_up[p] !== 1'b1) continue;
      for (int v = 0; v < VCS; v++) begin
        int expect_held;
        expect_held = (receivers[p].initial_grant[v] > RELEASE_KEEP_DEFAULT) ? RELEASE_KEEP_DEFAULT :
            receivers[p].initial_grant[v];
        gr_tb_log::check(receivers[p].held[v] == expect_held,
                         $sformatf("%s: output %0d vc %0d core holds %0d credits after the release time, expected %0d",
                                   when, p, v, receivers[p].held[v], expect_held));
      end
    end
  endtask

  function automatic bit delivered_in(input gr_tb_packet p, input longint first, input longint last);
    return p.delivered && p.t_first_valid >= first && p.t_first_valid < last;
  endfunction

  function automatic int percentile(input int values[$], input int percent);
    int index;
    if (values.size() == 0) return 0;
    values.sort();
    index = (values.size() * percent + 99) / 100 - 1;
    if (index < 0) index = 0;
    return values[index];
  endfunction

  function automatic string fixed3(input real value);
    return $sformatf("%0.3f", value);
  endfunction

  // Uniform 64-byte traffic on every port at 95 % of the line rate
  task automatic test_throughput();
    int window;
    int warmup;
    int load_percent;
    int offered;
    int delivered_start;
    int delivered_window;
    int unsigned counts[CAUSES];
    int unsigned dropped;
    real ratio;

    if (!$value$plusargs("window=%d", window)) window = 200000;
    if (!$value$plusargs("warmup=%d", warmup)) warmup = 5000;
    if (!$value$plusargs("load=%d", load_percent)) load_percent = 95;
    iterations = 3;
    bring_up(0, 0);
    set_receivers(0, 8, 16, 32, 32);
    set_credit_loop(256);
    set_pacing(1);
    report_speed("bring-up");

    offered = 0;
    delivered_start = 0;
    for (int t = 0; t < warmup + window; t++) begin
      @(posedge clk);
      if (t == warmup) delivered_start = sb.delivered;
      for (int p = 0; p < P; p++) begin
        if (offer_now(rng, load_percent)) begin
          int vc;
          vc = rng.below(VCS);
          void'(offer(p, vc, rng.below(P), 64));
          if (t >= warmup) offered++;
        end
      end
    end
    delivered_window = sb.delivered - delivered_start;
    report_speed("throughput window");
    ratio = (offered == 0) ? 0.0 : real'(delivered_window) / real'(offered);

    read_drop_counts(counts);
    dropped = 0;
    foreach (counts[c]) dropped += counts[c] - drop_base[c];
    $display("throughput: %0d ports, load %0d %%, %0d iterations, window %0d cycles after %0d of warm-up", P,
             load_percent, iterations, window, warmup);
    $display("throughput: %0d offered, %0d delivered in the window, ratio %s, target 0.995, %0d dropped", offered,
             delivered_window, fixed3(ratio), dropped);
    gr_tb_log::check(offered > 0, "no packet offered in the window");
    gr_tb_log::check(ratio >= 0.995, $sformatf("delivered %s of the offered packets, target 0.995", fixed3(ratio)));
    gr_tb_log::check(dropped == 0, $sformatf("%0d packets dropped under uniform load", dropped));
    drain(400000);
    report_speed("throughput drain");
    check_returned("after the throughput drain");
    check_counters(1);
  endtask

  // All inputs but the hot output's own saturate one output, first in one class, then in four classes
  task automatic test_fairness();
    int window;
    int warmup;
    int hot;
    int inputs;
    string part;

    if (!$value$plusargs("window=%d", window)) window = 200000;
    if (!$value$plusargs("warmup=%d", warmup)) warmup = 2000;
    if (!$value$plusargs("iterations=%d", iterations)) iterations = 3;
    if (!$value$plusargs("part=%s", part)) part = "both";
    hot = P - 1;
    inputs = (P > 32) ? 32 : P - 1;
    bring_up(0, 0);
    set_receivers(0, 8, 16, 32, 32);
    set_credit_loop(256);
    set_pacing(1);
    report_speed("bring-up");
    gr_tb_log::check(part == "both" || part == "inputs" || part == "classes", $sformatf("unknown part %s", part));
    if (part != "classes") fairness_inputs(window, warmup, hot, inputs);
    if (part != "inputs") fairness_classes(window, warmup, hot, inputs);
    check_returned("after the fairness drain");
    check_counters(1);
  endtask

  task automatic fairness_inputs(input int window, input int warmup, input int hot, input int inputs);
    int share_count[];
    longint total;
    longint first;
    longint last;
    gr_tb_packet sent[$];

    first = cycle + warmup;
    last = first + window;
    while (cycle < last) begin
      @(posedge clk);
      for (int s = 0; s < inputs; s++) keep_backlog(s, 3, hot, 64, sent);
    end
    report_speed("fairness window");
    withdraw_offers();
    share_count = new[inputs];
    total = 0;
    foreach (sent[i]) begin
      if (delivered_in(sent[i], first, last)) begin
        share_count[sent[i].source]++;
        total++;
      end
    end
    $display("fairness: %0d inputs to output %0d in class 1, window %0d cycles, %0d packets", inputs, hot, window,
             total);
    gr_tb_log::check(total > 0, "nothing delivered to the hot output");
    for (int s = 0; s < inputs; s++) begin
      real share;
      share = (total == 0) ? 0.0 : real'(share_count[s]) * inputs / real'(total);
      $display("fairness: input %0d share %s of 1/%0d", s, fixed3(share), inputs);
      gr_tb_log::check(share >= 0.9 && share <= 1.1,
                       $sformatf("input %0d got %s of its fair share at output %0d, limit 10 %%", s, fixed3(share),
                                 hot));
    end
    drain(200000);
    report_speed("fairness drain");
  endtask

  task automatic fairness_classes(input int window, input int warmup, input int hot, input int inputs);
    int weight[4];
    longint class_bytes[4];
    longint total;
    longint first;
    longint last;
    gr_tb_packet sent[$];

    weight = '{8, 4, 2, 1};
    axil_write(REG_CLASS_STRICT, 32'h0);
    foreach (partners[p]) partners[p].strict_classes = 4'h0;
    write_quanta(8, 2048, 4, 1024, 2, 512, 1, 256);
    first = cycle + warmup;
    last = first + window;
    while (cycle < last) begin
      @(posedge clk);
      for (int s = 0; s < inputs; s++) begin
        for (int c = 0; c < 4; c++) keep_backlog(s, c * VCS_PER_CLASS, hot, 64 + 16 * rng.below(13), sent);
      end
    end
    report_speed("class fairness window");
    withdraw_offers();
    foreach (class_bytes[c]) class_bytes[c] = 0;
    total = 0;
    foreach (sent[i]) begin
      if (delivered_in(sent[i], first, last)) begin
        class_bytes[sent[i].wire_vc / VCS_PER_CLASS] += sent[i].bytes.size();
        total += sent[i].bytes.size();
      end
    end
    gr_tb_log::check(total > 0, "nothing delivered in the class phase");
    for (int c = 0; c < 4; c++) begin
      real share;
      real target;
      share = (total == 0) ? 0.0 : real'(class_bytes[c]) / real'(total);
      target = real'(weight[c]) / 15.0;
      $display("fairness: class %0d byte share %s, target %s", c, fixed3(share), fixed3(target));
      gr_tb_log::check(share >= 0.97 * target && share <= 1.03 * target,
                       $sformatf("class %0d byte share %s, weight %0d of 15 gives %s, limit 3 %%", c, fixed3(share),
                                 weight[c], fixed3(target)));
    end
    drain(200000);
    report_speed("class fairness drain");
  endtask

  // Class 0 latency at 50 % uniform load, alone and beside a class 1 hotspot
  task automatic test_isolation();
    int window;
    int warmup;
    int hot;
    int inputs;
    int hot_load;
    int p99[2];
    int offered_p99[2];
    int strict;

    if (!$value$plusargs("window=%d", window)) window = 200000;
    if (!$value$plusargs("warmup=%d", warmup)) warmup = 2000;
    if (!$value$plusargs("iterations=%d", iterations)) iterations = 3;
    if (!$value$plusargs("hot_load=%d", hot_load)) hot_load = 40;
    hot = P - 1;
    inputs = (P > 32) ? 32 : P - 1;
    bring_up(0, 0);
    set_receivers(0, 8, 16, 32, 32);
    set_credit_loop(0);
    set_pacing(1);
    report_speed("bring-up");
    if ($value$plusargs("class_strict=%h", strict)) begin
      axil_write(REG_CLASS_STRICT, 32'(strict));
      foreach (partners[p]) partners[p].strict_classes = 4'(strict);
    end

    // Both runs draw class 0 from the same seed, so they offer the same packets at the same times.
    // The hotspot inputs offer class 1 at hot_load percent beside class 0, so their own links
    // are not oversubscribed and the latency, counted from the offer, measures the core.
    for (int run = 0; run < 2; run++) begin
      gr_tb_rand uniform;
      gr_tb_rand hot_draw;
      gr_tb_packet sent[$];
      gr_tb_packet hotspot[$];
      int latency[$];
      int offered_latency[$];
      longint first;
      longint last;
      uniform = new(longint'(seed) * 7919 + 17);
      hot_draw = new(longint'(seed) * 104729 + 29);
      first = cycle + warmup;
      last = first + window;
      while (cycle < last) begin
        @(posedge clk);
        for (int p = 0; p < P; p++) begin
          if (offer_now(uniform, 50)) begin
            gr_tb_packet packet;
            packet = offer(p, 0, uniform.below(P - 1), 64);
            if (cycle >= first) sent.push_back(packet);
          end
        end
        if (run == 1) begin
          for (int s = 0; s < inputs; s++) begin
            if (offer_now(hot_draw, hot_load)) hotspot.push_back(offer(s, 3, hot, 64));
          end
        end
      end
      // The hotspot offers far more than its output takes. What still waits at the
      // partners never entered the core, and is withdrawn so the drain ends.
      report_speed("isolation window");
      if (run == 1) for (int s = 0; s < inputs; s++) partners[s].queue[3].delete();
      drain(200000);
      report_speed("isolation drain");
      foreach (sent[i]) begin
        if (sent[i].delivered) begin
          latency.push_back(int'(sent[i].t_first_valid - sent[i].t_head));
          offered_latency.push_back(int'(sent[i].t_first_valid - sent[i].t_offer));
        end
      end
      p99[run] = percentile(latency, 99);
      offered_p99[run] = percentile(offered_latency, 99);
      $display("isolation: %s, %0d class 0 packets, 99th percentile %0d cycles in the core, %0d from the offer",
               (run == 0) ? "without hotspot" : "with hotspot", latency.size(), p99[run], offered_p99[run]);
      if (run == 1) begin
        int hot_delivered;
        hot_delivered = 0;
        foreach (hotspot[i]) if (hotspot[i].delivered) hot_delivered++;
        $display("isolation: hotspot of %0d inputs at %0d %% delivered %0d of %0d class 1 packets offered to output %0d",
                 inputs, hot_load, hot_delivered, hotspot.size(), hot);
      end
      gr_tb_log::check(latency.size() > 0, "no class 0 packet measured");
    end
    $display("isolation: ratio %s from the offer, limit 1.2 (%s inside the core)",
             fixed3((offered_p99[0] == 0) ? 0.0 : real'(offered_p99[1]) / real'(offered_p99[0])),
             fixed3((p99[0] == 0) ? 0.0 : real'(p99[1]) / real'(p99[0])));
    gr_tb_log::check(real'(offered_p99[1]) <= 1.2 * real'(offered_p99[0]),
                     $sformatf("class 0 99th percentile from the offer %0d cycles with the hotspot, %0d without, limit 1.2 times",
                               offered_p99[1], offered_p99[0]));
    check_returned("after the isolation drain");
    check_counters(1);
  endtask

  // Every input converges on one output in all four classes at once
  task automatic test_converge();
    int window;
    int hot;
    longint first;
    longint last;
    longint hot_bytes;
    int served[][];
    gr_tb_packet sent[$];
    real rate;

    if (!$value$plusargs("window=%d", window)) window = 40000;
    if (!$value$plusargs("iterations=%d", iterations)) iterations = 3;
    hot = P - 1;
    bring_up(0, 0);
    set_receivers(0, 8, 16, 32, 32);
    set_credit_loop(0);
    set_pacing(1);
    axil_write(REG_CLASS_STRICT, 32'h0);
    foreach (partners[p]) partners[p].strict_classes = 4'h0;
    write_quanta(1, 2048, 1, 2048, 1, 2048, 1, 2048);
    report_speed("bring-up");
    first = cycle + 2000;
    last = first + window;
    while (cycle < last) begin
      @(posedge clk);
      for (int s = 0; s < P; s++) begin
        for (int c = 0; c < 4; c++) keep_backlog(s, c * VCS_PER_CLASS, hot, 64 + 64 * rng.below(4), sent);
      end
    end
    report_speed("convergence window");
    withdraw_offers();
    served = new[P];
    for (int s = 0; s < P; s++) begin
      served[s] = new[4];
      for (int c = 0; c < 4; c++) served[s][c] = 0;
    end
    hot_bytes = 0;
    foreach (sent[i]) begin
      if (delivered_in(sent[i], first, last)) begin
        served[sent[i].source][sent[i].wire_vc / VCS_PER_CLASS]++;
        hot_bytes += sent[i].bytes.size() + LINE_OVERHEAD_BYTES;
      end
    end
    // Output link rate in bytes per cycle at 100 Gb/s and 480 MHz
    rate = real'(hot_bytes) / real'(window) / (100.0e9 / 8.0 / 480.0e6);
    $display("converge: %0d inputs in 4 classes on output %0d, %0d cycles, output at %s of 100 Gb/s", P, hot,
             window, fixed3(rate));
    for (int s = 0; s < P; s++) begin
      for (int c = 0; c < 4; c++) begin
        gr_tb_log::check(served[s][c] > 0, $sformatf("input %0d class %0d delivered nothing in the window", s, c));
      end
    end
    gr_tb_log::check(rate >= 0.95, $sformatf("output ran at %s of its line rate under convergence", fixed3(rate)));
    drain(400000);
    report_speed("convergence drain");
    check_returned("after the convergence drain");
    check_counters(1);
  endtask

  // A lone packet from an idle input to an output that a hotspot keeps busy, at 3 iterations
  task automatic test_lone();
    localparam int TRIALS = 8;
    localparam int SPACING = 1500;
    int hot;
    int lone;
    int inputs;
    int quantum;
    int others;
    int accepts;
    int bound_slots;
    int hot_cost;
    int limit;
    int worst;
    longint first;
    longint last;
    longint hot_bytes;
    real rate;
    gr_tb_packet sent[$];
    gr_tb_packet lone_packets[$];

    iterations = 3;
    hot = P - 1;
    lone = P - 2;
    inputs = P - 2;
    quantum = 1;
    bring_up(0, 0);
    set_receivers(0, 8, 16, 32, 32);
    set_pacing(1);
    write_quanta(quantum, 2048, quantum, 2048, quantum, 2048, quantum, 2048);

    // Scheduling bound of class 1 beside strict class 0
    others = 2 * quantum;
    accepts = VCS_PER_CLASS * P * (1 + others);
    bound_slots = 2 * P * accepts + iterations + 2;

    // Beyond the dequeue the packet needs the idle-switch path (32 cycles) and, at the egress, the hotspot
    // packet in progress and one per other VC of its class, each with its line overhead.
    hot_cost = ((64 + LINE_OVERHEAD_BYTES) * PACE_BYTE_COST + PACE_CYCLE_GAIN - 1) / PACE_CYCLE_GAIN;
    limit = 2 * bound_slots + 32 + 2 * VCS_PER_CLASS * hot_cost;
    $display("lone: %0d hotspot inputs on output %0d in class 1, N %0d accepts, W %0d slots, limit %0d cycles",
             inputs, hot, accepts, bound_slots, limit);

    first = cycle + 3000;
    last = first + TRIALS * SPACING;
    while (cycle < last) begin
      @(posedge clk);
      for (int s = 0; s < inputs; s++) keep_backlog(s, 3, hot, 64, sent);
      if (cycle >= first && cycle < last && (cycle - first) % SPACING == 0) begin
        int vc;
        vc = 4 + int'((cycle - first) / SPACING) % 2;
        lone_packets.push_back(offer(lone, vc, hot, 64));
      end
    end
    withdraw_offers();
    drain(200000);

    hot_bytes = 0;
    foreach (sent[i]) if (delivered_in(sent[i], first, last)) hot_bytes += 64 + LINE_OVERHEAD_BYTES;
    rate = real'(hot_bytes) / real'(last - first) / (real'(PACE_CYCLE_GAIN) / real'(PACE_BYTE_COST));
    $display("lone: hotspot kept output %0d at %s of 100 Gb/s", hot, fixed3(rate));
    gr_tb_log::check(rate >= 0.9, $sformatf("hotspot ran output %0d at only %s of its line rate", hot, fixed3(rate)));

    worst = 0;
    foreach (lone_packets[i]) begin
      int latency;
      gr_tb_log::check(lone_packets[i].delivered, $sformatf("lone packet %s not delivered", lone_packets[i].describe()));
      if (!lone_packets[i].delivered) continue;
      latency = int'(lone_packets[i].t_first_valid - lone_packets[i].t_head);
      if (latency > worst) worst = latency;
      gr_tb_log::check(latency <= limit, $sformatf("lone packet %s took %0d cycles, limit %0d",
                                                   lone_packets[i].describe(), latency, limit));
    end
    $display("lone: %0d lone packets, worst %0d cycles from beat 0 to the output, limit %0d", lone_packets.size(),
             worst, limit);
    check_counters(1);
  endtask

  // One ordered class at hop phases 0 and 1 over one global link, beside an adaptive class that may leave
  // by the alternate port
  localparam int ORDERED_GROUP = 8'h60;
  localparam int ORDERED_PRIMARY = 4;
  localparam int ORDERED_ALTERNATE = 5;

  // A header to a random endpoint of another group, with ECN capability on 30 % of packets
  function automatic fields_t group_fields(input int group, input int vc, input int length);
    fields_t f;
    f = '0;
    f.group = 8'(group);
    f.switch_id = 6'(rng.below(64));
    f.endpoint = 6'(rng.below(64));
    f.cls = 2'(vc / VCS_PER_CLASS);
    f.vc = 4'(vc);
    f.length = 12'(length);
    f.ect = rng.chance(30);
    return f;
  endfunction

  // Half of the packets are 64 bytes long
  function automatic int mixed_length();
    return rng.chance(50) ? 64 : rng.range(16, 512);
  endfunction

  task automatic send_kept(input gr_tb_packet p, ref gr_tb_packet sent[$]);
    send(p);
    sent.push_back(p);
  endtask

  function automatic gr_tb_packet ordered_packet(input int source, input int vc, input int length);
    fields_t f;
    f = group_fields(ORDERED_GROUP, vc, length);
    f.phase = 2'(vc % VCS_PER_CLASS);
    return make_packet(source, vc, f, length);
  endfunction

  task automatic test_ordered();
    gr_tb_packet sent[$];
    int on_alternate[4];
    int delivered_class[4];
    bit order_kept;

    bring_up(0, 0);
    for (int p = 0; p < P; p++) write_port(p, 1'b1, (p < ORDERED_PRIMARY) ? PORT_ENDPOINT : PORT_GLOBAL);
    axil_write(REG_GROUP_TABLE + 4 * ORDERED_GROUP, {1'b1, 15'd0, 8'(ORDERED_ALTERNATE), 8'(ORDERED_PRIMARY)});
    // class 1 adaptive, class 3 adaptive but ordered
    axil_write(REG_CLASS_PROFILE + 4, 32'h1);
    axil_write(REG_CLASS_PROFILE + 12, 32'h5);
    swap_tables();
    set_receivers(0, 8, 16, 32, 32);
    receivers[ORDERED_PRIMARY].round_trip_min = 100;
    receivers[ORDERED_PRIMARY].round_trip_max = 150;

    // ordered class 3 from inputs 0 and 1, adaptive class 1 from inputs 2 and 3
    repeat (8000) begin
      @(posedge clk);
      for (int s = 0; s < 4; s++) begin
        for (int k = 0; k < 2; k++) begin
          int vc;
          vc = (s < 2) ? 3 * VCS_PER_CLASS + k : VCS_PER_CLASS + k;
          if (partners[s].queue[vc].size() < 3) send_kept(ordered_packet(s, vc, mixed_length()), sent);
        end
      end
    end
    withdraw_offers();
    drain(400000);

    foreach (on_alternate[c]) begin
      on_alternate[c] = 0;
      delivered_class[c] = 0;
    end
    foreach (sent[i]) begin
      if (!sent[i].delivered) continue;
      delivered_class[sent[i].wire_vc / VCS_PER_CLASS]++;
      if (sent[i].out_port == ORDERED_ALTERNATE) on_alternate[sent[i].wire_vc / VCS_PER_CLASS]++;
    end
    $display("ordered: class 3 %0d delivered, %0d on the alternate port; class 1 %0d delivered, %0d on the alternate",
             delivered_class[3], on_alternate[3], delivered_class[1], on_alternate[1]);
    gr_tb_log::check(delivered_class[3] > 100, $sformatf("only %0d ordered packets delivered", delivered_class[3]));
    gr_tb_log::check(on_alternate[3] == 0, $sformatf("%0d ordered packets routed adaptively", on_alternate[3]));
    gr_tb_log::check(on_alternate[1] > 0, "no adaptive packet left by the alternate port, so the depths never differed");

    // sending order per input and VC
    order_kept = 1;
    for (int s = 0; s < 2; s++) begin
      for (int k = 0; k < 2; k++) begin
        longint previous;
        int count;
        previous = -1;
        count = 0;
        foreach (sent[i]) begin
          if (sent[i].source != s || sent[i].wire_vc != 3 * VCS_PER_CLASS + k || sent[i].beats_accepted == 0) continue;
          gr_tb_log::check(sent[i].delivered, $sformatf("ordered packet %s not delivered", sent[i].describe()));
          if (sent[i].t_first_valid <= previous) order_kept = 0;
          previous = sent[i].t_first_valid;
          count++;
        end
        $display("ordered: input %0d phase %0d, %0d packets", s, k, count);
        gr_tb_log::check(count > 0, $sformatf("input %0d sent nothing at phase %0d", s, k));
      end
    end
    gr_tb_log::check(order_kept, "an ordered flow left out of its sending order");
    check_counters(1);
  endtask

  // PORT_STATUS.ready read by register against port_ready while ports are enabled and disabled. Every read
  // must return port_ready as it was at one fixed offset from its address handshake, and no later than the
  // cycle before the data is presented, because the read data must hold still while rready is low.
  bit status_watch;
  int status_port;
  bit ready_trace[$];             // port_ready as sampled at each edge of the watch
  longint read_accept[$];
  longint read_answer[$];
  logic [31:0] read_value[$];

  always @(posedge clk) begin
    if (status_watch) begin
      ready_trace.push_back(port_ready[status_port] === 1'b1);
      if (s_axil_arvalid === 1'b1 && s_axil_arready === 1'b1 && int'(s_axil_araddr) == REG_PORT_STATUS + 4 * status_port)
        read_accept.push_back(ready_trace.size() - 1);
      if (s_axil_rvalid === 1'b1 && s_axil_rready === 1'b1 && read_answer.size() < read_accept.size()) begin
        read_answer.push_back(ready_trace.size() - 1);
        read_value.push_back(s_axil_rdata);
      end
    end
  end

  task automatic test_port_ready();
    int longest;
    int fitted;
    int shortest;
    int rises;
    int falls;

    bring_up(0, 0);
    set_receivers(0, 8, 16, 32, 32);
    wait_cycles(200);
    ready_trace.delete();
    read_accept.delete();
    read_answer.delete();
    read_value.delete();
    status_port = 3;
    status_watch = 1;
    @(posedge clk);

    // Each round starts the reads at another offset, so that over the rounds a read meets every cycle
    // around each change of port_ready.
    for (int round = 0; round < 16; round++) begin
      wait_cycles(round % 8);
      write_port(status_port, 1'b0, PORT_ENDPOINT);
      if (round < 8) begin
        wait_port_status(status_port, 32'h4, 32'h7, "after the disable", 8);
      end else begin
        // enabled again while the disable sequence may still run
        wait_cycles(round % 4);
      end
      write_port(status_port, 1'b1, PORT_ENDPOINT);
      wait_port_status(status_port, 32'h1, 32'h7, "after the enable", 8);
    end
    status_watch = 0;
    @(posedge clk);

    rises = 0;
    falls = 0;
    for (int t = 1; t < ready_trace.size(); t++) begin
      if (ready_trace[t] && !ready_trace[t-1]) rises++;
      if (!ready_trace[t] && ready_trace[t-1]) falls++;
    end
    $display("port ready: %0d reads of PORT_STATUS[%0d], port_ready rose %0d and fell %0d times", read_answer.size(),
             status_port, rises, falls);
    gr_tb_log::check(rises == 16 && falls == 16,
                     $sformatf("port_ready rose %0d and fell %0d times in 16 disable rounds", rises, falls));

    shortest = 1 << 30;
    foreach (read_answer[i]) if (read_answer[i] - read_accept[i] < shortest) shortest = int'(read_answer[i] - read_accept[i]);
    fitted = -1;
    for (int offset = 0; offset < shortest; offset++) begin
      int misses;
      misses = 0;
      foreach (read_answer[i]) if (read_value[i][0] != ready_trace[read_accept[i] + offset]) misses++;
      $display("port ready: %0d reads differ from port_ready %0d cycles after the handshake (answers after %0d or more)",
               misses, offset, shortest);
      if (misses == 0 && fitted < 0) fitted = offset;
      if (offset + 1 == shortest) begin
        int late_misses;
        late_misses = 0;
        foreach (read_answer[i]) if (read_value[i][0] != ready_trace[read_accept[i] + shortest]) late_misses++;
        $display("port ready: %0d reads differ from port_ready in the cycle the data is presented", late_misses);
      end
    end
    if (fitted < 0) begin
      int shown;
      shown = 0;
      foreach (read_answer[i]) begin
        if (shown < 8 && read_value[i][0] != ready_trace[read_accept[i] + 1]) begin
          $display("  read taken at edge %0d of the watch, answered at %0d: ready %b, port_ready %b %b %b from the handshake on",
                   read_accept[i], read_answer[i], read_value[i][0],
                   ready_trace[read_accept[i]], ready_trace[read_accept[i] + 1], ready_trace[read_accept[i] + 2]);
          shown++;
        end
      end
    end else begin
      $display("port ready: every read matches port_ready %0d cycles after its handshake", fitted);
    end
    gr_tb_log::check(fitted >= 0, "PORT_STATUS.ready differs from port_ready at every read offset before the data");
    check_counters(1);
  endtask

  // CLASS, RATE AND INPUT-SIDE FEATURES

  function automatic void write_pace_field(input int port, input int pace, output logic [31:0] value);
    value = {26'd0, 2'(pace), 1'b0, 2'(model.port_type[port]), 1'(model.port_enable[port])};
  endfunction

  task automatic write_pace(input int port, input int pace);
    logic [31:0] value;
    write_pace_field(port, pace, value);
    axil_write(REG_PORT_CTRL + 4 * port, value);
  endtask

  // Program quanta into the shadow bank and make them active
  task automatic write_quanta(input int sched0, input int egress0, input int sched1, input int egress1,
                              input int sched2, input int egress2, input int sched3, input int egress3);
    axil_write(REG_CLASS_QUANTUM + 0, {16'(egress0), 8'd0, 8'(sched0)});
    axil_write(REG_CLASS_QUANTUM + 4, {16'(egress1), 8'd0, 8'(sched1)});
    axil_write(REG_CLASS_QUANTUM + 8, {16'(egress2), 8'd0, 8'(sched2)});
    axil_write(REG_CLASS_QUANTUM + 12, {16'(egress3), 8'd0, 8'(sched3)});
    swap_tables();
  endtask

  // Paced output rate, counting 20 bytes of line overhead per packet, at each PORT_CTRL.pace
  task automatic test_pacing();
    int window;
    int warmup;
    int hot;
    real rate_bytes[3];
    rate_bytes = '{100.0e9 / 8.0 / 480.0e6, 50.0e9 / 8.0 / 480.0e6, 25.0e9 / 8.0 / 480.0e6};
    if (!$value$plusargs("window=%d", window)) window = 100000;
    if (!$value$plusargs("warmup=%d", warmup)) warmup = 3000;
    hot = P - 1;
    bring_up(0, 0);
    set_receivers(0, 8, 16, 32, 32);
    for (int pace = 0; pace < 3; pace++) begin
      for (int mixed = 0; mixed < 2; mixed++) begin
        gr_tb_packet sent[$];
        longint first;
        longint last;
        longint line_bytes;
        int packets;
        real rate;
        write_pace(hot, pace);
        first = cycle + warmup;
        last = first + window;
        while (cycle < last) begin
          @(posedge clk);
          for (int s = 0; s < 4; s++) begin
            int vc;
            vc = (3 * s + 1) % VCS;
            while (partners[s].queue[vc].size() < 4)
              sent.push_back(offer(s, vc, hot, mixed ? rng.range(16, MAX_BYTES) : 64));
          end
        end
        line_bytes = 0;
        packets = 0;
        foreach (sent[i]) begin
          if (delivered_in(sent[i], first, last)) begin
            line_bytes += sent[i].bytes.size() + LINE_OVERHEAD_BYTES;
            packets++;
          end
        end
        rate = real'(line_bytes) / real'(window);
        $display("pacing: pace %0d, %s lengths, %0d packets, %s bytes per cycle, target %s", pace,
                 mixed ? "mixed" : "64-byte", packets, fixed3(rate), fixed3(rate_bytes[pace]));
        gr_tb_log::check(rate >= 0.995 * rate_bytes[pace] && rate <= 1.005 * rate_bytes[pace],
                         $sformatf("pace %0d with %s lengths runs at %s bytes per cycle, %s expected within 0.5 %%",
                                   pace, mixed ? "mixed" : "64-byte", fixed3(rate), fixed3(rate_bytes[pace])));
        drain(400000);
      end
    end
    check_counters(1);
  endtask

  // Output VC blocked downstream, so the cells held on it at each last-cell write are known exactly
  task automatic test_ecn();
    int out_port;
    int source;
    int vc;
    int threshold;
    int held;
    int cls;
    out_port = 5;
    source = 2;
    vc = 4;
    cls = vc / VCS_PER_CLASS;
    set_receivers(0, 8, 16, 32, 32);
    receivers[out_port].initial_grant[vc] = 0;
    bring_up(0, 0);

    // threshold 0 marks every ECT packet, the reset value marks none
    for (int part = 0; part < 2; part++) begin
      axil_write(REG_ECN_THRESHOLD + 4 * cls, part == 0 ? 32'h0 : 32'h3FF);
      axil_write(REG_ECN_THRESHOLD + 4 * ((cls + 1) % 4), part == 0 ? 32'h0 : 32'h3FF);
      for (int i = 0; i < 24; i++) begin
        fields_t f;
        gr_tb_packet p;
        int v;
        int length;
        v = (i % 2 == 0) ? vc + 1 : 3 * ((cls + 1) % 4);
        length = rng.range(16, 600);
        f = to_port(1 + i % 3, v, length);
        f.ect = (i % 3 != 0);
        f.ce = (i % 7 == 0);
        p = make_packet(source + i % 2, v, f, length);
        p.mark = (part == 0) ? 1 : 0;
        if (!f.ect) p.mark = 0;
        send(p);
      end
      drain(100000);
    end

    // cumulative occupancy on the blocked VC against a threshold in the middle
    threshold = 10;
    axil_write(REG_ECN_THRESHOLD + 4 * cls, 32'(threshold));
    held = 0;
    for (int i = 0; i < 30; i++) begin
      fields_t f;
      gr_tb_packet p;
      int length;
      length = rng.range(16, 3 * BEAT_BYTES * CELL_BEATS);
      f = to_port(out_port, vc, length);
      f.ect = (i % 4 != 1);
      f.ce = (i % 9 == 4);
      p = make_packet(source, vc, f, length);
      held += model.cells_of(length);
      p.mark = (f.ect && held > threshold) ? 1 : 0;
      send(p);
    end
    wait_cycles(3000);
    gr_tb_log::check(receivers[out_port].received == 0,
                     $sformatf("port %0d sent %0d packets on a VC without credits", out_port,
                               receivers[out_port].received));
    receivers[out_port].ready_credits[vc] += 64;
    drain(100000);
    $display("ecn: %0d deliveries marked by the core", sb.cover_marked);
    gr_tb_log::check(sb.cover_marked > 0, "no packet was marked");
    check_counters(1);
  endtask

  // Two inputs race largest packets into one output VC whose downstream credits are withheld, so the
  // admission limit is met in the slot that grants a competing first cell.
  task automatic test_fill_slot();
    int out_port;
    int vc;
    out_port = 6;
    vc = 7;
    set_receivers(0, 8, 16, 32, 32);
    receivers[out_port].initial_grant[vc] = 0;
    bring_up(0, 0);
    for (int offset = 0; offset < 16; offset++) begin
      int sent;
      sent = 0;
      if (offset != 0) begin
        send(make_packet(0, vc, to_port(out_port, vc, offset * BEAT_BYTES * CELL_BEATS),
                         offset * BEAT_BYTES * CELL_BEATS));
        sent++;
      end
      for (int i = 0; i < 14; i++) begin
        send(make_packet(1, vc, to_port(out_port, vc, MAX_BYTES), MAX_BYTES));
        send(make_packet(2, vc, to_port(out_port, vc, MAX_BYTES - BEAT_BYTES), MAX_BYTES - BEAT_BYTES));
        sent += 2;
      end
      wait_cycles(4000);
      gr_tb_log::check(receivers[out_port].received == 0,
                       $sformatf("offset %0d: %0d packets sent on a VC without credits", offset,
                                 receivers[out_port].received));
      receivers[out_port].ready_credits[vc] += sent * 16;
      drain(200000);
      gr_tb_log::check(sb.pending() == 0, $sformatf("offset %0d left packets behind", offset));
      receivers[out_port].received = 0;
      // the credits beyond what the packets used stay with the core, so take the link down to clear them
      link_want[out_port] = 0;
      wait_cycles(50);
      link_want[out_port] = 1;
      wait_cycles(200);
    end
    check_counters(1);
  endtask

  // UGAL: endpoint ports 0 to 3, global ports 4 to P - 1, destination group reached minimally through port 4
  localparam int UGAL_DEST = 8'h40;
  localparam int UGAL_INVALID = 8'h60;

  task automatic ugal_setup();
    bring_up(0, 0);
    for (int p = 0; p < P; p++) write_port(p, 1'b1, (p < 4) ? PORT_ENDPOINT : PORT_GLOBAL);
    axil_write(REG_GROUP_TABLE + 4 * UGAL_DEST, 32'h8000_0404);
    for (int g = 0; g < 4; g++) axil_write(REG_GROUP_TABLE + 4 * (8'h50 + g), {1'b1, 15'd0, 8'(5 + g % 3), 8'(5 + g % 3)});
    axil_write(REG_GROUP_TABLE + 4 * 8'h54, 32'h8000_0303);
    axil_write(REG_GROUP_TABLE + 4 * UGAL_INVALID, 32'h0000_0505);
    ugal_list('{8'h50, OWN_GROUP, 8'h51, UGAL_DEST, UGAL_INVALID, 8'h52, 8'h53, 8'h54}, 6);
    // class 0 deterministic, 1 adaptive, 2 UGAL, 3 UGAL but ordered
    axil_write(REG_CLASS_PROFILE + 0, 32'h0);
    axil_write(REG_CLASS_PROFILE + 4, 32'h1);
    axil_write(REG_CLASS_PROFILE + 8, 32'h2);
    axil_write(REG_CLASS_PROFILE + 12, 32'h6);
    swap_tables();
  endtask

  task automatic ugal_list(input int groups[8], input int count);
    foreach (groups[i]) axil_write(REG_UGAL_LIST + 4 * i, 32'(groups[i]));
    axil_write(REG_UGAL_COUNT, 32'(count));
  endtask

  function automatic gr_tb_packet ugal_packet(input int source, input int cls, input int length);
    return make_packet(source, cls * VCS_PER_CLASS, group_fields(UGAL_DEST, cls * VCS_PER_CLASS, length), length);
  endfunction

  // Keep every endpoint input and one global input busy towards the destination group
  task automatic ugal_load(input int cycles, ref gr_tb_packet sent[$]);
    repeat (cycles) begin
      @(posedge clk);
      for (int s = 0; s < 5; s++) begin
        for (int cls = 0; cls < 4; cls++) begin
          int vc;
          vc = cls * VCS_PER_CLASS;
          if (partners[s].queue[vc].size() < 3) send_kept(ugal_packet(s, cls, mixed_length()), sent);
        end
      end
    end
  endtask

  function automatic int count_nonminimal(input gr_tb_packet sent[$], input int cls);
    int count;
    count = 0;
    foreach (sent[i]) if (sent[i].delivered && sent[i].out_nonmin && sent[i].wire_vc / VCS_PER_CLASS == cls) count++;
    return count;
  endfunction

  task automatic test_ugal();
    gr_tb_packet sent[$];
    int ugal_delivered;
    int nonminimal;
    ugal_setup();
    set_receivers(0, 8, 16, 16, 16);

    // idle switch with depths steady: every packet routes minimally
    for (int i = 0; i < 12; i++) begin
      gr_tb_packet p;
      p = ugal_packet(i % 4, 2, 64 * (1 + i % 3));
      p.minimal_only = 1;
      send(p);
      drain(5000);
      wait_cycles(100);
    end

    // hotspot on the minimal global port: slow credits downstream of port 4
    receivers[4].round_trip_min = 100;
    receivers[4].round_trip_max = 150;
    ugal_load(10000, sent);
    drain(400000);
    ugal_delivered = 0;
    foreach (sent[i]) if (sent[i].delivered && sent[i].wire_vc / VCS_PER_CLASS == 2 && sent[i].source < 4) ugal_delivered++;
    nonminimal = count_nonminimal(sent, 2);
    $display("ugal: hotspot, %0d class 2 packets from endpoint ports, %0d non-minimal", ugal_delivered, nonminimal);
    gr_tb_log::check(nonminimal * 10 >= ugal_delivered && ugal_delivered > 0,
                     $sformatf("only %0d of %0d UGAL packets left the congested minimal port", nonminimal,
                               ugal_delivered));
    for (int cls = 0; cls < 4; cls++)
      if (cls != 2)
        gr_tb_log::check(count_nonminimal(sent, cls) == 0, $sformatf("class %0d took a non-minimal path", cls));

    // a list of the own group only (count 0 acts as 1), then of an invalid group: everything minimal
    for (int part = 0; part < 2; part++) begin
      sent.delete();
      if (part == 0) ugal_list('{OWN_GROUP, 8'h50, 8'h51, 8'h52, 8'h50, 8'h51, 8'h52, 8'h54}, 0);
      else ugal_list('{UGAL_INVALID, UGAL_DEST, OWN_GROUP, 8'h52, 8'h50, 8'h51, 8'h52, 8'h54}, 3);
      swap_tables();
      wait_cycles(200);
      ugal_load(6000, sent);
      drain(400000);
      gr_tb_log::check(count_nonminimal(sent, 2) == 0,
                       $sformatf("%0d packets took a non-minimal path with list %0d", count_nonminimal(sent, 2),
                                 part));
    end
    check_counters(1);
  endtask

  // Back-to-back swaps under UGAL traffic, flipping the list, its length and the group table
  task automatic test_ugal_swap();
    gr_tb_packet sent[$];
    int swaps;
    if (!$value$plusargs("swaps=%d", swaps)) swaps = 16;
    ugal_setup();
    set_receivers(0, 8, 16, 16, 16);
    receivers[4].round_trip_min = 100;
    receivers[4].round_trip_max = 150;
    ugal_load(3000, sent);
    for (int s = 0; s < swaps; s++) begin
      int groups[8];
      foreach (groups[i]) groups[i] = (rng.chance(75)) ? 8'h50 + rng.below(5) : rng.below(256);
      ugal_list(groups, rng.range(0, 8));
      axil_write(REG_GROUP_TABLE + 4 * (8'h50 + rng.below(5)),
                 {!rng.chance(20), 15'd0, 8'(3 + rng.below(P - 3)), 8'(3 + rng.below(P - 3))});
      axil_write(REG_CLASS_PROFILE + 8, {24'd0, 4'(rng.below(3)), 2'b00, 2'd2});
      axil_write(REG_SWAP, 32'h1);
      axil_write(REG_SWAP, 32'h1);
      ugal_load(rng.range(50, 400), sent);
    end
    wait_swap_idle();
    drain(400000);
    $display("ugal swap: %0d table versions, %0d deliveries inside a swap window, %0d non-minimal",
             model.versions.size(), sb.cover_swap_window, sb.cover_nonminimal);
    check_counters(1);
  endtask

  // Input credits: every VC holds exactly its reserve once drained and released
  task automatic check_reserve_held(input string when);
    int wait_for;
    wait_for = partners[0].release_idle + partners[0].round_trip + 400;
    wait_cycles(wait_for);
    foreach (partners[p]) begin
      if (link_up[p] !== 1'b1) continue;
      for (int v = 0; v < VCS; v++) begin
        int held;
        held = partners[p].credits[v] + partners[p].in_flight(v);
        gr_tb_log::check(held == CREDIT_RESERVE && partners[p].outstanding[v] == CREDIT_RESERVE,
                         $sformatf("%s: input %0d vc %0d partner holds %0d credits, core counts %0d, reserve %0d",
                                   when, p, v, held, partners[p].outstanding[v], CREDIT_RESERVE));
      end
    end
  endtask

  // 64-byte packets from input 0 on one VC to the given outputs. Packets offered after the warmup are
  // counted, and those delivered within 2000 cycles of the window's end.
  task automatic offer_window(input int vc, input int load, input int targets[$], input int warmup,
                              input int window, output int offered, output int delivered, output int peak);
    gr_tb_packet sent[$];
    longint first;
    longint last;
    first = cycle + warmup;
    last = first + window;
    offered = 0;
    peak = 0;
    while (cycle < last) begin
      @(posedge clk);
      if (offer_now(rng, load)) begin
        gr_tb_packet p;
        p = offer(0, vc, targets[rng.below(targets.size())], 64);
        if (cycle >= first) begin
          sent.push_back(p);
          offered++;
        end
      end
      if (partners[0].outstanding[vc] > peak) peak = partners[0].outstanding[vc];
    end
    delivered = 0;
    foreach (sent[i]) if (delivered_in(sent[i], first, last + 2000)) delivered++;
  endtask

  // One VC of input 0 at 95 % of the line rate in 64-byte packets over a long credit loop
  task automatic credit_rate(input int vc, input int window, input int warmup, input string label);
    int offered;
    int delivered;
    int peak;
    int targets[$];
    for (int o = 1; o < P; o++) targets.push_back(o);
    offer_window(vc, 95, targets, warmup, window, offered, delivered, peak);
    $display("credits: %s, vc %0d, %0d offered, %0d delivered, most credits outstanding %0d", label, vc, offered,
             delivered, peak);
    gr_tb_log::check(offered > 0 && delivered * 1000 >= offered * 995,
                     $sformatf("%s: vc %0d delivered %0d of %0d offered at 95 %% load with a %0d-cycle credit loop",
                               label, vc, delivered, offered, partners[0].round_trip));
    drain(200000);
  endtask

  task automatic test_credits();
    int window;
    if (!$value$plusargs("window=%d", window)) window = 50000;
    set_receivers(0, 8, 16, 32, 32);
    set_credit_loop(256);
    bring_up(0, 0);
    set_pacing(1);
    check_reserve_held("after link_up rose");

    // one busy VC beside eleven idle ones, then a second VC after the first released
    credit_rate(4, window, 3000, "first VC");
    check_reserve_held("after the first VC went idle");
    credit_rate(7, window, 3000, "second VC");
    check_reserve_held("after the second VC went idle");

    // link drop while shared credits are held, and a reset
    for (int part = 0; part < 2; part++) begin
      longint stop;
      stop = cycle + 3000;
      while (cycle < stop) begin
        @(posedge clk);
        if (offer_now(rng, 95)) void'(offer(0, 10, 1 + rng.below(P - 1), 64));
      end
      gr_tb_log::check(partners[0].outstanding[10] > CREDIT_RESERVE,
                       $sformatf("%s: vc 10 holds only %0d credits under load", part == 0 ? "link" : "reset",
                                 partners[0].outstanding[10]));
      if (part == 0) begin
        link_want[0] = 0;
        wait_cycles(100);
        link_want[0] = 1;
        wait_cycles(50);
        drain(200000);
        check_reserve_held("after link_up fell under shared credits");
      end else begin
        bring_up(0, 0);
        set_pacing(1);
        check_reserve_held("after reset under shared credits");
      end
    end
    check_counters(1);
  endtask

  // ERRORS, PORT DISABLE AND STATISTICS
  function automatic int stats_address(input int port, input int cls, input int index);
    return REG_STATS + 8 * (16 * (4 * port + cls) + index);
  endfunction

  task automatic read_stat(input int port, input int cls, input int index, output longint unsigned value);
    logic [31:0] low;
    logic [31:0] high;
    axil_read(stats_address(port, cls, index), low);
    axil_read(stats_address(port, cls, index) + 4, high);
    value = {high, low};
  endtask

  // Counters per port and class as the model counts them
  task automatic test_stats();
    longint unsigned expect_count[][4][7];
    longint unsigned previous;
    int packets;
    if (!$value$plusargs("packets=%d", packets)) packets = 60;
    bring_up(1, 1);
    set_receivers(15, 4, 40, 16, 32);
    set_gaps(5);
    axil_write(REG_ECN_THRESHOLD + 4, 32'h0);

    // traffic with input drops, and reads of a counter while it moves
    for (int i = 0; i < packets; i++) begin
      for (int p = 0; p < P; p++) begin
        int vc;
        int length;
        fields_t f;
        gr_tb_packet packet;
        vc = rng.below(VCS);
        length = random_length(40);
        f = random_fields(vc, length);
        f.ce = 0;
        packet = make_packet(p, vc, f, length);
        if (rng.chance(4)) begin
          packet.err_last = 1;
          packet.fault = "err";
        end else if (rng.chance(4)) begin
          packet.bytes[14] ^= 8'h21;
          packet.fault = "crc";
        end
        send(packet);
      end
    end
    previous = 0;
    for (int i = 0; i < 40; i++) begin
      longint unsigned value;
      wait_cycles(rng.range(20, 200));
      read_stat(1, 1, 1, value);
      gr_tb_log::check(value >= previous, $sformatf("STATS[1][1][1] went from %0d back to %0d", previous, value));
      previous = value;
    end
    drain(400000);
    wait_cycles(300);

    expect_count = new[P];
    foreach (expect_count[p, c, k]) expect_count[p][c][k] = 0;
    foreach (sb.arrived[i]) begin
      gr_tb_packet packet;
      hdr_t head;
      int cls;
      int length;
      packet = sb.arrived[i];
      head = packet.header();
      cls = int'(head[8*1+6+:2]);
      length = hdr_length(head);
      if (packet.delivered) begin
        expect_count[packet.source][cls][0]++;
        expect_count[packet.source][cls][1] += length;
        expect_count[packet.out_port][cls][2]++;
        expect_count[packet.out_port][cls][3] += length;
        if (packet.out_marked) expect_count[packet.out_port][cls][6]++;
      end else if (!packet.lost) begin
        expect_count[packet.source][cls][4]++;
      end
    end
    gr_tb_log::check(previous <= expect_count[1][1][1],
                     $sformatf("STATS[1][1][1] read %0d under traffic, above its final %0d", previous,
                               expect_count[1][1][1]));
    for (int p = 0; p < P; p++) begin
      for (int c = 0; c < 4; c++) begin
        for (int k = 0; k < 7; k++) begin
          longint unsigned value;
          read_stat(p, c, k, value);
          gr_tb_log::check(value == expect_count[p][c][k],
                           $sformatf("STATS[%0d][%0d][%0d] is %0d, model %0d", p, c, k, value, expect_count[p][c][k]));
        end
      end
    end
    $display("stats: %0d packets, %0d delivered, %0d marked", sb.arrived.size(), sb.delivered, sb.cover_marked);
    check_counters(1);
  endtask

  // Packets to or from a port under disable may be delivered, counted or discarded
  function automatic void mark_vanishing(input int port);
    foreach (sb.arrived[i]) begin
      gr_tb_packet p;
      p = sb.arrived[i];
      if (!p.delivered && (p.source == port || p.target == port)) p.may_vanish = 1;
    end
    foreach (partners[s]) begin
      for (int v = 0; v < VCS; v++) begin
        for (int i = 0; i < partners[s].queue[v].size(); i++)
          if (partners[s].queue[v][i].target == port) partners[s].queue[v][i].may_vanish = 1;
      end
    end
  endfunction

  // Read PORT_STATUS back to back until the masked bits match, then extra_reads reads more
  task automatic wait_port_status(input int port, input logic [31:0] expect_value, input logic [31:0] mask,
                                  input string what, input int extra_reads = 0);
    logic [31:0] value;
    longint start;
    start = cycle;
    value = ~expect_value;
    while ((value & mask) !== (expect_value & mask) && cycle - start < 40000) begin
      axil_read(REG_PORT_STATUS + 4 * port, value);
      gr_tb_log::progress();
    end
    gr_tb_log::check((value & mask) === (expect_value & mask),
                     $sformatf("port %0d %s: PORT_STATUS %h, expected %h under mask %h", port, what, value,
                               expect_value, mask));
    repeat (extra_reads) axil_read(REG_PORT_STATUS + 4 * port, value);
  endtask

  function automatic void uniform_load(input int packets_per_port, input int long_from);
    for (int i = 0; i < packets_per_port; i++) begin
      for (int p = 0; p < P; p++) begin
        int vc;
        int length;
        int target;
        gr_tb_packet packet;
        vc = rng.below(VCS);
        target = rng.below(P);
        length = (p == long_from) ? MAX_BYTES - 16 * rng.below(8) : random_length(30);
        packet = make_packet(p, vc, to_port(target, vc, length), length);
        packet.target = target;
        send(packet);
      end
    end
  endfunction

  // A port is disabled under full load with its long packets mid-reassembly at other outputs
  task automatic test_disable();
    int port;
    logic [31:0] status;
    port = 3;
    bring_up(0, 0);
    set_receivers(10, 8, 40, 16, 32);
    foreach (receivers[p]) receivers[p].err_allowed = 1;
    axil_write(REG_IRQ_STATUS, IRQ_ALL);

    // enough queued that every port is still busy when the disable is written
    for (int round = 0; round < 2; round++) begin
      uniform_load(200, port);
      wait_cycles(2500 + 500 * round);
      mark_vanishing(port);
      write_port(port, 1'b0, PORT_ENDPOINT);
      if (round == 0) begin
        wait_port_status(port, 32'h4, 32'h7, "after the disable");
        axil_read(REG_IRQ_STATUS, status);
        gr_tb_log::check(status[19] === 1'b1, $sformatf("IRQ_STATUS %h without bit 19 after a disable", status));
        wait_cycles(500);
        mark_vanishing(port);
        write_port(port, 1'b1, PORT_ENDPOINT);
      end else begin
        // enabled again while the sequence runs
        wait_cycles(4);
        write_port(port, 1'b1, PORT_ENDPOINT);
      end
      wait_port_status(port, 32'h1, 32'h0FFF_000F, "after the enable");
      mark_vanishing(port);
      drain(400000);
      begin
        int removed;
        removed = 0;
        foreach (sb.arrived[i]) if (sb.arrived[i].may_vanish && !sb.arrived[i].delivered) removed++;
        $display("disable: round %0d, %0d packets to or from port %0d not delivered so far", round, removed, port);
      end
    end

    // every buffer came back: clean status everywhere, reserves held, and a full burst through the port
    for (int p = 0; p < P; p++) read_expect(REG_PORT_STATUS + 4 * p, 32'h1, 32'h0FFF_000F);
    check_reserve_held("after the disable rounds");
    for (int i = 0; i < 30; i++) begin
      for (int p = 0; p < P; p++) begin
        int vc;
        vc = rng.below(VCS);
        send(make_packet(p, vc, to_port(port, vc, MAX_BYTES), MAX_BYTES));
        send(make_packet(port, vc, to_port(p, vc, MAX_BYTES), MAX_BYTES));
      end
    end
    drain(600000);
    check_counters(1);
  endtask

  // REGISTER ACCESS RACES
  // A write and a read presented in the same cycle: the write goes first and the read returns its value
  task automatic same_cycle_access(input int address, input logic [31:0] data, output logic [31:0] read_value,
                                   output bit answered);
    bit write_done;
    bit read_done;
    longint start;
    model.table_write(address, data);
    s_axil_awvalid <= 1'b1;
    s_axil_awaddr <= ADDR_W'(address);
    s_axil_wvalid <= 1'b1;
    s_axil_wdata <= data;
    s_axil_wstrb <= 4'hF;
    s_axil_bready <= 1'b1;
    s_axil_arvalid <= 1'b1;
    s_axil_araddr <= ADDR_W'(address);
    s_axil_rready <= 1'b1;
    write_done = 0;
    read_done = 0;
    read_value = 'x;
    start = cycle;
    while (!(write_done && read_done) && cycle - start < AXI_TIMEOUT) begin
      @(posedge clk);
      if (s_axil_awvalid && s_axil_awready === 1'b1) s_axil_awvalid <= 1'b0;
      if (s_axil_wvalid && s_axil_wready === 1'b1) s_axil_wvalid <= 1'b0;
      if (s_axil_arvalid && s_axil_arready === 1'b1) s_axil_arvalid <= 1'b0;
      if (s_axil_bvalid === 1'b1 && !write_done) begin
        write_done = 1;
        s_axil_bready <= 1'b0;
        gr_tb_log::check(s_axil_bresp === RESP_OKAY, $sformatf("write 0x%04h meeting a read not OKAY", address));
      end
      if (s_axil_rvalid === 1'b1 && !read_done) begin
        read_done = 1;
        read_value = s_axil_rdata;
        s_axil_rready <= 1'b0;
      end
    end
    clear_bus();
    answered = write_done && read_done;
    gr_tb_log::progress();
  endtask

  task automatic check_same_cycle(input int address, input logic [31:0] data, input logic [31:0] mask,
                                  input string when);
    logic [31:0] value;
    bit answered;
    same_cycle_access(address, data, value, answered);
    gr_tb_log::check(answered, $sformatf("%s: write and read of 0x%04h not both answered", when, address));
    gr_tb_log::check((value & mask) === (data & mask),
                     $sformatf("%s: read of 0x%04h meeting a write returned %h, written %h", when, address, value,
                               data));
  endtask

  task automatic test_races();
    int addresses[4];
    logic [31:0] values[4];
    logic [31:0] masks[4];
    addresses = '{REG_GROUP_TABLE + 4 * 77, REG_CLASS_STRICT, REG_UGAL_LIST + 4 * 200, REG_ECN_THRESHOLD + 8};
    values = '{32'h8000_0304, 32'h0000_0006, 32'h0000_0091, 32'h0000_0155};
    masks = '{32'h8000_FFFF, 32'h0000_000F, 32'h0000_00FF, 32'h0000_03FF};

    // an access in the first cycle after each reset, table windows held until initialization ends
    for (int round = 0; round < 4; round++) begin
      apply_reset(8 + 3 * round);
      check_same_cycle(addresses[round], values[round], masks[round], $sformatf("reset %0d", round));
      in_reset_check = 0;
      wait_init();
    end

    // after initialization, a register and a table entry
    bring_up(0, 0);
    check_same_cycle(REG_ECN_THRESHOLD + 4, 32'h0000_0222, 32'h3FF, "running");
    check_same_cycle(REG_SWITCH_TABLE + 4 * 3, 32'h8000_0002, 32'h8000_00FF, "running");

    // a table write and read held while a swap copies the banks, then two writes to one entry before a swap
    axil_write(REG_SWAP, 32'h1);
    check_same_cycle(REG_ENDPOINT_TABLE + 4 * 9, 32'h8000_0003, 32'h8000_00FF, "swap busy");
    axil_write(REG_ENDPOINT_TABLE + 4 * 10, 32'h8000_0001);
    axil_write(REG_ENDPOINT_TABLE + 4 * 10, 32'h8000_0006);
    swap_tables();
    wait_cycles(50);
    send(make_packet(0, 0, to_port(10, 0, 64), 64));
    drain(5000);
    gr_tb_log::check(sb.delivered == 1 && sb.arrived[0].out_port == 6,
                     $sformatf("the later of two writes before a swap did not route: %0d delivered", sb.delivered));
    check_counters(1);
  endtask

`ifdef GR_TB_INJECT
  // MEMORY ERROR INJECTION
  // Requests are served by the generate block of the port at the next clock edge, because the RAM arrays can
  // only be named with a constant port index.
  localparam int MEM_IN_CELL = 0;
  localparam int MEM_IN_LINK = 1;
  localparam int MEM_OUT_CELL = 2;
  localparam int MEM_OUT_LINK = 3;
  localparam int MEM_IN_FREE = 4;
  localparam int MEM_OUT_FREE = 5;

  int inject_request;
  int inject_done[P];
  bit inject_search;
  int inject_kind;
  int inject_port;
  int inject_address;
  int inject_bits[2];
  logic [127:0] inject_pattern;
  logic [127:0] inject_mask;
  int found_address;
  int found_count;

`define GR_TB_SERVE(MEM) \
  if (inject_search) begin \
    for (int a = 0; a < $size(MEM); a++) begin \
      if ((128'(MEM[a]) & inject_mask) === inject_pattern) begin \
        found_count++; \
        found_address = a; \
      end \
    end \
  end else begin \
    for (int b = 0; b < 2; b++) \
      if (inject_bits[b] >= 0) MEM[inject_address][inject_bits[b]] = ~MEM[inject_address][inject_bits[b]]; \
  end

  for (genvar p = 0; p < P; p++) begin : g_inject
    initial inject_done[p] = 0;
    always @(posedge clk) begin
      if (inject_port == p && inject_request != inject_done[p]) begin
        inject_done[p] = inject_request;
        case (inject_kind)
          MEM_IN_CELL: `GR_TB_SERVE(dut.g_in[p].u_in_slice.u_ibuf.u_cell_ram.u_mem.mem)
          MEM_IN_LINK: `GR_TB_SERVE(dut.g_in[p].u_in_slice.u_ibuf.u_link_ram.u_mem.mem)
          MEM_OUT_CELL: `GR_TB_SERVE(dut.g_out[p].u_out_slice.u_obuf.u_cell_ram.u_mem.mem)
          MEM_OUT_LINK: `GR_TB_SERVE(dut.g_out[p].u_out_slice.u_obuf.u_link_ram.u_mem.mem)
          MEM_IN_FREE: `GR_TB_SERVE(dut.g_in[p].u_in_slice.u_ibuf.u_free.u_list_ram.u_mem.mem)
          default: `GR_TB_SERVE(dut.g_out[p].u_out_slice.u_obuf.u_free.u_fifo_ram.u_mem.mem)
        endcase
      end
    end
  end

  task automatic serve_inject();
    inject_request++;
    wait_cycles(2);
  endtask

  // Words whose first 16 bytes are those of cell k of a packet
  task automatic count_cell(input int kind, input int port, input gr_tb_packet packet, input int cell_index);
    int base;
    base = cell_index * BEAT_BYTES * CELL_BEATS;
    inject_pattern = '0;
    for (int i = 0; i < 16; i++) inject_pattern[8*i+:8] = packet.bytes[base+i];
    inject_mask = '1;
    inject_search = 1;
    inject_kind = kind;
    inject_port = port;
    found_count = 0;
    found_address = -1;
    serve_inject();
  endtask

  // Address of the cell whose first 16 bytes are those of cell k of a packet, -1 unless exactly one matches
  task automatic find_cell(input int kind, input int port, input gr_tb_packet packet, input int cell_index,
                           output int address);
    count_cell(kind, port, packet, cell_index);
    gr_tb_log::check(found_count == 1, $sformatf("cell %0d of %s found %0d times in memory %0d of port %0d", cell_index,
                                                 packet.describe(), found_count, kind, port));
    address = (found_count == 1) ? found_address : -1;
  endtask

  // The last-written free-list entry whose buffer address no other entry holds. Address 0 is skipped, because
  // words the list has never written read 0 after initialization. The list's head entry is read ahead as soon
  // as it is written, so an error flipped there later is never read, and the entry farthest from it is taken.
  task automatic find_free(input int kind, input int port, input int cells, output int address);
    address = -1;
    for (int value = 1; value < cells; value++) begin
      inject_pattern = 128'(value);
      inject_mask = 128'(cells - 1);
      inject_search = 1;
      inject_kind = kind;
      inject_port = port;
      found_count = 0;
      found_address = -1;
      serve_inject();
      if ((found_count == 1) && (found_address > address)) address = found_address;
    end
    gr_tb_log::check(address >= 0, $sformatf("no free-list entry of memory %0d of port %0d found", kind, port));
  endtask

  task automatic flip_bits(input int kind, input int port, input int address, input int first_bit,
                           input int second_bit);
    if (address < 0) return;
    inject_search = 0;
    inject_kind = kind;
    inject_port = port;
    inject_address = address;
    inject_bits[0] = first_bit;
    inject_bits[1] = second_bit;
    serve_inject();
    $display("[%0d] flipped bits %0d and %0d of word %0d in memory %0d of port %0d", cycle, first_bit, second_bit,
             address, kind, port);
  endtask

  task automatic read_ecc(input int port, input int index, output int unsigned value);
    logic [31:0] data;
    axil_read(REG_ECC_COUNT + 32 * port + 4 * index, data);
    value = data;
  endtask

  // Hold packets in the input buffer: the output VC is blocked downstream and full of largest packets. More
  // are sent than the output buffer and both input buffers can take, so fillers still waiting at the partners
  // show that the output buffer refuses the VC.
  task automatic fill_blocked_vc(input int out_port, input int vc, input int first_input);
    for (int i = 0; i < 60; i++) begin
      send(make_packet(first_input, vc, to_port(out_port, vc, MAX_BYTES), MAX_BYTES));
      send(make_packet(first_input + 1, vc, to_port(out_port, vc, MAX_BYTES), MAX_BYTES));
    end
    wait_cycles(6000);
    gr_tb_log::check(!partners[first_input].idle() && !partners[first_input+1].idle(),
                     $sformatf("fillers of output %0d vc %0d did not back up to the partners", out_port, vc));
  endtask

  task automatic unblock(input int out_port, input int vc);
    receivers[out_port].ready_credits[vc] += 1000;
  endtask

  // The blocked output takes its cells again, and the lost link word must have fenced the VOQ
  task automatic check_voq_fenced(input int out_port, input int vc, input string what);
    int unsigned count;
    logic [31:0] status;
    unblock(out_port, vc);
    drain(200000);
    read_ecc(0, 3, count);
    gr_tb_log::check(count == 1, $sformatf("input pointer error counted %0d times", count));
    check_irq_bits(32'h6_0000, what);
    axil_read(REG_PORT_STATUS, status);
    gr_tb_log::check(status[3] === 1'b1, $sformatf("PORT_STATUS[0] %h does not show the fenced VOQ", status));
  endtask

  // A disable and enable of input port 0 clears its fence
  task automatic restart_input_port();
    link_want[0] = 0;
    write_port(0, 1'b0, PORT_ENDPOINT);
    wait_port_status(0, 32'h4, 32'h7, "disable after a fence");
    write_port(0, 1'b1, PORT_ENDPOINT);
    link_want[0] = 1;
    wait_port_status(0, 32'h1, 32'h0FFF_000F, "enable after a fence");
  endtask

  task automatic check_irq_bits(input logic [31:0] bits, input string what);
    logic [31:0] status;
    axil_read(REG_IRQ_STATUS, status);
    gr_tb_log::check((status & bits) == bits, $sformatf("%s: IRQ_STATUS %h lacks %h", what, status, bits));
    axil_write(REG_IRQ_STATUS, bits);
  endtask

  task automatic ecc_setup(input int out_port, input int vc);
    set_receivers(0, 8, 16, 32, 32);
    if (vc >= 0) receivers[out_port].initial_grant[vc] = 0;
    bring_up(0, 0);
    foreach (receivers[p]) receivers[p].err_allowed = 1;
    // Scrubbing is off so that the traffic read, whose queue is known, finds each error.
    axil_write(REG_ECC_CTRL, 32'h0100_0000);
    axil_write(REG_IRQ_STATUS, IRQ_ALL);
  endtask

  // Single and double bit errors in the cell RAMs of a packet held at either buffer
  task automatic ecc_cells();
    int out_port;
    int vc;
    int address;
    int unsigned count;
    out_port = 5;
    vc = 7;
    for (int double_bit = 0; double_bit < 2; double_bit++) begin
      gr_tb_packet held;
      int unsigned poison_before[CAUSES];

      // output cell RAM: the packet waits for downstream credits
      ecc_setup(out_port, vc);
      read_drop_counts(poison_before);
      held = make_packet(0, vc, to_port(out_port, vc, 300), 300);
      if (double_bit) held.forced_cause = CAUSE_POISON;
      send(held);
      wait_cycles(2000);
      find_cell(MEM_OUT_CELL, out_port, held, 1, address);
      flip_bits(MEM_OUT_CELL, out_port, address, 8 * 20 + 3, double_bit ? 8 * 20 + 4 : -1);
      unblock(out_port, vc);
      drain(50000);
      read_ecc(out_port, double_bit ? 5 : 4, count);
      gr_tb_log::check(count == 1, $sformatf("output cell %s error counted %0d times", double_bit ? "double" : "single",
                                             count));
      check_irq_bits(double_bit ? 32'h2_0000 : 32'h1_0000, "output cell error");
      check_counters(0);

      // input cell RAM: the packet waits behind a full output VC
      ecc_setup(out_port, vc);
      fill_blocked_vc(out_port, vc, 1);
      held = make_packet(0, vc, to_port(out_port, vc, 3 * BEAT_BYTES * CELL_BEATS), 3 * BEAT_BYTES * CELL_BEATS);
      if (double_bit) held.forced_cause = CAUSE_POISON;
      send(held);
      wait_cycles(1000);
      find_cell(MEM_IN_CELL, 0, held, 2, address);
      flip_bits(MEM_IN_CELL, 0, address, 8 * 40 + 1, double_bit ? 8 * 70 + 6 : -1);
      unblock(out_port, vc);
      drain(200000);
      read_ecc(0, double_bit ? 1 : 0, count);
      gr_tb_log::check(count == 1, $sformatf("input cell %s error counted %0d times", double_bit ? "double" : "single",
                                             count));
      check_irq_bits(double_bit ? 32'h2_0000 : 32'h1_0000, "input cell error");
      check_counters(0);
    end
  endtask

  // Uncorrectable pointers: cell 8 of a 16-cell packet in its VOQ, then a packet in an output VC queue
  task automatic ecc_pointers();
    int out_port;
    int vc;
    int address;
    int unsigned count;
    logic [31:0] status;
    gr_tb_packet held;
    gr_tb_packet behind[$];
    out_port = 5;
    vc = 7;

    // single errors in both link RAMs are corrected and counted
    ecc_setup(out_port, vc);
    fill_blocked_vc(out_port, vc, 1);
    held = make_packet(0, vc, to_port(out_port, vc, MAX_BYTES), MAX_BYTES);
    send(held);
    wait_cycles(1500);
    find_cell(MEM_IN_CELL, 0, held, 5, address);
    flip_bits(MEM_IN_LINK, 0, address, 1, -1);
    unblock(out_port, vc);
    drain(200000);
    read_ecc(0, 2, count);
    gr_tb_log::check(count == 1, $sformatf("input pointer single error counted %0d times", count));
    check_irq_bits(32'h1_0000, "input pointer single error");
    check_counters(0);
    ecc_setup(out_port, vc);
    for (int i = 0; i < 3; i++) send(make_packet(1, vc, to_port(out_port, vc, 400), 400));
    wait_cycles(2000);
    held = sb.by_tag[next_tag - 2];
    find_cell(MEM_OUT_CELL, out_port, held, 1, address);
    flip_bits(MEM_OUT_LINK, out_port, address, 0, -1);
    unblock(out_port, vc);
    drain(50000);
    read_ecc(out_port, 6, count);
    gr_tb_log::check(count == 1, $sformatf("output pointer single error counted %0d times", count));
    check_irq_bits(32'h1_0000, "output pointer single error");
    check_counters(0);

    // input link RAM
    ecc_setup(out_port, vc);
    fill_blocked_vc(out_port, vc, 1);
    held = make_packet(0, vc, to_port(out_port, vc, MAX_BYTES), MAX_BYTES);
    held.forced_cause = CAUSE_POISON;
    send(held);
    for (int i = 0; i < 3; i++) begin
      gr_tb_packet p;
      p = make_packet(0, vc, to_port(out_port, vc, 200), 200);
      p.may_vanish = 1;
      p.forced_cause = CAUSE_POISON;
      behind.push_back(p);
      send(p);
    end
    send(make_packet(0, 2, to_port(out_port, 2, 500), 500));
    send(make_packet(0, vc, to_port(2, vc, 500), 500));
    wait_cycles(1500);
    find_cell(MEM_IN_CELL, 0, held, 8, address);
    flip_bits(MEM_IN_LINK, 0, address, 0, 1);
    check_voq_fenced(out_port, vc, "input pointer error");

    // later packets for the fenced VOQ are dropped at the input, and a disable clears the fence
    for (int i = 0; i < 2; i++) begin
      gr_tb_packet p;
      p = make_packet(0, vc, to_port(out_port, vc, 100), 100);
      p.forced_cause = CAUSE_FENCED;
      send(p);
    end
    drain(50000);
    restart_input_port();
    send(make_packet(0, vc, to_port(out_port, vc, 700), 700));
    drain(50000);
    check_counters(0);

    // output link RAM: the pointer after the second of five queued packets
    ecc_setup(out_port, vc);
    behind.delete();
    for (int i = 0; i < 5; i++) begin
      gr_tb_packet p;
      p = make_packet(1, vc, to_port(out_port, vc, 150), 150);
      if (i == 1) p.may_vanish = 1;
      if (i > 1) p.forced_cause = CAUSE_FENCED;
      behind.push_back(p);
      send(p);
    end
    send(make_packet(1, 1, to_port(out_port, 1, 400), 400));
    wait_cycles(2000);
    find_cell(MEM_OUT_CELL, out_port, behind[1], 0, address);
    flip_bits(MEM_OUT_LINK, out_port, address, 0, 1);
    unblock(out_port, vc);
    drain(50000);
    for (int i = 0; i < 2; i++) begin
      gr_tb_packet p;
      p = make_packet(2, vc, to_port(out_port, vc, 100), 100);
      p.forced_cause = CAUSE_FENCED;
      send(p);
    end
    send(make_packet(2, 1, to_port(out_port, 1, 100), 100));
    drain(50000);
    read_ecc(out_port, 7, count);
    gr_tb_log::check(count == 1, $sformatf("output pointer error counted %0d times", count));
    check_irq_bits(32'h6_0000, "output pointer error");
    axil_read(REG_PORT_STATUS + 4 * out_port, status);
    gr_tb_log::check(status[16+vc] === 1'b1, $sformatf("PORT_STATUS[%0d] %h does not show output VC %0d fenced",
                                                       out_port, status, vc));
    check_counters(0);
  endtask

  // Free-list entries of input 0 and output 5, written by a first burst, then enough traffic to use every cell
  task automatic ecc_free();
    int address;
    int unsigned count;
    logic [31:0] status;
    for (int side = 0; side < 2; side++) begin
      for (int double_bit = 0; double_bit < 2; double_bit++) begin
        ecc_setup(5, -1);
        for (int i = 0; i < 16; i++) begin
          if (side == 0) send(make_packet(0, i % VCS, to_port(1 + i % (P - 1), i % VCS, 300), 300));
          else send(make_packet(i % 5, i % VCS, to_port(5, i % VCS, 300), 300));
        end
        drain(20000);
        if (side == 0) find_free(MEM_IN_FREE, 0, IBUF_CELLS, address);
        else find_free(MEM_OUT_FREE, 5, OBUF_CELLS, address);
        flip_bits(side == 0 ? MEM_IN_FREE : MEM_OUT_FREE, side == 0 ? 0 : 5, address, 0, double_bit ? 1 : -1);
        for (int i = 0; i < 3 * IBUF_CELLS / (MAX_BYTES / (BEAT_BYTES * CELL_BEATS)) / 2; i++) begin
          int vc;
          vc = i % VCS;
          if (side == 0) send(make_packet(0, vc, to_port(1 + i % (P - 1), vc, MAX_BYTES), MAX_BYTES));
          else send(make_packet(i % 5, vc, to_port(5, vc, MAX_BYTES), MAX_BYTES));
        end
        drain(400000);
        read_ecc(side == 0 ? 0 : 5, (side == 0 ? 2 : 6) + double_bit, count);
        gr_tb_log::check(count == 1, $sformatf("%s free-list %s error counted %0d times", side == 0 ? "input" : "output",
                                               double_bit ? "double" : "single", count));
        check_irq_bits(double_bit ? 32'h2_0000 : 32'h1_0000, "free-list error");
        axil_read(REG_IRQ_STATUS, status);
        gr_tb_log::check(status[18] === 1'b0, "a free-list error fenced a queue");
        check_counters(0);
      end
    end
  endtask

  // A fenced input VOQ that holds most of its VC's cells at that input. The input alpha of the class is 1/8,
  // so those cells would leave the VC too few credits for its load if they stayed in its held count.
  localparam int FENCE_VC = 7;
  localparam int FENCE_OUTPUT = 5;
  localparam int FENCE_SPARE_OUTPUT = 6;

  // Cells input 0 sends on FENCE_VC towards a blocked output before it stalls
  task automatic fill_until_stall(input int out_port, ref gr_tb_packet fill[$], output int cells);
    longint used_before;
    used_before = partners[0].used[FENCE_VC];
    for (int i = 0; i < 30; i++) begin
      gr_tb_packet p;
      p = make_packet(0, FENCE_VC, to_port(out_port, FENCE_VC, MAX_BYTES), MAX_BYTES);
      fill.push_back(p);
      send(p);
    end
    wait_cycles(6000);
    cells = int'(partners[0].used[FENCE_VC] - used_before);
    gr_tb_log::check(partners[0].queue[FENCE_VC].size() != 0,
                     $sformatf("fill of output %0d vc %0d did not back up to the partner", out_port, FENCE_VC));
  endtask

  task automatic ecc_fence();
    gr_tb_packet fill[$];
    gr_tb_packet victim;
    int victim_index;
    int address;
    int stuck;
    int accepted_before;
    int accepted_after;

    set_receivers(0, 8, 16, 32, 32);
    receivers[FENCE_OUTPUT].initial_grant[FENCE_VC] = 0;
    receivers[FENCE_SPARE_OUTPUT].initial_grant[FENCE_VC] = 0;
    bring_up(0, 0);
    foreach (receivers[p]) receivers[p].err_allowed = 1;
    axil_write(REG_ECC_CTRL, 32'h0100_0000);
    axil_write(REG_THRESHOLD + 4 * (FENCE_VC / VCS_PER_CLASS), 32'h0000_0300);
    axil_write(REG_IRQ_STATUS, IRQ_ALL);

    // fill, then take back what still waits at the partner
    fill_until_stall(FENCE_OUTPUT, fill, accepted_before);
    partners[0].queue[FENCE_VC].delete();

    // VOQ head, the first packet not yet in the output buffer
    victim_index = -1;
    foreach (fill[i]) begin
      if (victim_index >= 0 || !fill[i].complete) continue;
      count_cell(MEM_OUT_CELL, FENCE_OUTPUT, fill[i], 0);
      if (found_count == 0) victim_index = i;
    end
    gr_tb_log::check(victim_index >= 0, "no filler packet waits in the VOQ");
    if (victim_index < 0) return;
    victim = fill[victim_index];
    find_cell(MEM_IN_CELL, 0, victim, 8, address);
    flip_bits(MEM_IN_LINK, 0, address, 0, 1);
    victim.forced_cause = CAUSE_POISON;
    stuck = 0;
    for (int i = victim_index + 1; i < fill.size(); i++) begin
      if (fill[i].beats_accepted == 0) continue;
      fill[i].may_vanish = 1;
      fill[i].forced_cause = CAUSE_POISON;
      stuck += (fill[i].beats_accepted + CELL_BEATS - 1) / CELL_BEATS;
    end
    $display("fence: %0d cells accepted before the stall, packet %0d of the fill heads the VOQ, %0d cells behind it",
             accepted_before, victim_index, stuck);
    check_voq_fenced(FENCE_OUTPUT, FENCE_VC, "fenced VOQ");

    // fenced VC at 50 % to the other outputs
    set_credit_loop(256);
    set_pacing(1);
    begin
      int offered;
      int delivered;
      int peak;
      int targets[$];
      for (int o = 1; o < P; o++) if (o != FENCE_OUTPUT && o != FENCE_SPARE_OUTPUT) targets.push_back(o);
      offer_window(FENCE_VC, 50, targets, 3000, 20000, offered, delivered, peak);
      $display("fence: vc %0d of input 0 while fenced, %0d offered, %0d delivered, most credits outstanding %0d",
               FENCE_VC, offered, delivered, peak);
      gr_tb_log::check(offered > 0 && delivered * 1000 >= offered * 995,
                       $sformatf("vc %0d of input 0 delivered %0d of %0d offered at 50 %% load beside its fenced VOQ",
                                 FENCE_VC, delivered, offered));
    end
    drain(200000);
    check_reserve_held("while the VOQ is fenced");

    // port reinitialized, same fill towards the spare output
    set_pacing(0);
    set_credit_loop(0);
    restart_input_port();
    check_reserve_held("after the port was enabled again");
    fill.delete();
    fill_until_stall(FENCE_SPARE_OUTPUT, fill, accepted_after);
    $display("fence: %0d cells accepted before the stall after the port was enabled again, %0d before the fence",
             accepted_after, accepted_before);
    gr_tb_log::check(accepted_after >= accepted_before - CREDIT_RESERVE,
                     $sformatf("input 0 vc %0d took %0d cells after the fence was cleared, %0d before it",
                               FENCE_VC, accepted_after, accepted_before));
    unblock(FENCE_SPARE_OUTPUT, FENCE_VC);
    drain(200000);
    check_counters(0);
  endtask

  task automatic test_ecc();
    string part;
    if (!$value$plusargs("part=%s", part)) part = "cells";
    if (part == "cells") ecc_cells();
    else if (part == "pointers") ecc_pointers();
    else if (part == "free") ecc_free();
    else if (part == "fence") ecc_fence();
    else gr_tb_log::fail($sformatf("unknown part %s", part));
  endtask
`else
  task automatic test_ecc();
    gr_tb_log::fail("memory error injection needs the GR_TB_INJECT define");
  endtask
`endif

  // MAIN
  initial begin
    // Start high and fall at once, so the asynchronous reset sees an edge even from a random two-state start.
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    cycle = 0;
    env_ready = 0;
    running = 0;
    in_reset_check = 0;
    startup_reset = 1;
    reset_edges = 0;
    next_tag = 1;
`ifdef GR_TB_INJECT
    inject_request = 0;
`endif
    rx_tvalid = '0;
    rx_tdata = '0;
    rx_tkeep = '0;
    rx_tlast = '0;
    rx_tuser = '0;
    rx_rls_valid = '0;
    rx_rls_vc = '0;
    rx_rls_count = '0;
    tx_tready = '0;
    tx_crd_valid = '0;
    tx_crd_vc = '0;
    tx_crd_count = '0;
    link_up = '0;
    s_axil_awvalid = 1'b0;
    s_axil_awaddr = '0;
    s_axil_awprot = '0;
    s_axil_wvalid = 1'b0;
    s_axil_wdata = '0;
    s_axil_wstrb = '0;
    s_axil_bready = 1'b0;
    s_axil_arvalid = 1'b0;
    s_axil_araddr = '0;
    s_axil_arprot = '0;
    s_axil_rready = 1'b0;
    foreach (link_want[p]) link_want[p] = 0;

    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("iterations=%d", iterations)) iterations = 1;
    rng = new(longint'(seed));
    model = new(P, BEAT_BYTES, CELL_BEATS, CFG.max_pkt_cells);
    sb = new(model);
    if ($test$plusargs("trace")) sb.log_deliveries = 1;
    for (int p = 0; p < P; p++) begin
      partners[p] = new(p, BEAT_BYTES, CELL_BEATS, sb, longint'(seed) * 1000 + p);
      receivers[p] = new(p, BEAT_BYTES, CELL_BEATS, sb, longint'(seed) * 1000 + 500 + p);
    end
    set_credit_loop(0);
    void'(check_crc_model());
    env_ready = 1;
    running = 1;
    $display("test %s, seed %0d, %0d ports, %0d-bit beat", test_name, seed, P, DATA_W);

    case (test_name)
      "smoke": test_smoke();
      "regs": test_regs();
      "lengths": test_lengths();
      "drops": test_drops();
      "reset": test_reset();
      "swap": test_swap();
      "random": test_random();
      "link": test_link();
      "link_rx": test_link_rx();
      "latency": test_latency();
      "speed": test_speed();
      "throughput": test_throughput();
      "fairness": test_fairness();
      "isolation": test_isolation();
      "converge": test_converge();
      "pacing": test_pacing();
      "ecn": test_ecn();
      "fill_slot": test_fill_slot();
      "ugal": test_ugal();
      "ugal_swap": test_ugal_swap();
      "credits": test_credits();
      "stats": test_stats();
      "disable": test_disable();
      "ecc": test_ecc();
      "races": test_races();
      "route_rules": test_route_rules();
      "lone": test_lone();
      "ordered": test_ordered();
      "port_ready": test_port_ready();
      default: gr_tb_log::fail($sformatf("unknown test %s", test_name));
    endcase
    finish_run();
  end

  function automatic bit check_crc_model();
    hdr_t text;
    text = '0;
    for (int i = 0; i < 9; i++) text[8*i+:8] = 8'h31 + 8'(i);
    gr_tb_log::check(crc16_bytes(text, 9) == 16'h29B1, "CRC model fails its check value");
    return 1;
  endfunction

endmodule
