// Unit testbench of the input buffer against a model of its interface contract.
`include "gr_typedef.svh"

module tb;

  import gr_pkg::*;

`ifdef GR_TB_FULL
  localparam gr_cfg_t CFG = GR_CFG_FULL;
`elsif GR_TB_LAYOUT
  localparam gr_cfg_t CFG = GR_CFG_LAYOUT;
`elsif GR_TB_FORMAL
  localparam gr_cfg_t CFG = GR_CFG_FORMAL;
`else
  localparam gr_cfg_t CFG = GR_CFG_R8;
`endif

  `GR_TYPEDEF_ALL(CFG)

  localparam int unsigned PORTS = CFG.ports;
  localparam int unsigned VCS = gr_vcs(CFG);
  localparam int unsigned VOQS = gr_voqs(CFG);
  localparam int unsigned CELL_BITS = gr_cell_bits(CFG);
  localparam int unsigned CELL_BYTES = gr_cell_bytes(CFG);
  localparam int unsigned BEAT_BITS = CFG.beat_bits;
  localparam int unsigned MAX_CELLS = CFG.max_pkt_cells;
  localparam int unsigned RESERVE = CFG.vc_reserve;
  localparam int unsigned ANN_DEPTH = CFG.ann_depth;
  localparam int unsigned RECORD_LAG = 4;  // packets between last cell and record
  localparam port_t PORT_INDEX = port_t'(PORTS - 1);

  // CLOCK AND DUT
  logic       clk;
  logic       rst_n;
  logic       crd_enable;
  crd_t       crd_grant;
  ib_cell_t   ib_cell;
  ib_pkt_t    ib_pkt;
  ann_t       ann;
  deq_t       deq;
  cell_beat_t xb_out;
  logic       init_done;

  initial clk = 1'b0;
  always #5 clk = !clk;

  gr_ibuf #(
      .CFG        (CFG),
      .ib_cell_t  (ib_cell_t),
      .ib_pkt_t   (ib_pkt_t),
      .crd_t      (crd_t),
      .ann_t      (ann_t),
      .deq_t      (deq_t),
      .cell_beat_t(cell_beat_t)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .port_index(PORT_INDEX),
      .crd_enable(crd_enable),
      .crd_grant (crd_grant),
      .ib_cell   (ib_cell),
      .ib_pkt    (ib_pkt),
      .ann       (ann),
      .deq       (deq),
      .xb_out    (xb_out),
      .init_done (init_done)
  );

  // MODEL TYPES
  class packet_c;
    int                   in_vc;
    int                   port;
    int                   vc;
    int                   cells;
    int                   bytes;
    bit                   nonmin;
    int                   inter_group;
    bit                   drop;
    int                   cut_at;  // cells presented before a drop part way
    int                   presented;
    int                   dequeued;
    logic [CELL_BITS-1:0] data                                              [$];
  endclass

  typedef struct {
    longint               cycle;        // beat 0 due
    logic [CELL_BITS-1:0] data;
    bit                   first;
    bit                   last;
    int                   cells;
    int                   bytes;
    int                   vc;
    bit                   nonmin;
    int                   inter_group;
  } expect_t;

  typedef struct {
    longint usable;
    int     vc;
    int     count;
  } credit_t;

  // CHECK COUNTERS
  int unsigned passed;
  int unsigned failed;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) begin
        $display("FAIL at %0t: %s", $time, what);
      end
    end
  endfunction

  // MODEL STATE
  longint cycle;
  packet_c unannounced[VOQS][$];
  packet_c announced[VOQS][$];
  int schedulable[VOQS];  // announced cells not yet dequeued
  expect_t expected[$];
  int occupied[VCS];
  int outstanding[VCS];
  int usable[VCS];
  credit_t credit_pipe[$];
  packet_c current;
  packet_c waiting[$];  // cells done, record not yet sent
  longint record_due[$];
  bit crd_enable_prev;
  int cell_slot_offset;  // cycle of the slot chosen for the next cell
  longint dequeued_cells;

  // Traffic knobs
  int load_pct;  // chance of a new packet when idle
  int drop_pct;
  int cut_pct;
  int deq_pct;
  int max_cells;
  int voq_span;  // number of VOQs in use
  bit fixed_voq;
  bit rotate_voq;
  int rotate_index;
  int fixed_in_vc;
  bit generate_on;
  int enable_low_left;
  int enable_gap;
  int record_delay;  // largest extra delay of a record
  int record_hold_pct;  // chance a due record waits a cycle
  longint credit_stalls;

  // Corner cases counted from the DUT's own signals
  typedef enum int {
    COVER_LINK_AND_DEQ,
    COVER_EMPTY_REFILL,
    COVER_ANN_FORWARD,
    COVER_ANN_CANCEL,
    COVER_ANN_DEPTH,
    COVER_OPEN_RECORD,
    COVER_IMPLICIT_CLOSE,
    COVER_DROP_WALK,
    COVER_DEFERRED_FREE,
    COVER_LIST_ALLOC,
    COVER_VOID_CREDITS,
    COVER_COUNT
  } cover_e;

  longint cover_hits    [COVER_COUNT];
  longint emptied_cycle;
  int     emptied_voq;

  longint random_cycles;
  longint rate_cycles;
  int     seed;

  function automatic int voq_of(int port, int vc);
    return port * VCS + vc;
  endfunction

  function automatic logic [CELL_BITS-1:0] random_cell();
    logic [CELL_BITS-1:0] value;
    for (int word = 0; word < CELL_BITS / 32; word++) begin
      value[32*word+:32] = $urandom;
    end
    return value;
  endfunction

  function automatic void reset_model();
    for (int voq = 0; voq < VOQS; voq++) begin
      unannounced[voq].delete();
      announced[voq].delete();
      schedulable[voq] = 0;
    end
    for (int vc = 0; vc < VCS; vc++) begin
      occupied[vc]    = 0;
      outstanding[vc] = 0;
      usable[vc]      = 0;
    end
    expected.delete();
    credit_pipe.delete();
    waiting.delete();
    record_due.delete();
    current          = null;
    crd_enable_prev  = 1'b0;
    cell_slot_offset = -1;
    dequeued_cells   = 0;
    enable_low_left  = 0;
    credit_stalls    = 0;
  endfunction

  function automatic packet_c new_packet();
    packet_c packet;
    int      voq_pick;
    packet = new();
    packet.in_vc = (fixed_in_vc >= 0) ? fixed_in_vc : int'($urandom_range(VCS - 1));
    if (fixed_voq) begin
      voq_pick = 0;
    end else if (rotate_voq) begin
      voq_pick = rotate_index;
      rotate_index = (rotate_index + 1) % voq_span;
      packet.in_vc = voq_pick % VCS;
    end else begin
      voq_pick = $urandom_range(voq_span - 1);
    end
    // Spread the VOQs in use over ports and VCs.
    voq_pick = (voq_pick * 37) % VOQS;
    packet.port = voq_pick / VCS;
    packet.vc = voq_pick % VCS;
    if ($urandom_range(99) < 50) begin
      packet.cells = 1;
    end else begin
      packet.cells = $urandom_range(max_cells, 1);
    end
    packet.bytes = (packet.cells - 1) * CELL_BYTES + $urandom_range(CELL_BYTES, 1);
    if (packet.bytes < GR_HDR_BYTES) begin
      packet.bytes = GR_HDR_BYTES;
    end
    packet.nonmin = $urandom_range(1);
    packet.inter_group = $urandom_range(255);
    packet.drop = ($urandom_range(99) < drop_pct);
    packet.cut_at = packet.cells;
    if (packet.drop && (packet.cells > 1) && ($urandom_range(99) < cut_pct)) begin
      packet.cut_at = $urandom_range(packet.cells - 1, 1);
    end
    packet.presented = 0;
    packet.dequeued  = 0;
    for (int index = 0; index < packet.cells; index++) begin
      packet.data.push_back(random_cell());
    end
    return packet;
  endfunction

  function automatic void finish_current(longint now);
    waiting.push_back(current);
    record_due.push_back(now + 1 + $urandom_range(record_delay));
    current = null;
  endfunction

  // ONE CYCLE OF THE MODEL
  // Called at the falling edge: outputs of the cycle are checked, inputs for the
  // same cycle are driven and sampled at the next rising edge.
  task automatic step();
    bit       slot_start;
    ib_cell_t offered;
    ib_pkt_t  record;
    deq_t     dequeue;
    int       candidates [$];

    slot_start = (cycle % 2) == 0;
    if (cycle == 1) begin
      check(init_done === 1'b1, "init_done in the first cycle after reset");
    end
    offered = '0;
    record  = '0;
    dequeue = '0;

    // Crossbar output against the expected cells
    begin
      bit want0;
      bit want1;
      expect_t item;
      want0 = 1'b0;
      want1 = 1'b0;
      if (expected.size() != 0) begin
        item  = expected[0];
        want0 = (item.cycle == cycle);
        want1 = (item.cycle + 1 == cycle);
      end
      if (want0 || want1) begin
        check(xb_out.valid === 1'b1 && xb_out.beat === want1, "xb_out beat timing");
        check(xb_out.data === (want1 ? item.data[BEAT_BITS+:BEAT_BITS] : item.data[0+:BEAT_BITS]),
              "xb_out data");
        check(
            xb_out.sb.first === item.first && xb_out.sb.last === item.last
              && xb_out.sb.pkt_cells === cells_t'(item.cells)
              && xb_out.sb.pkt_bytes === len_t'(item.bytes)
              && xb_out.sb.vc === vc_t'(item.vc) && xb_out.sb.src === PORT_INDEX
              && xb_out.sb.nonmin === item.nonmin
              && xb_out.sb.inter_group === 8'(item.inter_group)
              && xb_out.sb.mark === 1'b0 && xb_out.sb.poison === 1'b0,
            "xb_out sideband");
        if (want1) begin
          void'(expected.pop_front());
        end
      end else begin
        check(xb_out.valid === 1'b0, "xb_out idle");
      end
      if (expected.size() != 0) begin
        check(expected[0].cycle + 1 >= cycle, "expected cell never came");
      end
    end

    // Announcements in link order, within the announce depth
    for (int voq = 0; voq < VOQS; voq++) begin
      if (announced[voq].size() == ANN_DEPTH && unannounced[voq].size() != 0) begin
        cover_hits[COVER_ANN_DEPTH]++;
        break;
      end
    end
    check(!$isunknown(ann.valid), "ann valid known");
    if (ann.valid === 1'b1) begin
      int voq;
      voq = voq_of(int'(ann.port), int'(ann.vc));
      if (int'(ann.port) >= PORTS || int'(ann.vc) >= VCS || unannounced[voq].size() == 0) begin
        check(1'b0, $sformatf("announce of VOQ %0d.%0d with no linked packet", ann.port, ann.vc));
      end else begin
        packet_c packet;
        packet = unannounced[voq].pop_front();
        check(int'(ann.cells) == packet.cells, "announced cell count");
        check(announced[voq].size() < ANN_DEPTH, "announce depth");
        announced[voq].push_back(packet);
        schedulable[voq] += packet.cells;
      end
    end

    // Credit enable, with falls in mid-traffic
    if (enable_low_left > 0) begin
      enable_low_left--;
      crd_enable = 1'b0;
    end else begin
      crd_enable = 1'b1;
      if (enable_gap > 0 && $urandom_range(enable_gap - 1) == 0) begin
        enable_low_left = 4 + $urandom_range(40);
        crd_enable = 1'b0;
      end
    end
    if (!crd_enable) begin
      credit_pipe.delete();
      for (int vc = 0; vc < VCS; vc++) begin
        usable[vc] = 0;
      end
    end

    // Credit grants
    check(!$isunknown(crd_grant.valid), "grant valid known");
    if (crd_grant.valid === 1'b1) begin
      int vc;
      int count;
      vc    = int'(crd_grant.vc);
      count = int'(crd_grant.count);
      check(vc < VCS && count >= 1 && count <= GR_CRD_MAX, "grant fields");
      check(crd_enable_prev, "grant while credits disabled");
      if (vc < VCS) begin
        outstanding[vc] += count;
        check(occupied[vc] + outstanding[vc] <= RESERVE, "grant beyond the VC reserve");
        if (crd_enable) begin
          credit_pipe.push_back('{usable: cycle + 2 + $urandom_range(4), vc: vc, count: count});
        end
      end
    end
    begin
      int total;
      total = 0;
      for (int vc = 0; vc < VCS; vc++) begin
        total += outstanding[vc];
      end
      check(int'(u_dut.credit_count) == total, "outstanding credit total");
      check(
          (u_dut.free_count + u_dut.queued_q + u_dut.assembly_q + u_dut.credit_count)
            == CFG.ibuf_cells,
          "buffer accounting");
    end

    // Link partner: credits become usable after the return trip
    while (credit_pipe.size() != 0 && credit_pipe[0].usable <= cycle) begin
      usable[credit_pipe[0].vc] += credit_pipe[0].count;
      void'(credit_pipe.pop_front());
    end

    // Source: at most one cell per slot, in either cycle of the slot
    if (slot_start) begin
      cell_slot_offset = $urandom_range(1);
    end
    if (current == null && generate_on && waiting.size() < RECORD_LAG && $urandom_range(
            99
        ) < load_pct) begin
      current = new_packet();
    end
    if (current != null && !crd_enable && current.presented != 0) begin
      // The ingress drops a partial packet when the link goes down.
      current.drop = 1'b1;
      finish_current(cycle);
    end
    if (current != null && crd_enable && (cycle % 2) == cell_slot_offset
        && usable[current.in_vc] == 0) begin
      credit_stalls++;
    end
    if (current != null && crd_enable && (cycle % 2) == cell_slot_offset
        && usable[current.in_vc] > 0 && waiting.size() < RECORD_LAG) begin
      int index;
      index = current.presented;
      offered.valid = 1'b1;
      offered.data = current.data[index];
      offered.in_vc = vc_t'(current.in_vc);
      offered.first = (index == 0);
      offered.last = (index == current.cells - 1);
      check(outstanding[current.in_vc] > 0, "cell sent without a credit");
      usable[current.in_vc]--;
      outstanding[current.in_vc]--;
      occupied[current.in_vc]++;
      current.presented++;
      cell_slot_offset = -1;
      if (current.presented == current.cut_at) begin
        finish_current(cycle);
      end
    end
    if (!crd_enable) begin
      for (int vc = 0; vc < VCS; vc++) begin
        outstanding[vc] = 0;
      end
    end

    // Packet records, in order and after the last cell
    if (waiting.size() != 0 && record_due[0] <= cycle && $urandom_range(
            99
        ) >= record_hold_pct) begin
      packet_c packet;
      packet = waiting.pop_front();
      void'(record_due.pop_front());
      record.valid       = 1'b1;
      record.drop        = packet.drop;
      record.in_vc       = vc_t'(packet.in_vc);
      record.port        = port_t'(packet.port);
      record.vc          = vc_t'(packet.vc);
      record.cells       = cells_t'(packet.presented);
      record.bytes       = len_t'(packet.bytes);
      record.nonmin      = packet.nonmin;
      record.inter_group = 8'(packet.inter_group);
      if (packet.drop) begin
        occupied[packet.in_vc] -= packet.presented;
      end else begin
        unannounced[voq_of(packet.port, packet.vc)].push_back(packet);
      end
    end

    // Scheduler: one dequeue per slot from a random VOQ with announced cells
    if (slot_start && $urandom_range(99) < deq_pct) begin
      for (int voq = 0; voq < VOQS; voq++) begin
        if (schedulable[voq] > 0) begin
          candidates.push_back(voq);
        end
      end
      if (candidates.size() != 0) begin
        int      voq;
        packet_c packet;
        expect_t item;
        voq              = candidates[$urandom_range(candidates.size()-1)];
        packet           = announced[voq][0];
        dequeue.valid    = 1'b1;
        dequeue.port     = port_t'(voq / VCS);
        dequeue.vc       = vc_t'(voq % VCS);
        item.cycle       = cycle + GR_DEQ_LAT;
        item.data        = packet.data[packet.dequeued];
        item.first       = (packet.dequeued == 0);
        item.last        = (packet.dequeued == packet.cells - 1);
        item.cells       = packet.cells;
        item.bytes       = packet.bytes;
        item.vc          = packet.vc;
        item.nonmin      = packet.nonmin;
        item.inter_group = packet.inter_group;
        expected.push_back(item);
        packet.dequeued++;
        schedulable[voq]--;
        occupied[packet.in_vc]--;
        dequeued_cells++;
        if (packet.dequeued == packet.cells) begin
          void'(announced[voq].pop_front());
        end
      end
    end

    crd_enable_prev = crd_enable;
    ib_cell         = offered;
    ib_pkt          = record;
    deq             = dequeue;
    cycle++;
  endtask

  task automatic run_cycles(longint count);
    repeat (count) begin
      @(negedge clk);
      step();
    end
  endtask

  task automatic start(string name);
    $display("test %s", name);
    rst_n      = 1'b0;
    ib_cell    = '0;
    ib_pkt     = '0;
    deq        = '0;
    crd_enable = 1'b0;
    reset_model();
    repeat (3) @(negedge clk);
    // The cycle in which reset is released is the first cycle of a slot, and
    // credits are enabled from that cycle on.
    rst_n           = 1'b1;
    crd_enable      = 1'b1;
    crd_enable_prev = 1'b1;
    cycle           = 1;
  endtask

  // Stops new packets and runs until every linked packet has left.
  task automatic drain(string name);
    int idle;
    generate_on = 1'b0;
    enable_gap  = 0;
    deq_pct     = 100;
    idle        = 0;
    while (idle < 200) begin
      bit busy;
      run_cycles(1);
      busy = (current != null) || (waiting.size() != 0) || (expected.size() != 0);
      for (int voq = 0; voq < VOQS; voq++) begin
        busy |= (unannounced[voq].size() != 0) || (announced[voq].size() != 0);
      end
      idle = busy ? 0 : idle + 1;
      if (cycle > 2_000_000) begin
        break;
      end
    end
    check(current == null && waiting.size() == 0 && expected.size() == 0, {name, ": drained"});
    for (int voq = 0; voq < VOQS; voq++) begin
      check(unannounced[voq].size() == 0 && announced[voq].size() == 0, $sformatf(
            "%s: VOQ %0d empty at the end", name, voq));
    end
    check(u_dut.queued_q == 0 && u_dut.assembly_q == 0, {name, ": no cells held at the end"});
    check(int'(u_dut.u_free.free_cells) == CFG.ibuf_cells, {
          name, ": every cell back on the free list"});
    check(int'(u_dut.credit_count) == VCS * RESERVE, {name, ": reserves granted again"});
  endtask

  // COVERAGE OF CORNER CASES
  always @(posedge clk) begin
    if (rst_n) begin
      if (u_dut.link_q.valid && u_dut.deq1_q.valid && u_dut.link_q.voq == u_dut.deq1_q.voq) begin
        cover_hits[COVER_LINK_AND_DEQ]++;
      end
      if (u_dut.deq2_q.valid && !u_dut.deq_remain) begin
        emptied_cycle = cycle;
        emptied_voq   = int'(u_dut.deq2_q.voq);
      end
      if (u_dut.link_q.valid && u_dut.link_empty && int'(u_dut.link_q.voq) == emptied_voq
          && cycle - emptied_cycle <= 2) begin
        cover_hits[COVER_EMPTY_REFILL]++;
      end
      if (u_dut.u_announce.stage2_q.valid && u_dut.u_announce.stage4_valid_q
          && u_dut.u_announce.stage2_q.voq == u_dut.u_announce.stage4_voq_q) begin
        cover_hits[COVER_ANN_FORWARD]++;
      end
      if (u_dut.u_announce.stage1_q.valid && u_dut.u_announce.cancel) begin
        cover_hits[COVER_ANN_CANCEL]++;
      end
      if (u_dut.take_open) begin
        cover_hits[COVER_OPEN_RECORD]++;
      end
      if (u_dut.closed_push && u_dut.slot_start) begin
        cover_hits[COVER_IMPLICIT_CLOSE]++;
      end
      if (u_dut.u_free.walk_data_valid_q) begin
        cover_hits[COVER_DROP_WALK]++;
      end
      if (u_dut.u_free.defer_held_q) begin
        cover_hits[COVER_DEFERRED_FREE]++;
      end
      if (u_dut.u_free.take_list) begin
        cover_hits[COVER_LIST_ALLOC]++;
      end
      if (!crd_enable && u_dut.credit_count != 0) begin
        cover_hits[COVER_VOID_CREDITS]++;
      end
    end
  end

  // One-cell packets offered every slot, with records sent without delay
  task automatic run_rate_tests();
    start("single_voq_rate");
    record_delay    = 0;
    record_hold_pct = 0;
    load_pct        = 100;
    drop_pct        = 0;
    deq_pct         = 100;
    max_cells       = 1;
    fixed_voq       = 1'b1;
    fixed_in_vc     = 0;
    generate_on     = 1'b1;
    enable_gap      = 0;
    run_cycles(400);
    begin
      longint base;
      real    rate;
      base = dequeued_cells;
      credit_stalls = 0;
      run_cycles(rate_cycles);
      rate = real'(dequeued_cells - base) / real'(rate_cycles / 2);
      $display("single VOQ: %0.3f cells per slot, %0d slots without credit", rate, credit_stalls);
      check(credit_stalls == 0, "single VOQ never waits for a credit");
      // 64-byte packets at 100 Gb/s with 20 bytes of overhead need 148.8 M cells/s
      // of the 240 M slots/s.
      check(rate >= 0.62, "single VOQ sustains the 64-byte line rate");
      check(rate >= 0.99, "single VOQ sustains one cell per slot");
    end
    drain("single_voq_rate");

    // Four VOQs in rotation, one-cell packets every slot in and out
    start("rotating_voq_rate");
    fixed_voq   = 1'b0;
    rotate_voq  = 1'b1;
    voq_span    = 4;
    fixed_in_vc = -1;
    generate_on = 1'b1;
    run_cycles(400);
    begin
      longint base;
      real    rate;
      base = dequeued_cells;
      credit_stalls = 0;
      run_cycles(rate_cycles);
      rate = real'(dequeued_cells - base) / real'(rate_cycles / 2);
      $display("four VOQs: %0.3f cells per slot, %0d slots without credit", rate, credit_stalls);
      check(credit_stalls == 0, "four VOQs never wait for a credit");
      check(rate >= 0.99, "four VOQs sustain one cell per slot");
    end
    drain("rotating_voq_rate");
  endtask

  // TESTS

  initial begin
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    if (!$value$plusargs("cycles=%d", random_cycles)) begin
      random_cycles = 40_000;
    end
    rate_cycles     = 4_000;
    record_delay    = 5;
    record_hold_pct = 25;
    passed          = 0;
    failed          = 0;
    emptied_cycle   = -10;
    emptied_voq     = -1;
    for (int index = 0; index < COVER_COUNT; index++) begin
      cover_hits[index] = 0;
    end
    fixed_in_vc  = -1;
    rotate_index = 0;

    // Random packets to random VOQs with drops and credit enable falls
    start("random");
    load_pct    = 70;
    drop_pct    = 15;
    cut_pct     = 40;
    deq_pct     = 60;
    max_cells   = MAX_CELLS;
    voq_span    = 24;
    fixed_voq   = 1'b0;
    rotate_voq  = 1'b0;
    generate_on = 1'b1;
    enable_gap  = 3000;
    run_cycles(random_cycles);
    drain("random");

    // Reset in mid-traffic, with cells, records and dequeues in flight
    start("reset_mid_traffic");
    generate_on = 1'b1;
    enable_gap  = 3000;
    deq_pct     = 60;
    run_cycles(random_cycles / 4);
    start("after_reset");
    generate_on = 1'b1;
    run_cycles(random_cycles / 4);
    drain("after_reset");

    // Scheduler stalled on one VOQ until the announce depth is reached, then drained
    start("announce_depth");
    load_pct    = 100;
    drop_pct    = 0;
    deq_pct     = 0;
    max_cells   = 1;
    fixed_voq   = 1'b1;
    fixed_in_vc = -1;
    generate_on = 1'b1;
    enable_gap  = 0;
    run_cycles(400);
    check(announced[0].size() == ANN_DEPTH && unannounced[0].size() != 0,
          "announce depth reached with packets still pending");
    drain("announce_depth");
    fixed_voq = 1'b0;
    max_cells = MAX_CELLS;

    // Few VOQs, long packets, dequeue pressure high: packets end while cells leave
    start("contention");
    load_pct    = 100;
    drop_pct    = 5;
    cut_pct     = 50;
    deq_pct     = 100;
    voq_span    = 3;
    generate_on = 1'b1;
    enable_gap  = 0;
    run_cycles(random_cycles / 2);
    drain("contention");

    // Rate tests need a reserve that covers the credit round trip.
    if (RESERVE < GR_CRD_MAX) begin
      $display("rate tests not run: a %0d-cell reserve is below the credit round trip", RESERVE);
    end else begin
      run_rate_tests();
    end



    for (int index = 0; index < COVER_COUNT; index++) begin
      cover_e point;
      point = cover_e'(index);
      $display("cover %s: %0d", point.name(), cover_hits[index]);
      check(cover_hits[index] != 0, {"cover ", point.name()});
    end

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "input buffer unit test failed");
    end
    $finish;
  end

endmodule
