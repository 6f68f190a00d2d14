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

// Reset asserted while packets cross both sides of the core. In the first cycle after rst_n rises every input
// offers a beat, every output gets a credit record and a release, and the host presents a write and a read.
// The ports stay disabled after reset, so no stream transfer, grant or credit may be taken until the host
// enables them. With +part=first_cycle the beats are offered for 16 cycles, and rx_tready is checked through
// every cycle in which STATUS still reads init_done clear. With +part=disabled the beats stay offered until 200
// cycles after init_done, and rx_tready is checked throughout. A MAC whose link never came up would withdraw
// the beats the same way before the port is enabled. Every beat the core takes must be counted as a drop.
bit quiet_watch;
int quiet_cycles[4];
longint quiet_first[4];
int quiet_taken;

always @(posedge clk) begin
  if (quiet_watch) begin
    logic [3:0] active;
    active = {port_ready !== '0, rx_crd_valid !== '0, tx_tvalid !== '0, rx_tready !== '0};
    for (int p = 0; p < P; p++) if (rx_tvalid[p] === 1'b1 && rx_tready[p] === 1'b1) quiet_taken++;
    for (int i = 0; i < 4; i++) begin
      if (active[i]) begin
        if (quiet_cycles[i] == 0) quiet_first[i] = cycle;
        quiet_cycles[i]++;
      end
    end
  end
end

task automatic test_reset_ports();
  localparam int STALE_VC = 0;
  localparam logic [31:0] ECN_VALUE = 32'h0000_02A5;
  string part;
  string names[4];
  logic [31:0] value;
  bit hold_offers;
  bit in_packet_rx;
  bit in_packet_tx;
  bit write_done;
  bit read_done;
  longint start;
  longint released;
  longint init_seen;
  longint init_clear_read;
  logic [31:0] status;
  int unsigned counted;

  if (!$value$plusargs("part=%s", part)) part = "first_cycle";
  if (part != "first_cycle" && part != "disabled") begin
    gr_tb_log::fail($sformatf("unknown part %s", part));
    return;
  end
  hold_offers = (part == "disabled");
  names = '{"rx_tready", "tx_tvalid", "rx_crd_valid", "port_ready"};

  bring_up(0, 0);
  set_receivers(10, 8, 40, 16, 24);
  for (int i = 0; i < 40; i++) begin
    for (int p = 0; p < P; p++) begin
      int vc;
      int length;
      vc = rng.below(VCS);
      length = random_length(20);
      send(make_packet(p, vc, to_port(rng.below(P), vc, length), length));
    end
  end

  // wait for a packet in mid-flight on an input and on an output
  start = cycle;
  in_packet_rx = 0;
  in_packet_tx = 0;
  while (!(in_packet_rx && in_packet_tx) && cycle - start < 20000) begin
    @(posedge clk);
    in_packet_rx = 0;
    in_packet_tx = 0;
    foreach (partners[p]) if (partners[p].current != null && partners[p].beat > 0) in_packet_rx = 1;
    foreach (receivers[p]) if (receivers[p].in_packet) in_packet_tx = 1;
  end
  gr_tb_log::check(in_packet_rx && in_packet_tx,
                   $sformatf("no packet in mid-flight to reset under: input %b output %b", in_packet_rx,
                             in_packet_tx));

  // assert reset between edges
  #2;
  in_reset_check = 1;
  rst_n = 1'b0;
  model.reset();
  sb.clear();
  foreach (partners[p]) foreach (partners[p].queue[v]) partners[p].queue[v].delete();
  foreach (receivers[p]) receivers[p].core_reset = 1;
  clear_bus();
  wait_cycles(20);

  // The test holds the port inputs from here until the ports are enabled again. The offers and records are
  // set between edges, so the harness drives them at the edge where rst_n rises and the core sees them at the
  // first edge after it.
  @(posedge clk);
  env_ready = 0;
  port_hold = 1;
  hold_beats = 0;
  hold_records = 0;
  hold_vc = STALE_VC;
  for (int p = 0; p < P; p++) begin
    gr_tb_packet offer_packet;
    offer_packet = make_packet(p, STALE_VC, to_port((p + 1) % P, STALE_VC, 64), 64);
    hold_data[p] = '0;
    for (int k = 0; k < BEAT_BYTES; k++) hold_data[p][8*k+:8] = offer_packet.bytes[k];
  end
  @(posedge clk);
  #3;
  hold_beats = 1;
  hold_records = 1;
  @(posedge clk);
  rst_n <= 1'b1;
  s_axil_awvalid <= 1'b1;
  s_axil_awaddr <= ADDR_W'(REG_ECN_THRESHOLD + 12);
  s_axil_wvalid <= 1'b1;
  s_axil_wdata <= ECN_VALUE;
  s_axil_wstrb <= 4'hF;
  s_axil_bready <= 1'b1;
  s_axil_arvalid <= 1'b1;
  s_axil_araddr <= ADDR_W'(REG_ECN_THRESHOLD + 12);
  s_axil_rready <= 1'b1;
  foreach (quiet_cycles[i]) quiet_cycles[i] = 0;
  quiet_taken = 0;
  quiet_watch = 1;
  released = cycle;
  #3;
  hold_records = 0;

  // the credit and release records last one cycle, the beats stay offered
  write_done = 0;
  read_done = 0;
  value = 'x;
  while (!(write_done && read_done) && cycle - released < 200) begin
    @(posedge clk);
    if (s_axil_awvalid && s_axil_awready === 1'b1) s_axil_awvalid <= 1'b0;
    if (s_axil_wvalid && s_axil_wready === 1'b1) s_axil_wvalid <= 1'b0;
    if (s_axil_arvalid && s_axil_arready === 1'b1) s_axil_arvalid <= 1'b0;
    if (s_axil_bvalid === 1'b1 && !write_done) begin
      write_done = 1;
      s_axil_bready <= 1'b0;
      gr_tb_log::check(s_axil_bresp === RESP_OKAY, "write in the first cycle after reset not OKAY");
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
  gr_tb_log::check(value === ECN_VALUE,
                   $sformatf("read meeting a write after reset returned %h, expected %h", value, ECN_VALUE));
  clear_bus();
  in_reset_check = 0;
  while (cycle - released < 16) @(posedge clk);
  if (!hold_offers) begin
    #3;
    hold_beats = 0;
  end

  // nothing is taken through the initialization walk and while the ports stay disabled
  status = '0;
  init_clear_read = released;
  while (status[0] !== 1'b1 && cycle - released < 3000) begin
    axil_read(REG_STATUS, status);
    if (status[0] !== 1'b1) init_clear_read = cycle;
  end
  init_seen = cycle;
  gr_tb_log::check(status[0] === 1'b1, "STATUS.init_done not set within 3000 cycles of reset");
  wait_cycles(200);
  #3;
  hold_beats = 0;
  @(posedge clk);
  @(posedge clk);
  quiet_watch = 0;
  $display("reset_ports: rst_n rose before cycle %0d, init_done last read clear at cycle %0d and set at %0d",
           released, init_clear_read, init_seen);
  if (hold_offers)
    gr_tb_log::check(quiet_cycles[0] == 0,
                     $sformatf("rx_tready high in %0d cycles from cycle %0d, every port disabled since reset",
                               quiet_cycles[0], quiet_first[0]));
  else
    gr_tb_log::check(quiet_cycles[0] == 0 || quiet_first[0] > init_clear_read,
                     $sformatf("rx_tready high at cycle %0d, before STATUS.init_done was set", quiet_first[0]));
  for (int i = 1; i < 4; i++)
    gr_tb_log::check(quiet_cycles[i] == 0,
                     $sformatf("%s high in %0d cycles from cycle %0d, every port disabled since reset", names[i],
                               quiet_cycles[i], quiet_first[i]));
  read_drop_counts(drop_base);
  counted = drop_base[CAUSE_LINK] + drop_base[CAUSE_DISABLED];
  gr_tb_log::check(counted == quiet_taken,
                   $sformatf("%0d one-beat packets taken by disabled ports, %0d counted as LINK or DISABLED",
                             quiet_taken, counted));
  foreach (drop_base[c])
    if (c != CAUSE_LINK && c != CAUSE_DISABLED)
      gr_tb_log::check(drop_base[c] == 0, $sformatf("DROP_COUNT[%0d] (%s) is %0d after reset", c, cause_name(c),
                                                    drop_base[c]));
  @(posedge clk);
  port_hold = 0;
  env_ready = 1;

  // A credit record taken while the link was down would let an output start a second largest packet on the
  // stale VC before the receiver returns the first one's credits, which the receiver fails.
  set_receivers(0, 300, 400, 16, 16);
  read_expect(REG_ECN_THRESHOLD + 12, ECN_VALUE);
  write_identity(OWN_GROUP, OWN_SWITCH);
  write_ports(0);
  write_tables(0, 0);
  write_profiles(3'b000, 3'b001, 3'b010, 3'b101);
  swap_tables();
  wait_cycles(64);
  read_drop_counts(drop_base);
  axil_write(REG_IRQ_STATUS, IRQ_ALL);
  for (int i = 0; i < 3; i++) begin
    for (int p = 0; p < P; p++) send(make_packet(p, STALE_VC, to_port((p + 1) % P, STALE_VC, MAX_BYTES), MAX_BYTES));
  end
  for (int i = 0; i < 20; i++) begin
    for (int p = 0; p < P; p++) begin
      int vc;
      int length;
      vc = 1 + rng.below(VCS - 1);
      length = random_length(30);
      send(make_packet(p, vc, to_port(rng.below(P), vc, length), length));
    end
  end
  drain(300000);
  check_counters(1);
endtask
