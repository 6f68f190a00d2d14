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
    if (round == 0) begin
      // A read of PORT_STATUS that meets the disable write sees the write performed first.
      fork
        write_port(port, 1'b0, PORT_ENDPOINT);
        axil_read(REG_PORT_STATUS + 4 * port, status);
      join
      gr_tb_log::check(status[1] === 1'b1,
                       $sformatf("PORT_STATUS %h read with the disable write, busy clear", status));
      wait_port_status(port, 32'h4, 32'h7, "after the disable");
      axil_read(REG_IRQ_STATUS, status);
      gr_tb_log::check(status[19] === 1'b1, $sformatf("IRQ_STATUS %h without bit 19 after a disable", status));
      wait_cycles(500);
      mark_vanishing(port);
      write_port(port, 1'b1, PORT_ENDPOINT);
    end else begin
      // enabled again while the sequence runs
      write_port(port, 1'b0, PORT_ENDPOINT);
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
