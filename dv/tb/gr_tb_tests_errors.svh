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
  int in_first_bit;
  int in_second_bit;
  int unsigned count;
  out_port = 5;
  vc = 7;

  // input cell bits, one in each beat of the stored cell
  in_first_bit = 8 * (BEAT_BYTES * 5 / 8) + 1;
  in_second_bit = 8 * (BEAT_BYTES + 6) + 6;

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
    flip_bits(MEM_IN_CELL, 0, address, in_first_bit, double_bit ? in_second_bit : -1);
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
  stuck = model.cells_of(MAX_BYTES) - 8;  // the victim from the broken link word on
  for (int i = victim_index + 1; i < fill.size(); i++) begin
    if (fill[i].beats_accepted == 0) continue;
    fill[i].may_vanish = 1;
    fill[i].forced_cause = CAUSE_POISON;
    stuck += (fill[i].beats_accepted + CELL_BEATS - 1) / CELL_BEATS;
  end
  $display("fence: %0d cells accepted before the stall, packet %0d of the fill heads the VOQ, %0d cells out of use",
           accepted_before, victim_index, stuck);
  check_voq_fenced(FENCE_OUTPUT, FENCE_VC, "fenced VOQ");

  // fenced VC at 50 % to the other outputs
  set_credit_loop(256);
  set_pacing(1);
  begin
    int offered;
    int delivered;
    int peak;
    int pool;
    int shared;
    int kept;
    int loop_cycles;
    int load;
    int targets[$];
    for (int o = 1; o < P; o++) if (o != FENCE_OUTPUT && o != FENCE_SPARE_OUTPUT) targets.push_back(o);

    // Credits the VC keeps: its reserve, and shared grants while its shared use is below 1/8 of the
    // free shared space and 9 or more shared cells are free, in a pool shrunk by the cells out of use
    pool = IBUF_CELLS - VCS * CREDIT_RESERVE - stuck;
    shared = 0;
    while (8 * shared < pool - shared && pool - shared >= 9) shared++;
    kept = CREDIT_RESERVE + shared;

    // Load these credits carry in 64-byte packets with a quarter to spare. The loop adds the credit
    // delay of 2 V + 6 cycles and the 32-cycle idle-switch latency to the link round trip. The 64-cell
    // pool of the LAYOUT build brings the load well below 50 %.
    loop_cycles = partners[0].round_trip + 2 * VCS + 6 + 32;
    load = (75 * kept * SHORT_PACKET_COST) / (model.cells_of(64) * loop_cycles * PACE_CYCLE_GAIN);
    if (load > 50) load = 50;
    $display("fence: vc %0d keeps %0d credits over a %0d-cycle loop, offered at %0d %%", FENCE_VC, kept,
             loop_cycles, load);

    offer_window(FENCE_VC, load, targets, 3000, 20000, offered, delivered, peak);
    $display("fence: vc %0d of input 0 while fenced, %0d offered, %0d delivered, most credits outstanding %0d",
             FENCE_VC, offered, delivered, peak);
    gr_tb_log::check(offered > 0 && delivered * 1000 >= offered * 995,
                     $sformatf("vc %0d of input 0 delivered %0d of %0d offered at %0d %% load beside its fenced VOQ",
                               FENCE_VC, delivered, offered, load));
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

// Two VOQs of input 0 fenced one after the other, each by a lost link word of a largest packet held behind a
// blocked output VC. IRQ_STATUS bit 18 is cleared after the first fence and must be set again by the second.
task automatic ecc_fence_twice();
  localparam int VC = 7;
  int outs[2];
  int address;
  int unsigned count;
  logic [31:0] status;
  gr_tb_packet held[2];
  outs = '{5, 3};

  set_receivers(0, 8, 16, 32, 32);
  foreach (outs[i]) receivers[outs[i]].initial_grant[VC] = 0;
  bring_up(0, 0);
  foreach (receivers[p]) receivers[p].err_allowed = 1;
  axil_write(REG_ECC_CTRL, 32'h0100_0000);
  axil_write(REG_IRQ_STATUS, IRQ_ALL);
  foreach (outs[i]) fill_blocked_vc(outs[i], VC, 1 + 2 * i);
  foreach (outs[i]) begin
    held[i] = make_packet(0, VC, to_port(outs[i], VC, MAX_BYTES), MAX_BYTES);
    held[i].forced_cause = CAUSE_POISON;
    send(held[i]);
  end
  wait_cycles(3000);
  foreach (outs[i]) begin
    find_cell(MEM_IN_CELL, 0, held[i], 8, address);
    flip_bits(MEM_IN_LINK, 0, address, 0, 1);
  end

  foreach (outs[i]) begin
    unblock(outs[i], VC);
    if (i == 0) begin
      // the second output stays blocked, so wait for the error count rather than for a drain
      longint start;
      start = cycle;
      count = 0;
      while (count == 0 && cycle - start < 100000) begin
        wait_cycles(500);
        read_ecc(0, 3, count);
      end
      wait_cycles(100);
    end else begin
      drain(200000);
    end
    read_ecc(0, 3, count);
    gr_tb_log::check(count == i + 1, $sformatf("input pointer errors counted %0d times after fence %0d", count, i));
    axil_read(REG_PORT_STATUS, status);
    gr_tb_log::check(status[3] === 1'b1, $sformatf("PORT_STATUS[0] %h does not show the fenced VOQ", status));
    check_irq_bits(32'h6_0000, $sformatf("fence %0d of input 0", i));
  end

  restart_input_port();
  send(make_packet(0, VC, to_port(outs[1], VC, 700), 700));
  drain(50000);
  check_counters(0);
endtask

// OUTPUT FREE LIST LOST AT FULL RESERVATION
// Every cell of the output buffer is admitted while the egress has no credits, and the last-written free-list
// entry is lost before any cell is returned. The fill uses largest packets only, so the free shared pool steps
// down by whole packets and can reach zero.
localparam int LOST_OUTPUT = 5;
localparam int LOST_PACKETS = 40;

int census_index[logic [127:0]];

task automatic census_map(ref gr_tb_packet fill[$]);
  census_index.delete();
  foreach (fill[i]) begin
    for (int k = 0; k < model.cells_of(fill[i].bytes.size()); k++) begin
      logic [127:0] pattern;
      int base;
      base = k * BEAT_BYTES * CELL_BEATS;
      for (int b = 0; b < 16; b++) pattern[8*b+:8] = fill[i].bytes[base+b];
      census_index[pattern] = i;
    end
  end
endtask

// Cells of each fill packet found in the output cell RAM. With the egress stalled nothing is freed, so every
// match is a stored cell, and a packet with a stored cell was admitted whole.
function automatic void census(ref gr_tb_packet fill[$], output int stored, output int admitted,
                               output int open_packets);
  int found[];
  found = new[fill.size()];
  foreach (found[i]) found[i] = 0;
  for (int a = 0; a < $size(dut.g_out[LOST_OUTPUT].u_out_slice.u_obuf.u_cell_ram.u_mem.mem); a++) begin
    logic [127:0] pattern;
    pattern = 128'(dut.g_out[LOST_OUTPUT].u_out_slice.u_obuf.u_cell_ram.u_mem.mem[a]);
    if (!$isunknown(pattern) && census_index.exists(pattern)) found[census_index[pattern]]++;
  end
  stored = 0;
  admitted = 0;
  open_packets = 0;
  foreach (found[i]) begin
    int cells;
    cells = model.cells_of(fill[i].bytes.size());
    stored += found[i];
    if (found[i] != 0) admitted += cells;
    if (found[i] != 0 && found[i] < cells) open_packets++;
  end
endfunction

// No credits on any VC of the output, then largest packets from every other input on every VC
task automatic lost_fill(ref gr_tb_packet fill[$]);
  int inputs[$];
  for (int p = 0; p < P; p++) if (p != LOST_OUTPUT) inputs.push_back(p);
  link_want[LOST_OUTPUT] = 0;
  wait_cycles(50);
  link_want[LOST_OUTPUT] = 1;
  wait_cycles(200);
  fill.delete();
  for (int i = 0; i < LOST_PACKETS; i++) begin
    gr_tb_packet p;
    p = make_packet(inputs[i % inputs.size()], i % VCS, to_port(LOST_OUTPUT, i % VCS, MAX_BYTES), MAX_BYTES);
    fill.push_back(p);
    send(p);
  end
  census_map(fill);
endtask

task automatic lost_release();
  for (int v = 0; v < VCS; v++) receivers[LOST_OUTPUT].ready_credits[v] += 1000;
endtask

task automatic ecc_free_full();
  int address;
  int stored;
  int admitted;
  int open_packets;
  int undelivered;
  int unsigned count;
  longint start;
  logic [31:0] status;
  gr_tb_packet fill[$];

  ecc_setup(LOST_OUTPUT, -1);
  for (int v = 0; v < VCS; v++) receivers[LOST_OUTPUT].initial_grant[v] = 0;
  for (int c = 0; c < 4; c++) axil_write(REG_THRESHOLD + 4 * c, 32'h0000_0703);

  // returned cells fill the first FIFO words, behind the bump pointer
  for (int i = 0; i < 8; i++) send(make_packet(i % 4, i % VCS, to_port(LOST_OUTPUT, i % VCS, 300), 300));
  for (int v = 0; v < VCS; v++) receivers[LOST_OUTPUT].ready_credits[v] += 16;
  drain(20000);
  find_free(MEM_OUT_FREE, LOST_OUTPUT, OBUF_CELLS, address);

  // full reservation: every cell admitted, some not yet arrived
  lost_fill(fill);
  start = cycle;
  admitted = 0;
  while (admitted < OBUF_CELLS && cycle - start < 20000) begin
    @(posedge clk);
    census(fill, stored, admitted, open_packets);
  end
  $display("[%0d] free list: %0d cells admitted, %0d stored, %0d free, %0d reserved not arrived, %0d packets open",
           cycle, admitted, stored, OBUF_CELLS - stored, admitted - stored, open_packets);
  gr_tb_log::check(admitted == OBUF_CELLS && stored < admitted,
                   $sformatf("full reservation not reached: %0d of %0d cells admitted, %0d stored", admitted,
                             OBUF_CELLS, stored));
  flip_bits(MEM_OUT_FREE, LOST_OUTPUT, address, 0, 1);
  foreach (fill[i]) fill[i].may_poison = 1;

  // settled with the egress still stalled
  wait_cycles(3000);
  census(fill, stored, admitted, open_packets);
  $display("[%0d] free list: settled at %0d cells admitted, %0d stored, %0d packets open", cycle, admitted, stored,
           open_packets);
  gr_tb_log::check(stored < OBUF_CELLS, $sformatf("%0d fill cells stored, so the lost free cell was written", stored));
  read_ecc(LOST_OUTPUT, 7, count);
  gr_tb_log::check(count == 1, $sformatf("output free-list error counted %0d times before any return", count));

  // release, then at most the packet that met the lost cell may be dropped, as POISON
  // The drain does not wait for packets that may be dropped, so wait until each fill packet is delivered or
  // counted.
  lost_release();
  drain(200000);
  start = cycle;
  forever begin
    int unsigned counts[CAUSES];
    undelivered = 0;
    foreach (fill[i]) undelivered += !fill[i].delivered;
    read_drop_counts(counts);
    if (undelivered <= counts[CAUSE_POISON] - drop_base[CAUSE_POISON] || cycle - start > 100000) break;
    wait_cycles(500);
    gr_tb_log::progress();
  end
  foreach (fill[i]) if (!fill[i].delivered) $display("free list: %s not delivered", fill[i].describe());
  gr_tb_log::check(undelivered <= 1, $sformatf("%0d packets of the full output not delivered", undelivered));
  read_ecc(LOST_OUTPUT, 7, count);
  gr_tb_log::check(count == 1, $sformatf("output free-list error counted %0d times", count));
  read_ecc(LOST_OUTPUT, 6, count);
  gr_tb_log::check(count == 0, $sformatf("output pointer corrected errors counted %0d times", count));
  check_irq_bits(32'h2_0000, "output free-list error");
  axil_read(REG_IRQ_STATUS, status);
  gr_tb_log::check(status[18] === 1'b0, "a free-list error fenced a queue");
  axil_read(REG_PORT_STATUS + 4 * LOST_OUTPUT, status);
  gr_tb_log::check(status[16+:VCS] == '0, $sformatf("PORT_STATUS[%0d] %h shows a fenced VC", LOST_OUTPUT, status));
  check_counters(0);

  // the same fill without an error must fit the cells left in use
  lost_fill(fill);
  wait_cycles(4000);
  census(fill, stored, admitted, open_packets);
  $display("[%0d] free list: second fill, %0d cells admitted, %0d stored, %0d packets open", cycle, admitted, stored,
           open_packets);
  gr_tb_log::check(admitted == stored, $sformatf("second fill: %0d cells admitted but %0d stored", admitted, stored));
  lost_release();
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
  else if (part == "fence_twice") ecc_fence_twice();
  else if (part == "free_full") ecc_free_full();
  else gr_tb_log::fail($sformatf("unknown part %s", part));
endtask
`else
task automatic test_ecc();
  gr_tb_log::fail("memory error injection needs the GR_TB_INJECT define");
endtask
`endif
