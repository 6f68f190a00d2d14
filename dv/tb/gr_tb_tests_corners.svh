// ROUTE MODES PER CLASS
localparam int CORNER_DEST = 8'h40;
localparam int CORNER_VIA = 8'h50;

// Endpoint ports 0 to 3 and global ports 4 to 7. The destination group leaves by port 4 or 5, and the
// listed groups by ports 6 and 7.
task automatic corner_groups();
  for (int p = 0; p < P; p++) write_port(p, 1'b1, (p < 4) ? PORT_ENDPOINT : PORT_GLOBAL);
  axil_write(REG_GROUP_TABLE + 4 * CORNER_DEST, {1'b1, 15'd0, 8'd5, 8'd4});
  axil_write(REG_GROUP_TABLE + 4 * CORNER_VIA, {1'b1, 15'd0, 8'd6, 8'd6});
  axil_write(REG_GROUP_TABLE + 4 * (CORNER_VIA + 1), {1'b1, 15'd0, 8'd7, 8'd7});
  axil_write(REG_UGAL_LIST + 0, 32'(CORNER_VIA));
  axil_write(REG_UGAL_LIST + 4, 32'(CORNER_VIA + 1));
  axil_write(REG_UGAL_COUNT, 32'd2);
endtask

function automatic gr_tb_packet corner_group_packet(input int source, input int vc, input int length);
  fields_t f;
  f = group_fields(CORNER_DEST, vc, length);
  f.phase = 2'(vc % VCS_PER_CLASS);
  return make_packet(source, vc, f, length);
endfunction

// Each class runs deterministic, adaptive and UGAL in turn, then every class is ordered. The iteration count
// steps through 1, 2 and 3 with the rounds, and class 0 stays strict while the others share by DRR.
task automatic test_corner_modes();
  gr_tb_packet sent[$];
  int on_alternate[4][3];
  for (int c = 0; c < 4; c++) for (int m = 0; m < 3; m++) on_alternate[c][m] = 0;
  bring_up(0, 0);
  corner_groups();
  set_receivers(0, 8, 16, 16, 32);
  receivers[4].round_trip_min = 100;
  receivers[4].round_trip_max = 150;

  for (int round = 0; round < 4; round++) begin
    int first_sent;
    for (int c = 0; c < 4; c++)
      axil_write(REG_CLASS_PROFILE + 4 * c, {29'd0, round == 3, 2'((c + round) % 3)});
    swap_tables();
    axil_write(REG_CTRL, 32'(round % 3 + 1));
    first_sent = sent.size();

    // hop phases 0 and 1 only, so no global hop falls at phase 2
    for (int i = 0; i < 4; i++) begin
      for (int s = 0; s < 5; s++) begin
        for (int c = 0; c < 4; c++) begin
          int vc;
          int length;
          vc = c * VCS_PER_CLASS + (s + i) % 2;
          length = rng.range(16, 256);
          send_kept(corner_group_packet(s, vc, mixed_length()), sent);
          send_kept(make_packet(s, vc, to_port((s + c + i) % 4, vc, length), length), sent);
        end
      end
    end
    drain(100000);

    for (int i = first_sent; i < sent.size(); i++) begin
      int cls;
      cls = sent[i].wire_vc / VCS_PER_CLASS;
      if (round < 3 && sent[i].delivered && sent[i].out_port == 5) on_alternate[cls][(cls + round) % 3]++;
    end
  end

  for (int c = 0; c < 4; c++)
    $display("modes: class %0d on the alternate port: %0d deterministic, %0d adaptive, %0d UGAL", c,
             on_alternate[c][0], on_alternate[c][1], on_alternate[c][2]);
  $display("modes: %0d packets, %0d delivered on a non-minimal path", sent.size(), sb.cover_nonminimal);
  foreach (sent[i])
    gr_tb_log::check(sent[i].delivered, $sformatf("modes: %s not delivered", sent[i].describe()));
  check_counters(1);
endtask

// QUEUE EMPTIED UNDER A LATER ITERATION
// One-cell packets from every input to every output at 3 iterations, so most VOQs hold a single cell and a
// first-iteration accept empties a queue whose request the second and third iterations still carry.
task automatic test_corner_spent();
  gr_tb_packet sent[$];
  int cell_bytes;
  iterations = 3;
  cell_bytes = BEAT_BYTES * CELL_BEATS;
  bring_up(0, 0);
  set_receivers(0, 4, 8, 16, 32);
  for (int wave = 0; wave < 12; wave++) begin
    for (int s = 0; s < P; s++) begin
      for (int o = 0; o < P; o++) begin
        int vc;
        int length;
        gr_tb_packet p;
        vc = rng.below(VCS);
        length = rng.range(16, cell_bytes);
        p = make_packet(s, vc, to_port((s + o + wave) % P, vc, length), length);
        p.target = (s + o + wave) % P;
        send_kept(p, sent);
      end
    end
    wait_cycles(rng.range(20, 120));
  end
  drain(100000);
  foreach (sent[i])
    gr_tb_log::check(sent[i].delivered && sent[i].out_port == sent[i].target,
                     $sformatf("spent: %s not delivered to port %0d", sent[i].describe(), sent[i].target));
  check_counters(1);
endtask

// OUTPUT VC FILLED IN ITS GRANT SLOT
// Output 6 VC 0 has no downstream credits. Two inputs race largest packets into it behind a filler of a few
// cells, so the admission limit is met in the slot that grants a competing first cell. The class runs with an
// ECN threshold of 0, so every ECT packet on the VC must be marked.
task automatic test_corner_fill();
  int out_port;
  int vc;
  int offsets[3];
  out_port = 6;
  vc = 0;
  offsets = '{0, 3, 9};
  set_receivers(0, 8, 16, 32, 32);
  receivers[out_port].initial_grant[vc] = 0;
  bring_up(0, 0);
  axil_write(REG_ECN_THRESHOLD + 4 * (vc / VCS_PER_CLASS), 32'h0);

  foreach (offsets[k]) begin
    gr_tb_packet sent[$];
    int cells;
    cells = 0;
    if (offsets[k] != 0) begin
      sent.push_back(make_packet(0, vc, to_port(out_port, vc, offsets[k] * BEAT_BYTES * CELL_BEATS),
                                 offsets[k] * BEAT_BYTES * CELL_BEATS));
    end
    for (int i = 0; i < 8; i++) begin
      sent.push_back(make_packet(1, vc, to_port(out_port, vc, MAX_BYTES), MAX_BYTES));
      sent.push_back(make_packet(2, vc, to_port(out_port, vc, MAX_BYTES - BEAT_BYTES), MAX_BYTES - BEAT_BYTES));
    end
    foreach (sent[i]) begin
      sent[i].mark = sent[i].header()[8*3+5] ? 1 : 0;
      cells += model.cells_of(sent[i].bytes.size());
      send(sent[i]);
    end

    wait_cycles(1200);
    gr_tb_log::check(receivers[out_port].received == 0,
                     $sformatf("fill: offset %0d, %0d packets sent on a VC without credits", offsets[k],
                               receivers[out_port].received));
    receivers[out_port].ready_credits[vc] += cells;
    drain(100000);
    foreach (sent[i])
      gr_tb_log::check(sent[i].delivered, $sformatf("fill: offset %0d, %s not delivered", offsets[k],
                                                    sent[i].describe()));
    receivers[out_port].received = 0;

    // the core keeps the credits the packets left unused, so take the link down to clear them
    link_want[out_port] = 0;
    wait_cycles(50);
    link_want[out_port] = 1;
    wait_cycles(200);
  end
  $display("fill: %0d deliveries marked", sb.cover_marked);
  check_counters(1);
endtask

// SWAP DURING UGAL DECISIONS
// Every class is UGAL and the four endpoint inputs keep every class busy towards the destination group while
// the list, its length and the listed groups' ports change by swaps, some of them doubled.
task automatic test_corner_swap_ugal();
  gr_tb_packet sent[$];
  bring_up(0, 0);
  corner_groups();
  for (int c = 0; c < 4; c++) axil_write(REG_CLASS_PROFILE + 4 * c, 32'h2);
  swap_tables();
  set_receivers(0, 8, 16, 16, 16);
  for (int p = 4; p < 6; p++) begin
    receivers[p].round_trip_min = 60;
    receivers[p].round_trip_max = 100;
  end

  for (int s = 0; s < 14; s++) begin
    repeat (rng.range(60, 200)) begin
      @(posedge clk);
      for (int source = 0; source < 4; source++) begin
        for (int c = 0; c < 4; c++) begin
          int vc;
          vc = c * VCS_PER_CLASS;
          if (partners[source].queue[vc].size() < 2)
            send_kept(corner_group_packet(source, vc, rng.range(16, 64)), sent);
        end
      end
    end
    axil_write(REG_UGAL_LIST + 4 * rng.below(3), 32'(CORNER_VIA + rng.below(3)));
    axil_write(REG_UGAL_COUNT, 32'(rng.range(1, 3)));
    axil_write(REG_GROUP_TABLE + 4 * (CORNER_VIA + rng.below(3)), {1'b1, 15'd0, 8'(5 + rng.below(3)),
                                                                   8'(5 + rng.below(3))});
    axil_write(REG_SWAP, 32'h1);
    if (s % 3 == 2) axil_write(REG_SWAP, 32'h1);
  end
  wait_swap_idle();
  drain(100000);
  $display("swap during UGAL: %0d packets, %0d table versions, %0d deliveries inside a swap window, %0d non-minimal",
           sent.size(), model.versions.size(), sb.cover_swap_window, sb.cover_nonminimal);
  foreach (sent[i])
    gr_tb_log::check(sent[i].delivered, $sformatf("swap during UGAL: %s not delivered", sent[i].describe()));
  check_counters(1);
endtask

// PORT DISABLED MID-REASSEMBLY
// Inputs 0 to 4 keep outputs 5 and 6 busy with largest packets, so the packets of input 3 are open in both
// reassembly buffers when port 3 is disabled. Output 3 VC 2 has no downstream credits, so packets for it also
// wait in the VOQs of the other inputs. Port 3 is then enabled again and carries traffic both ways.
task automatic test_corner_disable();
  int port;
  int blocked_vc;
  logic [31:0] status;
  gr_tb_packet sent[$];
  port = 3;
  blocked_vc = 2;
  set_receivers(0, 8, 16, 16, 32);
  receivers[port].initial_grant[blocked_vc] = 0;
  foreach (receivers[p]) receivers[p].err_allowed = 1;
  bring_up(0, 0);

  for (int s = 0; s < 5; s++) begin
    if (s == port) continue;
    for (int i = 0; i < 6; i++) begin
      gr_tb_packet p;
      p = make_packet(s, blocked_vc, to_port(port, blocked_vc, MAX_BYTES), MAX_BYTES);
      p.target = port;
      send(p);
    end
  end
  repeat (600) begin
    @(posedge clk);
    for (int s = 0; s < 5; s++) begin
      for (int k = 0; k < 2; k++) begin
        int vc;
        vc = 3 * k + s % 2;
        if (partners[s].queue[vc].size() < 2) begin
          gr_tb_packet p;
          p = make_packet(s, vc, to_port(5 + k, vc, MAX_BYTES), MAX_BYTES);
          p.target = 5 + k;
          send_kept(p, sent);
        end
      end
    end
  end

  mark_vanishing(port);
  write_port(port, 1'b0, PORT_ENDPOINT);
  wait_port_status(port, 32'h4, 32'h7, "after the disable");
  axil_read(REG_IRQ_STATUS, status);
  gr_tb_log::check(status[19] === 1'b1, $sformatf("IRQ_STATUS %h without bit 19 after a disable", status));
  foreach (partners[s]) begin
    foreach (partners[s].queue[v]) begin
      for (int i = partners[s].queue[v].size() - 1; i >= 0; i--)
        if (partners[s].queue[v][i].target == port) partners[s].queue[v].delete(i);
    end
  end
  mark_vanishing(port);
  write_port(port, 1'b1, PORT_ENDPOINT);
  wait_port_status(port, 32'h1, 32'h0FFF_000F, "after the enable");
  drain(100000);

  // a clean port: status, reserves and traffic through it both ways on the VCs that have credits
  for (int p = 0; p < P; p++) read_expect(REG_PORT_STATUS + 4 * p, 32'h1, 32'h0FFF_000F);
  for (int i = 0; i < 6; i++) begin
    for (int s = 0; s < P; s++) begin
      int vc;
      gr_tb_packet p;
      vc = 3 * rng.below(4) + 1;
      if (s == port) continue;
      p = make_packet(s, vc, to_port(port, vc, MAX_BYTES), MAX_BYTES);
      p.target = port;
      send_kept(p, sent);
      p = make_packet(port, vc, to_port(s, vc, MAX_BYTES), MAX_BYTES);
      p.target = s;
      send_kept(p, sent);
    end
  end
  drain(100000);
  foreach (sent[i]) begin
    if (sent[i].may_vanish) continue;
    gr_tb_log::check(sent[i].delivered && sent[i].out_port == sent[i].target,
                     $sformatf("disable: %s not delivered to port %0d", sent[i].describe(), sent[i].target));
  end
  check_counters(1);
endtask

// ALL INPUTS ON ONE OUTPUT IN EVERY CLASS
// Every input, the output's own included, keeps all four classes backlogged to the last port at 3 iterations,
// with no strict class and every quantum 1.
task automatic test_corner_converge();
  int window;
  int hot;
  longint first;
  longint last;
  int served[][];
  gr_tb_packet sent[$];
  if (!$value$plusargs("window=%d", window)) window = 4000;
  iterations = 3;
  hot = P - 1;
  bring_up(0, 0);
  set_receivers(0, 8, 16, 32, 32);
  set_pacing(1);
  axil_write(REG_CLASS_STRICT, 32'h0);
  foreach (partners[p]) partners[p].strict_classes = 4'h0;
  write_quanta(1, 2048, 1, 2048, 1, 2048, 1, 2048);
  first = cycle + 500;
  last = first + window;
  while (cycle < last) begin
    @(posedge clk);
    for (int s = 0; s < P; s++) begin
      for (int c = 0; c < 4; c++) keep_backlog(s, c * VCS_PER_CLASS, hot, 64 + 64 * rng.below(3), sent);
    end
  end
  withdraw_offers();
  drain(100000);

  served = new[P];
  foreach (served[s]) begin
    served[s] = new[4];
    for (int c = 0; c < 4; c++) served[s][c] = 0;
  end
  foreach (sent[i]) if (delivered_in(sent[i], first, last)) served[sent[i].source][sent[i].wire_vc / VCS_PER_CLASS]++;
  for (int s = 0; s < P; s++) begin
    $display("converge: input %0d served %0d, %0d, %0d and %0d packets in classes 0 to 3", s, served[s][0],
             served[s][1], served[s][2], served[s][3]);
    for (int c = 0; c < 4; c++)
      gr_tb_log::check(served[s][c] > 0, $sformatf("converge: input %0d class %0d delivered nothing in the window",
                                                   s, c));
  end
  check_counters(1);
endtask

// PACING RATES
// Outputs 6 and 7 paced at 50 and 25 Gb/s take 64-byte packets from four inputs. A packet starts only while
// the bucket is not negative and the bucket holds at most 4,096 bytes, so the packets started from any start to
// before a later one carry at most 4,096 bytes plus what the rate gives between the two starts. The start is
// seen at the first tx_tvalid, which may trail it by a varying delay, so the bound allows 64 cycles more.
localparam int PACE_BUCKET_BYTES = 4096;
localparam int PACE_SLACK_CYCLES = 64;

task automatic test_corner_pace();
  int window;
  int outputs[2];
  int units[2];
  gr_tb_packet sent[$];
  longint last;
  if (!$value$plusargs("window=%d", window)) window = 4000;
  outputs = '{6, 7};
  units = '{3333, 1667};
  bring_up(0, 0);
  set_receivers(0, 8, 16, 32, 32);
  write_pace(outputs[0], 1);
  write_pace(outputs[1], 2);
  last = cycle + window;
  while (cycle < last) begin
    @(posedge clk);
    for (int s = 0; s < 4; s++) begin
      for (int k = 0; k < 2; k++) begin
        int vc;
        vc = (3 * s + k) % VCS;
        while (partners[s].queue[vc].size() < 2) sent.push_back(offer(s, vc, outputs[k], 64));
      end
    end
  end
  withdraw_offers();
  drain(100000);

  foreach (outputs[k]) begin
    gr_tb_packet starts[$];
    longint line_bytes;
    foreach (sent[i]) if (sent[i].delivered && sent[i].out_port == outputs[k]) starts.push_back(sent[i]);
    starts.sort() with (item.t_first_valid);
    gr_tb_log::check(starts.size() > 1, $sformatf("pace: output %0d delivered %0d packets", outputs[k],
                                                  starts.size()));
    if (starts.size() < 2) continue;

    // bytes from each start to before the last one, and from the first start to before each later one
    for (int pass = 0; pass < 2; pass++) begin
      for (int i = 0; i < starts.size() - 1; i++) begin
        longint allowed;
        int from;
        int to;
        from = (pass == 0) ? i : 0;
        to = (pass == 0) ? starts.size() - 1 : i + 1;
        line_bytes = 0;
        for (int j = from; j < to; j++) line_bytes += starts[j].bytes.size() + LINE_OVERHEAD_BYTES;
        allowed = PACE_BUCKET_BYTES * 256 +
            longint'(units[k]) * (starts[to].t_first_valid - starts[from].t_first_valid + PACE_SLACK_CYCLES);
        gr_tb_log::check(line_bytes * 256 <= allowed,
                         $sformatf("pace: output %0d sent %0d bytes between cycles %0d and %0d, bucket allows %0d",
                                   outputs[k], line_bytes, starts[from].t_first_valid, starts[to].t_first_valid,
                                   allowed / 256));
      end
    end
    line_bytes = 0;
    foreach (starts[i]) line_bytes += starts[i].bytes.size() + LINE_OVERHEAD_BYTES;
    $display("pace: output %0d, %0d packets, %s bytes per cycle from first to last start, rate %s", outputs[k],
             starts.size(), fixed3(real'(line_bytes) / real'(starts[starts.size() - 1].t_first_valid -
                                                              starts[0].t_first_valid + 1)),
             fixed3(real'(units[k]) / 256.0));
  end
  check_counters(1);
endtask

// Largest packets one output VC admits while the other VCs are empty, at an output alpha of 1
function automatic int vc_fill_packets();
  int largest;
  int pool;
  int count;
  largest = CFG.max_pkt_cells;
  pool = OBUF_CELLS - VCS * CREDIT_RESERVE;
  count = 0;
  forever begin
    int need;
    int shared;
    need = largest - (CREDIT_RESERVE - ((count * largest < CREDIT_RESERVE) ? count * largest : CREDIT_RESERVE));
    if (need < 0) need = 0;
    shared = (count * largest > CREDIT_RESERVE) ? count * largest - CREDIT_RESERVE : 0;
    if (need != 0 && (need > pool - shared || shared + need > pool - shared)) break;
    count++;
  end
  return count;
endfunction

// CELL ERRORS AT EITHER BUFFER
// Output 5 has no downstream credits on VCs 7 to 10. A three-cell packet of input 0 waits in its input buffer
// behind VC 7 (then VC 8) filled past its limit with largest packets of input 1, and a ten-cell packet waits in
// the output buffer on VC 9 (then VC 10). One bit and then two bits flip in the first beat of a stored cell, so
// the same positions lie within the cell at every build.
task automatic test_corner_ecc();
`ifdef GR_TB_INJECT
  int out_port;
  int cell_bytes;
  gr_tb_packet sent[$];
  out_port = 5;
  cell_bytes = BEAT_BYTES * CELL_BEATS;
  set_receivers(0, 8, 16, 32, 32);
  for (int vc = 7; vc <= 10; vc++) receivers[out_port].initial_grant[vc] = 0;
  bring_up(0, 0);
  foreach (receivers[p]) receivers[p].err_allowed = 1;
  // Scrubbing is off so that the traffic read, whose queue is known, finds each error.
  axil_write(REG_ECC_CTRL, 32'h0100_0000);
  axil_write(REG_IRQ_STATUS, IRQ_ALL);

  for (int round = 0; round < 4; round++) begin
    gr_tb_packet held;
    int vc;
    int address;
    int port;
    int kind;
    int counter;
    int unsigned count;
    bit at_output;
    bit double_bit;
    vc = 7 + round;
    at_output = (round >= 2);
    double_bit = (round % 2 == 1);
    port = at_output ? out_port : 0;
    kind = at_output ? MEM_OUT_CELL : MEM_IN_CELL;
    counter = (at_output ? 4 : 0) + (double_bit ? 1 : 0);

    if (!at_output) begin
      int fillers;
      fillers = vc_fill_packets() + 1;
      for (int i = 0; i < fillers; i++)
        send_kept(make_packet(1, vc, to_port(out_port, vc, MAX_BYTES), MAX_BYTES), sent);
      wait_cycles(fillers * CFG.max_pkt_cells * CELL_BEATS + 400);
    end
    held = make_packet(0, vc, to_port(out_port, vc, (at_output ? 10 : 3) * cell_bytes),
                       (at_output ? 10 : 3) * cell_bytes);
    if (double_bit) held.forced_cause = CAUSE_POISON;
    send(held);
    wait_cycles(400);
    gr_tb_log::check(receivers[out_port].received == 0,
                     $sformatf("ecc: %0d packets left output %0d on a VC without credits", receivers[out_port].received,
                               out_port));

    find_cell(kind, port, held, at_output ? 1 : 2, address);
    flip_bits(kind, port, address, 8 * 5 + 3, double_bit ? 8 * 9 + 6 : -1);
    unblock(out_port, vc);
    drain(50000);
    gr_tb_log::check(double_bit ? !held.delivered : held.delivered,
                     $sformatf("ecc: %s %s after a %s error", held.describe(),
                               held.delivered ? "delivered" : "not delivered", double_bit ? "double" : "single"));
    for (int index = 0; index < 8; index++) begin
      read_ecc(port, index, count);
      gr_tb_log::check(count == (index == counter),
                       $sformatf("ecc: round %0d, ECC_COUNT[%0d][%0d] is %0d", round, port, index, count));
    end
    check_irq_bits(double_bit ? 32'h2_0000 : 32'h1_0000, at_output ? "output cell error" : "input cell error");
    axil_write(REG_ECC_COUNT + 32 * port + 4 * counter, 32'h0);
    receivers[out_port].received = 0;
  end
  foreach (sent[i]) gr_tb_log::check(sent[i].delivered, $sformatf("ecc: %s not delivered", sent[i].describe()));
  check_counters(0);
`else
  gr_tb_log::fail("memory error injection needs the GR_TB_INJECT define");
`endif
endtask
