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
