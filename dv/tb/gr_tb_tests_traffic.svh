task automatic test_smoke();
  bring_up(0, 0);
  send(make_packet(0, 0, to_port(1, 0, 64), 64));
  drain(5000);
  check_counters(1);
  gr_tb_log::check(sb.delivered == 1, $sformatf("smoke delivered %0d packets", sb.delivered));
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
  longint hot_cells;
  int served[][];
  gr_tb_packet sent[$];
  real line_rate;
  real cell_rate;
  real target;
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
  hot_cells = 0;
  foreach (sent[i]) begin
    if (delivered_in(sent[i], first, last)) begin
      served[sent[i].source][sent[i].wire_vc / VCS_PER_CLASS]++;
      hot_bytes += sent[i].bytes.size() + LINE_OVERHEAD_BYTES;
      hot_cells += model.cells_of(sent[i].bytes.size());
    end
  end

  // The port's rate is the lower of 100 Gb/s and one cell per slot (240 M cells per second), in line
  // bytes per cycle. The cell rate is taken over the delivered length mix, and with the 32-byte cells
  // of the LAYOUT build it is the lower one.
  line_rate = 100.0e9 / 8.0 / 480.0e6;
  cell_rate = (hot_cells == 0) ? line_rate : real'(hot_bytes) / real'(hot_cells) * (240.0e6 / 480.0e6);
  target = (cell_rate < line_rate) ? cell_rate : line_rate;
  rate = real'(hot_bytes) / real'(window) / target;
  $display("converge: %0d inputs in 4 classes on output %0d, %0d cycles, %s bytes per cycle, %s of the port's rate",
           P, hot, window, fixed3(real'(hot_bytes) / real'(window)), fixed3(rate));
  $display("converge: port's rate %s bytes per cycle, the lower of 100 Gb/s (%s) and one %0d-byte cell per slot (%s)",
           fixed3(target), fixed3(line_rate), BEAT_BYTES * CELL_BEATS, fixed3(cell_rate));
  for (int s = 0; s < P; s++) begin
    for (int c = 0; c < 4; c++) begin
      gr_tb_log::check(served[s][c] > 0, $sformatf("input %0d class %0d delivered nothing in the window", s, c));
    end
  end
  gr_tb_log::check(rate >= 0.95, $sformatf("output ran at %s of the port's rate under convergence", fixed3(rate)));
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

// An output VC without downstream credits fills to its admission limit while the same inputs queue behind it
// for that output in another class. The scheduling bound holds for the other class, so its packets must leave
// within it. A VC of the full VC's own class is outside the bound's conditions and is only checked to arrive.
task automatic test_full_vc();
  localparam int TRIALS = 12;
  localparam int SPACING = 1500;
  int out_port;
  int full_vc;
  int other_vc;
  int class_vc;
  int accepts;
  int bound_slots;
  int limit;
  int egress_cost;
  int worst;
  gr_tb_packet probes[$];
  gr_tb_packet same_class[$];

  out_port = 5;
  full_vc = 3;
  class_vc = 4;
  other_vc = 6;
  set_receivers(0, 8, 16, 32, 32);
  receivers[out_port].initial_grant[full_vc] = 0;
  bring_up(0, 0);
  write_quanta(1, 2048, 1, 2048, 1, 2048, 1, 2048);

  // Class 0 is strict and carries nothing here, so S_c is the quanta of classes 1 and 3. Past the dequeue the
  // packet needs the idle-switch path and, at the egress, a packet of each VC of the other class.
  egress_cost = ((64 + LINE_OVERHEAD_BYTES) * PACE_BYTE_COST + PACE_CYCLE_GAIN - 1) / PACE_CYCLE_GAIN;
  accepts = VCS_PER_CLASS * P * (1 + 2);
  bound_slots = 2 * P * accepts + iterations + 2;
  limit = 2 * bound_slots + 32 + 2 * VCS_PER_CLASS * egress_cost;

  // Sixteen largest packets overfill the output VC, and the rest wait in the input buffers. The inputs keep
  // enough credits for them, so no partner stops inside a packet and blocks its link.
  for (int i = 0; i < 8; i++) begin
    send(make_packet(0, full_vc, to_port(out_port, full_vc, MAX_BYTES), MAX_BYTES));
    send(make_packet(1, full_vc, to_port(out_port, full_vc, MAX_BYTES), MAX_BYTES));
  end
  wait_cycles(6000);
  gr_tb_log::check(partners[0].idle() && partners[1].idle() && sb.pending() == 16,
                   $sformatf("packets for output %0d vc %0d: inputs idle %b %b, %0d in the core, 16 expected",
                             out_port, full_vc, partners[0].idle(), partners[1].idle(), sb.pending()));
  for (int t = 0; t < TRIALS; t++) begin
    int source;
    source = t % 2;
    probes.push_back(offer(source, other_vc, out_port, 64));
    same_class.push_back(offer(source, class_vc, out_port, 64));
    wait_cycles(SPACING);
  end
  worst = 0;
  foreach (probes[i]) begin
    int latency;
    gr_tb_log::check(probes[i].delivered, $sformatf("packet %s behind a full VC not delivered", probes[i].describe()));
    if (!probes[i].delivered) continue;
    latency = int'(probes[i].t_first_valid - probes[i].t_head);
    if (latency > worst) worst = latency;
    gr_tb_log::check(latency <= limit, $sformatf("packet %s behind a full VC took %0d cycles, limit %0d",
                                                 probes[i].describe(), latency, limit));
  end
  $display("full_vc: worst %0d cycles from beat 0 to the output in class %0d, limit %0d", worst,
           other_vc / VCS_PER_CLASS, limit);

  receivers[out_port].ready_credits[full_vc] += 1000;
  drain(400000);
  foreach (same_class[i])
    gr_tb_log::check(same_class[i].delivered, $sformatf("packet %s of the full VC's class not delivered",
                                                        same_class[i].describe()));
  check_counters(1);
endtask
