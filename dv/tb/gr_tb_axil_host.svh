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
