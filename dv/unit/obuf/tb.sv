// Output buffer unit testbench with its own reassembly and queue model.
`include "gr_typedef.svh"

`ifndef TB_CFG
`define TB_CFG gr_pkg::GR_CFG_R8
`endif

module tb;

  localparam gr_pkg::gr_cfg_t CFG = `TB_CFG;

  `GR_TYPEDEF_ALL(CFG)

  localparam int unsigned P = CFG.ports;
  localparam int unsigned VCS = gr_pkg::gr_vcs(CFG);
  localparam int unsigned CELLS = CFG.obuf_cells;
  localparam int unsigned BEAT_W = CFG.beat_bits;
  localparam int unsigned MAX_CELLS = CFG.max_pkt_cells;
  localparam int unsigned CELL_BYTES = gr_pkg::gr_cell_bytes(CFG);
  localparam int unsigned FLOWS = P * VCS;
  localparam int unsigned HEAD_LIMIT = 8;  // cycles a complete packet may wait to show on head
  localparam int unsigned DRAIN_LIMIT = 20000;
  localparam int unsigned WATCHDOG = 20000;  // cycles with pending work and no cell moving

  // DUT
  logic                                clk;
  logic                                rst_n;
  cell_beat_t                          xb_in;
  ob_free_t                            ob_free;
  logic       [gr_pkg::GR_DEPTH_W-1:0] depth;
  ob_head_t   [               VCS-1:0] head;
  ob_rd_t                              rd;
  cell_beat_t                          rd_beat;
  logic                                init_done;

  gr_obuf #(
      .CFG        (CFG),
      .cell_beat_t(cell_beat_t),
      .ob_free_t  (ob_free_t),
      .ob_head_t  (ob_head_t),
      .ob_rd_t    (ob_rd_t)
  ) dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .port_index(port_t'(1)),
      .xb_in     (xb_in),
      .ob_free   (ob_free),
      .depth     (depth),
      .head      (head),
      .rd        (rd),
      .rd_beat   (rd_beat),
      .init_done (init_done)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // MODEL TYPES
  typedef struct {
    int uid;
    int src;
    int vc;
    int cells;
    int bytes;
    int poison_cell;  // -1 when clean
    bit poison_beat;
    bit nonmin;
    int inter_group;
  } packet_t;

  typedef struct {
    int                due;
    bit                beat;
    logic [BEAT_W-1:0] data;
    packet_t           pkt;
    int                cell_index;
  } expect_t;

  // TEST KNOBS
  int unsigned poison_percent;
  int unsigned single_percent;
  int unsigned largest_percent;
  int unsigned send_gap_max;
  int unsigned read_percent;
  int unsigned open_limit;
  bit sending;

  // MODEL STATE
  packet_t pending[FLOWS][$];  // not yet started, per (input, VC)
  bit open[FLOWS];
  packet_t open_pkt[FLOWS];
  int open_next[FLOWS];
  int open_count;
  packet_t complete[VCS][$];  // whole clean packets not yet started, per VC
  int complete_since[VCS];
  packet_t reading[VCS];
  int read_next[VCS];
  int read_left[VCS];
  expect_t expected[$];

  int cycle;
  int uid_next;
  int admitted;  // cells reserved for packets started, less cells returned
  longint arrived_cells;
  longint freed_cells;
  longint arrived_vc[VCS];
  longint freed_vc[VCS];
  int drops_expected;
  int drops_seen;
  int landing_starts;  // rd that starts a packet in the cycle it is spliced
  int occupancy;
  int peak_occupancy;
  int occupancy_hist[$];
  int last_rd;
  int last_progress;
  int gap;
  bit beat1_due;
  int beat1_flow;

  int passed;
  int failed;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed < 20) begin
        $display("FAIL cycle %0d: %s", cycle, what);
      end
    end
  endfunction

  function automatic logic [BEAT_W-1:0] payload(int uid, int cell_index, bit beat);
    logic [BEAT_W-1:0] data;
    for (int word = 0; word < BEAT_W / 32; word++) begin
      data[word*32+:32] = (uid * 32'h9E3779B1) ^ (cell_index << 20) ^ (beat << 19) ^ (word * 32'h01000193);
    end
    return data;
  endfunction

  function automatic int quantize(int cells);
    int scaled;
    scaled = (cells * 16) / CELLS;
    return (scaled > 15) ? 15 : scaled;
  endfunction

  // PACKET GENERATION
  function automatic packet_t new_packet(int src, int vc);
    packet_t pkt;
    int roll;
    pkt.uid = uid_next++;
    pkt.src = src;
    pkt.vc = vc;
    roll = $urandom_range(99);
    if (roll < single_percent) begin
      pkt.cells = 1;
    end else if (roll < single_percent + largest_percent) begin
      pkt.cells = MAX_CELLS;
    end else begin
      pkt.cells = $urandom_range(MAX_CELLS, 1);
    end
    pkt.bytes = $urandom_range(pkt.cells * CELL_BYTES, (pkt.cells - 1) * CELL_BYTES + 1);
    if (pkt.bytes < gr_pkg::GR_HDR_BYTES) begin
      pkt.bytes = gr_pkg::GR_HDR_BYTES;
    end
    pkt.poison_cell = ($urandom_range(99) < poison_percent) ? $urandom_range(pkt.cells - 1) : -1;
    pkt.poison_beat = $urandom_range(1);
    pkt.nonmin = $urandom_range(1);
    pkt.inter_group = $urandom_range(255);
    return pkt;
  endfunction

  task automatic fill_flows(int packets);
    for (int n = 0; n < packets; n++) begin
      int src;
      int vc;
      src = $urandom_range(P - 1);
      vc  = $urandom_range(VCS - 1);
      pending[src*VCS+vc].push_back(new_packet(src, vc));
    end
  endtask

  function automatic cell_sb_t sideband(packet_t pkt, int cell_index, bit beat);
    cell_sb_t sb;
    sb.first = (cell_index == 0);
    sb.last = (cell_index == pkt.cells - 1);
    sb.pkt_cells = cells_t'(pkt.cells);
    sb.pkt_bytes = len_t'(pkt.bytes);
    sb.vc = vc_t'(pkt.vc);
    sb.src = port_t'(pkt.src);
    sb.nonmin = pkt.nonmin;
    sb.inter_group = 8'(pkt.inter_group);
    sb.mark = 1'b0;
    sb.poison = (cell_index == pkt.poison_cell) && (beat == pkt.poison_beat);
    return sb;
  endfunction

  // MODEL RESET
  task automatic clear_model();
    for (int f = 0; f < FLOWS; f++) begin
      pending[f].delete();
      open[f] = 1'b0;
    end
    for (int v = 0; v < VCS; v++) begin
      complete[v].delete();
      complete_since[v] = 0;
      read_left[v] = 0;
      arrived_vc[v] = 0;
      freed_vc[v] = 0;
    end
    expected.delete();
    occupancy_hist.delete();
    open_count = 0;
    admitted = 0;
    arrived_cells = 0;
    freed_cells = 0;
    drops_expected = 0;
    drops_seen = 0;
    occupancy = 0;
    last_rd = -10;
    last_progress = cycle;
    gap = 0;
    beat1_due = 1'b0;
    xb_in = '0;
    rd = '0;
  endtask

  // PER-CYCLE CHECKS AND DRIVERS
  // Everything runs at the falling edge: outputs are stable and inputs are
  // driven for the next rising edge.
  task automatic check_outputs();
    // read data
    if ((expected.size() != 0) && (expected[0].due == cycle)) begin
      expect_t  exp_beat;
      cell_sb_t exp_sb;
      exp_beat = expected.pop_front();
      exp_sb = sideband(exp_beat.pkt, exp_beat.cell_index, 1'b0);
      exp_sb.poison = 1'b0;
      check(rd_beat.valid === 1'b1, "rd_beat missing");
      check(rd_beat.beat === exp_beat.beat, "rd_beat beat index");
      check(rd_beat.data === exp_beat.data, $sformatf(
            "rd_beat data uid %0d cell_index %0d beat %0d",
            exp_beat.pkt.uid,
            exp_beat.cell_index,
            exp_beat.beat
            ));
      check(rd_beat.sb === exp_sb, $sformatf(
            "rd_beat sideband uid %0d cell_index %0d", exp_beat.pkt.uid, exp_beat.cell_index));
    end else begin
      check(rd_beat.valid === 1'b0, "unexpected rd_beat");
    end

    // returned cells
    check(!$isunknown(ob_free.valid), "ob_free valid known");
    if (ob_free.valid === 1'b1) begin
      check(ob_free.count != 0, "ob_free count nonzero");
      freed_cells += ob_free.count;
      last_progress = cycle;
      freed_vc[ob_free.vc] += ob_free.count;
      admitted -= ob_free.count;
      occupancy -= ob_free.count;
      check(freed_vc[ob_free.vc] <= arrived_vc[ob_free.vc], $sformatf(
            "VC %0d returned more cells than arrived", ob_free.vc));
    end

    // drops
    if (dut.drop_pulse === 1'b1) begin
      drops_seen++;
    end

    if (rd.valid === 1'b1 && rd.vc < VCS && dut.landing[rd.vc] === 1'b1
        && dut.head_valid[rd.vc] === 1'b0) begin
      landing_starts++;
    end

    // depth lags the cell_index events by two cycles
    if (occupancy_hist.size() >= 2) begin
      check(depth === 4'(quantize(occupancy_hist[occupancy_hist.size()-2])), $sformatf(
            "depth %0d, model occupancy %0d", depth, occupancy_hist[occupancy_hist.size()-2]));
    end

    // head of every VC queue
    for (int v = 0; v < VCS; v++) begin
      if (head[v].valid === 1'b1) begin
        check(complete[v].size() != 0, $sformatf("head[%0d] valid with no whole packet", v));
        if (complete[v].size() != 0) begin
          check((head[v].cells == complete[v][0].cells) && (head[v].bytes == complete[v][0].bytes),
                $sformatf(
                "head[%0d] shows %0d cells %0d bytes, model uid %0d has %0d cells %0d bytes",
                v,
                head[v].cells,
                head[v].bytes,
                complete[v][0].uid,
                complete[v][0].cells,
                complete[v][0].bytes
                ));
        end
      end else begin
        check(head[v].valid === 1'b0, "head valid known");
        if (complete[v].size() != 0) begin
          check(cycle - complete_since[v] <= HEAD_LIMIT, $sformatf(
                "head[%0d] not shown %0d cycles after its packet completed",
                v,
                cycle - complete_since[v]
                ));
        end
      end
    end
  endtask

  task automatic drive_sender();
    cell_beat_t beat;
    beat = '0;
    if (beat1_due) begin
      packet_t pkt;
      int cell_index;
      pkt = open_pkt[beat1_flow];
      cell_index = open_next[beat1_flow];
      beat.valid = 1'b1;
      beat.beat = 1'b1;
      beat.data = payload(pkt.uid, cell_index, 1'b1);
      beat.sb = sideband(pkt, cell_index, 1'b1);
      beat.sb.mark = $urandom_range(1);
      beat1_due = 1'b0;
      arrived_cells++;
      last_progress = cycle;
      arrived_vc[pkt.vc]++;
      occupancy++;
      if (occupancy > peak_occupancy) begin
        peak_occupancy = occupancy;
      end
      open_next[beat1_flow]++;
      if (cell_index == pkt.cells - 1) begin
        open[beat1_flow] = 1'b0;
        open_count--;
        if (pkt.poison_cell >= 0) begin
          drops_expected++;
        end else begin
          if (complete[pkt.vc].size() == 0) begin
            complete_since[pkt.vc] = cycle;
          end
          complete[pkt.vc].push_back(pkt);
        end
      end
    end else if (gap > 0) begin
      gap--;
    end else if (sending) begin
      int flow;
      bit go;
      // Several tries, so sparse flows at full radix still keep the link busy.
      for (int tries = 0; tries < 8; tries++) begin
        flow = $urandom_range(FLOWS - 1);
        if (open[flow] || (pending[flow].size() != 0)) begin
          break;
        end
      end
      go = open[flow];
      if (!go && (pending[flow].size() != 0) && (open_count < open_limit)
          && (admitted + pending[flow][0].cells <= CELLS)) begin
        open_pkt[flow] = pending[flow].pop_front();
        open_next[flow] = 0;
        open[flow] = 1'b1;
        open_count++;
        admitted += open_pkt[flow].cells;
        go = 1'b1;
      end
      if (go) begin
        packet_t pkt;
        int cell_index;
        pkt = open_pkt[flow];
        cell_index = open_next[flow];
        beat.valid = 1'b1;
        beat.beat = 1'b0;
        beat.data = payload(pkt.uid, cell_index, 1'b0);
        beat.sb = sideband(pkt, cell_index, 1'b0);
        beat.sb.mark = $urandom_range(1);
        beat1_due = 1'b1;
        beat1_flow = flow;
        gap = $urandom_range(send_gap_max);
      end
    end
    xb_in = beat;
  endtask

  task automatic drive_egress();
    ob_rd_t request;
    request = '0;
    if ((cycle - last_rd >= 2) && ($urandom_range(99) < read_percent)) begin
      int first;
      first = $urandom_range(VCS - 1);
      for (int k = 0; k < VCS; k++) begin
        int v;
        v = (first + k) % VCS;
        if (read_left[v] != 0) begin
          request.valid = 1'b1;
          request.vc = vc_t'(v);
          break;
        end else if (head[v].valid === 1'b1 && complete[v].size() != 0) begin
          reading[v] = complete[v].pop_front();
          complete_since[v] = cycle + 1;
          read_next[v] = 0;
          read_left[v] = reading[v].cells;
          request.valid = 1'b1;
          request.vc = vc_t'(v);
          break;
        end
      end
      if (request.valid) begin
        int v;
        expect_t exp_beat;
        v = request.vc;
        exp_beat.pkt = reading[v];
        exp_beat.cell_index = read_next[v];
        exp_beat.due = cycle + gr_pkg::GR_OBUF_RD_LAT;
        exp_beat.beat = 1'b0;
        exp_beat.data = payload(reading[v].uid, read_next[v], 1'b0);
        expected.push_back(exp_beat);
        exp_beat.due++;
        exp_beat.beat = 1'b1;
        exp_beat.data = payload(reading[v].uid, read_next[v], 1'b1);
        expected.push_back(exp_beat);
        read_next[v]++;
        read_left[v]--;
        last_rd = cycle;
      end
    end
    rd = request;
  endtask

  task automatic step();
    @(negedge clk);
    cycle++;
    if (cycle - last_progress > WATCHDOG) begin
      check(1'b0, "watchdog: no cell arrived or returned");
      $display("%0d passed, %0d failed", passed, failed);
      $fatal(1, "obuf testbench stalled");
    end
    check_outputs();
    drive_sender();
    drive_egress();
    occupancy_hist.push_back(occupancy);
    if (occupancy_hist.size() > 4) begin
      void'(occupancy_hist.pop_front());
    end
  endtask

  // PHASES
  task automatic reset_dut();
    int waited;
    rst_n = 1'b0;
    clear_model();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    check(init_done === 1'b0, "init_done low after reset");
    check(ob_free.valid === 1'b0 && rd_beat.valid === 1'b0 && depth === '0,
          "outputs quiet after reset");
    for (int v = 0; v < VCS; v++) begin
      check(head[v].valid === 1'b0, "head invalid after reset");
    end
    waited = 1;
    while (init_done !== 1'b1 && waited < 2000) begin
      @(negedge clk);
      waited++;
    end
    check(waited <= gr_pkg::GR_INIT_CYCLES, $sformatf("init took %0d cycles", waited));
  endtask

  task automatic drain(string name);
    int waited;
    sending = 1'b0;
    waited  = 0;
    while (waited < DRAIN_LIMIT) begin
      bit busy;
      busy = beat1_due || (open_count != 0) || (expected.size() != 0) || (freed_cells != arrived_cells);
      for (int v = 0; v < VCS; v++) begin
        busy |= (complete[v].size() != 0) || (read_left[v] != 0);
      end
      if (!busy) begin
        break;
      end
      step();
      waited++;
    end
    repeat (4) step();
    check(waited < DRAIN_LIMIT, $sformatf("%s: drain timed out", name));
    check(freed_cells == arrived_cells, $sformatf(
          "%s: %0d cells arrived, %0d returned", name, arrived_cells, freed_cells));
    for (int v = 0; v < VCS; v++) begin
      check(freed_vc[v] == arrived_vc[v], $sformatf(
            "%s: VC %0d returned %0d of %0d cells", name, v, freed_vc[v], arrived_vc[v]));
    end
    check(drops_seen == drops_expected, $sformatf(
          "%s: %0d drops, model %0d", name, drops_seen, drops_expected));
    check(depth === '0, $sformatf("%s: depth not zero when empty", name));
    $display("%s: %0d cells, %0d drops, peak occupancy %0d, cycle %0d, %0d passed, %0d failed",
             name, arrived_cells, drops_expected, peak_occupancy, cycle, passed, failed);
  endtask

  task automatic run_phase(string name, int packets, int unsigned poison, int unsigned single,
                           int unsigned largest, int unsigned gap_max, int unsigned read,
                           int unsigned opens);
    poison_percent = poison;
    single_percent = single;
    largest_percent = largest;
    send_gap_max = gap_max;
    read_percent = read;
    open_limit = opens;
    arrived_cells = 0;
    freed_cells = 0;
    drops_expected = 0;
    drops_seen = 0;
    peak_occupancy = 0;
    for (int v = 0; v < VCS; v++) begin
      arrived_vc[v] = 0;
      freed_vc[v]   = 0;
    end
    fill_flows(packets);
    sending = 1'b1;
    while (1) begin
      bit left;
      left = (open_count != 0);
      for (int f = 0; f < FLOWS && !left; f++) begin
        left = (pending[f].size() != 0);
      end
      if (!left) begin
        break;
      end
      step();
    end
    drain(name);
  endtask

  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    $display("obuf testbench: %0d ports, %0d VCs, %0d cells, %0d-bit beats", P, VCS, CELLS, BEAT_W);
    passed = 0;
    failed = 0;
    landing_starts = 0;
    cycle = 0;
    uid_next = 0;
    rst_n = 1'b0;
    reset_dut();

    run_phase("mixed", 1500, 10, 20, 10, 3, 60, FLOWS);
    run_phase("single back-to-back", 1500, 0, 100, 0, 0, 100, FLOWS);
    run_phase("largest interleaved", 200, 0, 0, 100, 1, 50, FLOWS);
    run_phase("poisoned", 800, 50, 20, 20, 2, 70, FLOWS);
    run_phase("slow egress", 600, 5, 10, 10, 0, 15, FLOWS);
    run_phase("full buffer", 3 * CELLS, 0, 100, 0, 0, 4, FLOWS);

    // Reset in mid-traffic, then run again from a clean state.
    poison_percent = 10;
    single_percent = 20;
    largest_percent = 10;
    send_gap_max = 1;
    read_percent = 50;
    open_limit = FLOWS;
    fill_flows(400);
    sending = 1'b1;
    repeat (700) step();
    reset_dut();
    run_phase("after reset", 600, 10, 20, 10, 2, 60, FLOWS);

    $display("packets started in their splice cycle: %0d", landing_starts);
    check(landing_starts != 0, "no packet started in its splice cycle");

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "obuf testbench failed");
    end
    $finish;
  end

  initial begin
    #10000000;
    $display("FAIL: global timeout");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "obuf testbench timed out");
  end

endmodule
