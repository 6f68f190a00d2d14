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
  localparam int unsigned POOL = CFG.ibuf_cells - VCS * RESERVE;
  localparam int unsigned ANN_DEPTH = CFG.ann_depth;
  localparam int unsigned RECORD_LAG = 4;  // packets between last cell and record
  localparam port_t PORT_INDEX = port_t'(PORTS - 1);
  localparam int unsigned FLIP_WORD_MAX = 64;  // widest RAM word for flip_adjacent

  // CLOCK AND DUT
  logic                            clk;
  logic                            rst_n;
  logic                            crd_enable;
  crd_t                            crd_grant;
  ib_cell_t                        ib_cell;
  ib_pkt_t                         ib_pkt;
  ann_t                            ann;
  deq_t                            deq;
  cell_beat_t                      xb_out;
  logic                            init_done;
  csr_cfg_t                        cfg;
  crd_t                            crd_release;
  logic       [PORTS-1:0][VCS-1:0] ob_fence;
  fl_cmd_t                         fl_cmd;
  logic                            fl_busy;
  drop_t                           drop;
  st_pkt_t                         rx_pkt;
  ecc_evt_t                        ecc;
  logic                            fenced;
  logic                            fence_raised;

  initial clk = 1'b0;
  always #5 clk = !clk;

  gr_ibuf #(
      .CFG        (CFG),
      .ib_cell_t  (ib_cell_t),
      .ib_pkt_t   (ib_pkt_t),
      .crd_t      (crd_t),
      .ann_t      (ann_t),
      .deq_t      (deq_t),
      .cell_beat_t(cell_beat_t),
      .csr_cfg_t  (csr_cfg_t),
      .drop_t     (drop_t),
      .st_pkt_t   (st_pkt_t),
      .ecc_evt_t  (ecc_evt_t),
      .fl_cmd_t   (fl_cmd_t)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .port_index (PORT_INDEX),
      .crd_enable (crd_enable),
      .crd_grant  (crd_grant),
      .ib_cell    (ib_cell),
      .ib_pkt     (ib_pkt),
      .ann        (ann),
      .deq        (deq),
      .xb_out     (xb_out),
      .init_done  (init_done),
      .cfg        (cfg),
      .crd_release(crd_release),
      .ob_fence   (ob_fence),
      .fl_cmd     (fl_cmd),
      .fl_busy    (fl_busy),
      .drop       (drop),
      .rx_pkt     (rx_pkt),
      .ecc        (ecc),
      .fenced     (fenced),
      .fence_raised(fence_raised)
  );

  // MODEL TYPES
  class packet_c;
    int in_vc;
    int port;
    int vc;
    int cells;
    int bytes;
    bit nonmin;
    int inter_group;
    bit drop;
    int cut_at;  // cells presented before a drop part way
    int presented;
    int dequeued;
    int flips[$];  // bits flipped in each cell word
    int break_at;  // cell whose link word was lost, or -1
    bit no_address;  // a cell found no free cell
    logic [CELL_BITS-1:0] data[$];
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
    bit                   poison;       // data not checked
  } expect_t;

  typedef struct {
    longint usable;
    int     vc;
    int     count;
  } credit_t;

  // Packet records expected on drop and rx_pkt
  typedef struct {
    gr_drop_e cause;
    int       cls;
  } drop_expect_t;

  typedef struct {
    int cls;
    int bytes;
  } rx_expect_t;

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
  drop_expect_t drops_expected[$];
  rx_expect_t rx_expected[$];
  bit port_off[PORTS];  // output disabled: no new packets, no dequeues
  bit deq_off[PORTS];  // output masked in the scheduler
  int flush_masked;  // output under flush, its records are dropped, or -1
  int force_port;  // output of the next new packet, or -1
  bit input_off;  // own port disabled: no dequeues
  bit ann_barred[VOQS];  // cleared by a flush, no announce allowed
  bit voq_fenced[VOQS];  // link word lost
  bit gen_off[PORTS];  // no new packets
  int force_cells;  // cell count of the next new packet, or 0
  int force_vc;  // output VC of the next new packet, or -1
  int link_flips;  // link words flipped
  longint cell_corr_expected;
  longint cell_uncorr_expected;
  longint ecc_seen[2][GR_MEM_KINDS];  // [uncorrectable][kind]
  int out_of_use_seen[VCS];  // held cells handed to the credit module as out of use
  int flush_counted_seen;  // fenced VOQs a flush waited for
  longint scan_reads;  // VOQ count words read by the scanner
  int lost_free_seen;  // free list entries lost
  int model_free;  // free cells while no cell leaves, or -1 when not followed
  int no_address_packets;  // packets dropped because a cell found no free cell
  int no_address_sent;  // cells sent of the last such packet
  longint drop_records;
  int flush_request;  // port to flush in the next cycle, or -1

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
    COVER_FENCED_DROP,
    COVER_FLUSH_LINK_DROP,
    COVER_FLUSH_STARTED,
    COVER_FLUSH_WALK,
    COVER_REINIT_QUEUED,
    COVER_REINIT_ASSEMBLY,
    COVER_FILLER,
    COVER_LINK_GAP,
    COVER_TAIL_HOLD,
    COVER_DISABLED_DROP,
    COVER_FLUSH_FENCED_WAIT,
    COVER_COUNT_FORWARD,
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
      occupied[vc]        = 0;
      outstanding[vc]     = 0;
      usable[vc]          = 0;
      out_of_use_seen[vc] = 0;
    end
    expected.delete();
    credit_pipe.delete();
    waiting.delete();
    record_due.delete();
    current = null;
    drops_expected.delete();
    rx_expected.delete();
    for (int port = 0; port < PORTS; port++) begin
      port_off[port] = 1'b0;
      deq_off[port]  = 1'b0;
    end
    flush_masked = -1;
    force_port   = -1;
    for (int voq = 0; voq < VOQS; voq++) begin
      ann_barred[voq] = 1'b0;
      voq_fenced[voq] = 1'b0;
    end
    for (int port = 0; port < PORTS; port++) begin
      gen_off[port] = 1'b0;
    end
    for (int kind = 0; kind < GR_MEM_KINDS; kind++) begin
      ecc_seen[0][kind] = 0;
      ecc_seen[1][kind] = 0;
    end
    force_cells          = 0;
    force_vc             = -1;
    cell_corr_expected   = 0;
    cell_uncorr_expected = 0;
    input_off            = 1'b0;
    flush_request        = -1;
    model_free           = -1;
    no_address_packets   = 0;
    crd_enable_prev      = 1'b0;
    cell_slot_offset     = -1;
    dequeued_cells       = 0;
    enable_low_left      = 0;
    credit_stalls        = 0;
  endfunction

  function automatic packet_c new_packet();
    packet_c packet;
    int      voq_pick;
    packet = new();
    if (fixed_voq) begin
      voq_pick = 0;
    end else if (rotate_voq) begin
      voq_pick = rotate_index;
      rotate_index = (rotate_index + 1) % voq_span;
    end else begin
      voq_pick = $urandom_range(voq_span - 1);
    end
    // Spread the VOQs in use over ports and VCs.
    voq_pick = (voq_pick * 37) % VOQS;
    while (port_off[voq_pick/VCS] || gen_off[voq_pick/VCS]) begin
      voq_pick = (voq_pick + VCS) % VOQS;
    end
    if (force_port >= 0) begin
      voq_pick   = force_port * VCS + ((force_vc >= 0) ? force_vc : voq_pick % VCS);
      force_port = -1;
      force_vc   = -1;
    end
    packet.port = voq_pick / VCS;
    packet.vc   = voq_pick % VCS;
    // The ingress passes only packets whose arrival VC has the class of the output VC.
    if (rotate_voq) begin
      packet.in_vc = packet.vc;
    end else if (fixed_in_vc >= 0) begin
      packet.in_vc = fixed_in_vc;
    end else begin
      packet.in_vc = packet.vc - packet.vc % CFG.vcs_per_class +
          int'($urandom_range(CFG.vcs_per_class - 1));
    end
    if (force_cells != 0) begin
      packet.cells = force_cells;
      force_cells  = 0;
    end else if ($urandom_range(99) < 50) begin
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
    packet.break_at  = -1;
    for (int index = 0; index < packet.cells; index++) begin
      packet.data.push_back(random_cell());
      packet.flips.push_back(0);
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
    offered = '0;
    record = '0;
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
        if (!item.poison) begin
          check(xb_out.data === (want1 ? item.data[BEAT_BITS+:BEAT_BITS] : item.data[0+:BEAT_BITS]),
                "xb_out data");
        end
        check(
            xb_out.sb.first === item.first && xb_out.sb.last === item.last
              && xb_out.sb.pkt_cells === cells_t'(item.cells)
              && xb_out.sb.pkt_bytes === len_t'(item.bytes)
              && xb_out.sb.vc === vc_t'(item.vc) && xb_out.sb.src === PORT_INDEX
              && xb_out.sb.nonmin === item.nonmin
              && xb_out.sb.inter_group === 8'(item.inter_group)
              && xb_out.sb.mark === 1'b0 && xb_out.sb.poison === item.poison,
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
      if (int'(ann.port) < PORTS && int'(ann.vc) < VCS && ann_barred[voq]) begin
        check(1'b0, $sformatf("announce of flushed VOQ %0d.%0d", ann.port, ann.vc));
      end else if (int'(ann.port) >= PORTS || int'(ann.vc) >= VCS
                   || unannounced[voq].size() == 0) begin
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

    // Drop and statistics records
    check(!$isunknown(drop.valid) && !$isunknown(rx_pkt.valid), "record valids known");
    if (drop.valid === 1'b1) begin
      int found;
      found = -1;
      drop_records++;
      for (int index = 0; index < drops_expected.size(); index++) begin
        if (drops_expected[index].cause == drop.cause && drops_expected[index].cls == int'(drop.cls)) begin
          found = index;
          break;
        end
      end
      check(found >= 0, $sformatf(
            "unexpected drop record, cause %0d class %0d", drop.cause, drop.cls));
      if (found >= 0) begin
        drops_expected.delete(found);
      end
    end
    if (rx_pkt.valid === 1'b1) begin
      check(rx_expected.size() != 0, "rx_pkt without a linked packet");
      if (rx_expected.size() != 0) begin
        check(int'(rx_pkt.cls) == rx_expected[0].cls && int'(rx_pkt.bytes) == rx_expected[0].bytes,
              "rx_pkt class and bytes");
        void'(rx_expected.pop_front());
      end
    end
    check(!$isunknown(ecc), "memory error report known");
    flush_counted_seen += (u_dut.u_account.flush_counted === 1'b1);
    lost_free_seen += (u_dut.u_free.lost_free === 1'b1);
    if (u_dut.u_account.out_valid === 1'b1) begin
      out_of_use_seen[u_dut.u_account.out_vc] += int'(u_dut.u_account.out_cells);
    end
    for (int kind = 0; kind < GR_MEM_KINDS; kind++) begin
      ecc_seen[0][kind] += ecc.corr[kind];
      ecc_seen[1][kind] += ecc.uncorr[kind];
    end

    // Credit enable, with falls in mid-traffic
    if (input_off) begin
      crd_enable = 1'b0;
    end else if (enable_low_left > 0) begin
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
        check(occupied[vc] + outstanding[vc] <= RESERVE + POOL,
              "grant beyond the reserve and pool");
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
      check(int'(u_dut.u_account.credit_count) == total, "outstanding credit total");
      check(
          (u_dut.u_account.free_count + u_dut.u_account.queued_q + u_dut.u_account.assembly_q + u_dut.u_account.credit_count
            + u_dut.u_account.stranded_q + u_dut.u_account.out_of_use_q + u_dut.u_account.discarded_q)
            == CFG.ibuf_cells + u_dut.u_account.debt_count,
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
      if (model_free >= 0) begin
        if (current.no_address || model_free == 0) begin
          current.no_address = 1'b1;
        end else begin
          model_free--;
        end
      end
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
      end else if (!cfg.port_en[packet.port]) begin
        occupied[packet.in_vc] -= packet.presented;
        drops_expected.push_back('{cause: GR_DROP_DISABLED, cls: packet.in_vc / CFG.vcs_per_class
                                 });
      end else if (ob_fence[packet.port][packet.vc] || voq_fenced[voq_of(
              packet.port, packet.vc
          )]) begin
        occupied[packet.in_vc] -= packet.presented;
        drops_expected.push_back('{cause: GR_DROP_FENCED, cls: packet.in_vc / CFG.vcs_per_class});
      end else if (packet.no_address) begin
        occupied[packet.in_vc] -= packet.presented;
        no_address_packets++;
        no_address_sent = packet.presented;
        drops_expected.push_back('{cause: GR_DROP_POISON, cls: packet.in_vc / CFG.vcs_per_class});
      end else if (packet.port == flush_masked) begin
        occupied[packet.in_vc] -= packet.presented;
        drops_expected.push_back('{cause: GR_DROP_FLUSH, cls: packet.in_vc / CFG.vcs_per_class});
      end else begin
        unannounced[voq_of(packet.port, packet.vc)].push_back(packet);
        rx_expected.push_back('{cls: packet.in_vc / CFG.vcs_per_class, bytes: packet.bytes});
      end
    end

    // Scheduler: one dequeue per slot from a random VOQ with announced cells
    if (slot_start && $urandom_range(99) < deq_pct) begin
      for (int voq = 0; voq < VOQS; voq++) begin
        if (schedulable[voq] > 0 && !port_off[voq/VCS] && !deq_off[voq/VCS] && !input_off) begin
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
        item.poison      = 1'b0;
        if (packet.flips[packet.dequeued] == 1) begin
          cell_corr_expected++;
        end else if (packet.flips[packet.dequeued] == 2) begin
          cell_uncorr_expected++;
          item.poison = 1'b1;
        end
        if ((packet.break_at >= 0 && packet.dequeued > packet.break_at)
            || (packet.break_at < 0 && voq_fenced[voq])) begin
          // Filler: no RAM read, the cell stays out of use
          item.poison      = 1'b1;
          item.bytes       = 0;
          item.nonmin      = 1'b0;
          item.inter_group = 0;
        end else begin
          occupied[packet.in_vc]--;
        end
        if (packet.dequeued == packet.break_at) begin
          voq_fenced[voq] = 1'b1;
        end
        expected.push_back(item);
        packet.dequeued++;
        schedulable[voq]--;
        dequeued_cells++;
        if (packet.dequeued == packet.cells) begin
          void'(announced[voq].pop_front());
        end
      end
    end

    // Flush command
    fl_cmd = '0;
    if (flush_request >= 0) begin
      fl_cmd.valid = 1'b1;
      fl_cmd.port  = port_t'(flush_request);
      if (flush_request == int'(PORT_INDEX)) begin
        model_reinit();
      end else begin
        model_flush(flush_request);
      end
      flush_request = -1;
    end

    crd_enable_prev = crd_enable;
    ib_cell         = offered;
    ib_pkt          = record;
    deq             = dequeue;
    cycle++;
  endtask

  // Every packet left in the VOQs for the output is removed and counted, started
  // ones included.
  function automatic void model_flush(int port);
    for (int vc = 0; vc < VCS; vc++) begin
      int voq;
      voq = voq_of(port, vc);
      // A fenced VOQ is not walked: its packets give no record and its cells stay
      // out of use.
      for (int index = 0; index < announced[voq].size(); index++) begin
        packet_c packet;
        packet = announced[voq][index];
        if (!voq_fenced[voq]) begin
          occupied[packet.in_vc] -= packet.cells - packet.dequeued;
          drops_expected.push_back('{cause: GR_DROP_FLUSH, cls: packet.in_vc / CFG.vcs_per_class
                                   });
        end
      end
      for (int index = 0; index < unannounced[voq].size(); index++) begin
        packet_c packet;
        packet = unannounced[voq][index];
        if (!voq_fenced[voq]) begin
          occupied[packet.in_vc] -= packet.cells;
          drops_expected.push_back('{cause: GR_DROP_FLUSH, cls: packet.in_vc / CFG.vcs_per_class
                                   });
        end
      end
      announced[voq].delete();
      unannounced[voq].delete();
      schedulable[voq] = 0;
      ann_barred[voq]  = 1'b1;
      voq_fenced[voq]  = 1'b0;
    end
  endfunction

  // The own buffer is emptied without a count, records not yet sent included.
  function automatic void model_reinit();
    for (int voq = 0; voq < VOQS; voq++) begin
      voq_fenced[voq] = 1'b0;
      announced[voq].delete();
      unannounced[voq].delete();
      schedulable[voq] = 0;
      ann_barred[voq]  = 1'b1;
    end
    for (int vc = 0; vc < VCS; vc++) begin
      occupied[vc] = 0;
    end
    waiting.delete();
    record_due.delete();
    current = null;
  endfunction

  task automatic run_cycles(longint count);
    repeat (count) begin
      @(negedge clk);
      step();
    end
  endtask

  task automatic start(string name);
    $display("test %s", name);
    rst_n       = 1'b0;
    ib_cell     = '0;
    ib_pkt      = '0;
    deq         = '0;
    crd_enable  = 1'b0;
    cfg         = '0;
    cfg.port_en = '1;
    for (int cls = 0; cls < CFG.classes; cls++) begin
      cfg.ibuf_alpha[cls] = GR_ALPHA_ONE;
    end
    crd_release = '0;
    ob_fence    = '0;
    fl_cmd      = '0;
    reset_model();
    repeat (3) @(negedge clk);
    // The cycle in which reset is released is the first cycle of a slot. Credits
    // are enabled once init_done is high.
    rst_n = 1'b1;
    begin
      int waited;
      waited = 0;
      while (init_done !== 1'b1 && waited < GR_INIT_CYCLES + 8) begin
        @(negedge clk);
        waited++;
      end
      check(init_done === 1'b1 && waited <= GR_INIT_CYCLES, "init_done within the init budget");
      cycle = 1 + waited;
    end
    crd_enable      = 1'b1;
    crd_enable_prev = 1'b1;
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
    check(drops_expected.size() == 0, $sformatf(
          "%s: %0d drop records missing", name, drops_expected.size()));
    check(rx_expected.size() == 0, $sformatf(
          "%s: %0d rx_pkt records missing", name, rx_expected.size()));
    check(fl_busy === 1'b0 && fenced === 1'b0, {name, ": no flush running, nothing fenced"});
    check(
        ecc_seen[0][GR_MEM_CELL] == cell_corr_expected
            && ecc_seen[1][GR_MEM_CELL] == cell_uncorr_expected,
        $sformatf(
        "%s: cell errors %0d and %0d reported, %0d and %0d expected",
        name,
        ecc_seen[0][GR_MEM_CELL],
        ecc_seen[1][GR_MEM_CELL],
        cell_corr_expected,
        cell_uncorr_expected
        ));
    for (int voq = 0; voq < VOQS; voq++) begin
      check(unannounced[voq].size() == 0 && announced[voq].size() == 0, $sformatf(
            "%s: VOQ %0d empty at the end", name, voq));
    end
    check(u_dut.u_account.queued_q == 0 && u_dut.u_account.assembly_q == 0, {
          name, ": no cells held at the end"});
    check(int'(u_dut.u_free.free_cells) == CFG.ibuf_cells, {
          name, ": every cell back on the free list"});
    for (int vc = 0; vc < VCS; vc++) begin
      check(outstanding[vc] >= RESERVE, $sformatf("%s: reserve of VC %0d granted again", name, vc));
    end
    begin
      int total;
      total = 0;
      for (int vc = 0; vc < VCS; vc++) begin
        total += outstanding[vc];
      end
      check(total <= CFG.ibuf_cells, {name, ": credits within the buffer"});
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && u_dut.u_account.scan_read) begin
      scan_reads++;
    end
  end

  // VOQ COUNT WORDS
  // Each count update must see the word left by every update before it, also while the
  // one before is still on its way to the RAM, and each is written once, in the next
  // cycle. A VOQ's word is known from its first link into an empty VOQ on.
  localparam int unsigned VPC = CFG.vcs_per_class;

  typedef struct {
    int voq;
    bit known;
    int cells[VPC];
  } count_write_t;

  bit           count_known [VOQS];
  int           count_model [VOQS] [VPC];
  count_write_t count_writes[   $];

  always @(posedge clk) begin
    if (!rst_n) begin
      count_writes.delete();
      foreach (count_known[voq]) begin
        count_known[voq] = 1'b0;
      end
    end else begin
      bit link;
      bit dequeue;
      bit scan;
      int voq;

      // Written words
      if (u_dut.u_account.count_wr_en) begin
        check(count_writes.size() != 0, "VOQ count written without an update");
        if (count_writes.size() != 0) begin
          count_write_t expected;
          expected = count_writes.pop_front();
          check(int'(u_dut.u_account.count_wr_addr) == expected.voq, "VOQ count write address");
          if (expected.known) begin
            check(u_dut.u_account.count_wr_data.valid === 1'b1, "VOQ count word written valid");
            for (int slot = 0; slot < VPC; slot++) begin
              check(int'(u_dut.u_account.count_wr_data.cells[slot]) == expected.cells[slot],
                    $sformatf(
                    "VOQ %0d count of slot %0d written as %0d, %0d expected",
                    expected.voq,
                    slot,
                    u_dut.u_account.count_wr_data.cells[slot],
                    expected.cells[slot]
                    ));
            end
          end
        end
      end
      check(count_writes.size() == 0, "VOQ count update not written in the next cycle");

      // Updates taken
      link = u_dut.u_account.link_valid;
      dequeue = u_dut.u_account.deq_write;
      scan = u_dut.u_account.scan_clear;
      voq     = link ? int'(u_dut.u_account.link_voq)
          : dequeue ? int'(u_dut.u_account.deq2_voq) : int'(u_dut.u_account.target_voq_q);
      if (link || dequeue || scan) begin
        count_write_t update;
        if (!(link && u_dut.u_account.link_empty) && count_known[voq]) begin
          bit same;
          same = (u_dut.u_account.count_rd_ok === 1'b1);
          for (int slot = 0; slot < VPC; slot++) begin
            same &= (int'(u_dut.u_account.count_rd_data.cells[slot]) == count_model[voq][slot]);
          end
          check(same, $sformatf("VOQ %0d count word read back", voq));
        end
        cover_hits[COVER_COUNT_FORWARD] += (u_dut.u_account.forward === 1'b1);

        if (scan || (link && u_dut.u_account.link_empty)) begin
          count_known[voq] = 1'b1;
          for (int slot = 0; slot < VPC; slot++) begin
            count_model[voq][slot] = 0;
          end
        end
        if (link) begin
          count_model[voq][int'(u_dut.u_account.link_in_vc) % VPC] +=
              int'(u_dut.u_account.link_cells);
        end else if (dequeue) begin
          count_model[voq][int'(u_dut.u_account.release_in_vc) % VPC] -=
              int'(u_dut.u_account.deq_cells);
        end
        update.voq   = voq;
        update.known = count_known[voq];
        update.cells = count_model[voq];
        count_writes.push_back(update);
      end
    end
  end

  // ANNOUNCE PICK ORDER
  // A flat round robin over (port, VC) that starts one VC past the last pick. A VOQ
  // may be picked when it has a packet pending, is not fenced, and has room under the
  // announce depth with the pick still in stage 2 counted.
  int ref_ptr_port;
  int ref_ptr_vc;

  function automatic bit ann_eligible(int voq);
    int in_flight;
    in_flight = (u_dut.u_announce.stage2_q.valid && int'(u_dut.u_announce.stage2_q.voq) == voq);
    return u_dut.u_announce.pending_q[voq] && !u_dut.u_announce.fence_q[voq/VCS][voq%VCS]
        && (int'(u_dut.u_announce.announced_q[voq]) + in_flight < ANN_DEPTH);
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_ptr_port <= 0;
      ref_ptr_vc   <= 0;
    end else if (u_dut.u_announce.pick.valid) begin
      int start;
      int found;
      start = ref_ptr_port * VCS + ref_ptr_vc;
      found = -1;
      for (int step = 0; step < VOQS && found < 0; step++) begin
        if (ann_eligible((start + step) % VOQS)) begin
          found = (start + step) % VOQS;
        end
      end
      check(found >= 0 && int'(u_dut.u_announce.pick.voq) == found
            && int'(u_dut.u_announce.pick.port) == found / VCS
            && int'(u_dut.u_announce.pick.vc) == found % VCS,
            $sformatf("announce pick of VOQ %0d in round robin order (expected %0d)",
                      int'(u_dut.u_announce.pick.voq), found));
      if (found >= 0) begin
        ref_ptr_port <= (found % VCS == VCS - 1) ? (found / VCS + 1) % PORTS : found / VCS;
        ref_ptr_vc   <= (found % VCS == VCS - 1) ? 0 : found % VCS + 1;
      end
    end
  end

  // COVERAGE OF CORNER CASES
  always @(posedge clk) begin
    if (rst_n) begin
      if (u_dut.u_enq.link_q.valid && u_dut.u_deq.deq1_q.valid && u_dut.u_enq.link_q.voq == u_dut.u_deq.deq1_q.voq) begin
        cover_hits[COVER_LINK_AND_DEQ]++;
      end
      if (u_dut.u_deq.deq2_q.valid && !u_dut.deq_remain) begin
        emptied_cycle = cycle;
        emptied_voq   = int'(u_dut.u_deq.deq2_q.voq);
      end
      if (u_dut.u_enq.link_q.valid && u_dut.link_empty && int'(u_dut.u_enq.link_q.voq) == emptied_voq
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
      if (u_dut.u_enq.take_open) begin
        cover_hits[COVER_OPEN_RECORD]++;
      end
      if (u_dut.u_enq.closed_push && u_dut.slot_start) begin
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
      if (!crd_enable && u_dut.u_account.credit_count != 0) begin
        cover_hits[COVER_VOID_CREDITS]++;
      end
      if (u_dut.u_enq.own_drop && u_dut.u_enq.own_drop_cause == GR_DROP_FENCED) begin
        cover_hits[COVER_FENCED_DROP]++;
      end
      if (u_dut.u_enq.own_drop && u_dut.u_enq.rec_flushed) begin
        cover_hits[COVER_FLUSH_LINK_DROP]++;
      end
      if (u_dut.u_free.flush_valid && u_dut.u_free.first_held_q) begin
        cover_hits[COVER_FLUSH_STARTED]++;
      end
      if (u_dut.u_free.flush_valid) begin
        cover_hits[COVER_FLUSH_WALK]++;
      end
      if (u_dut.link_gap && u_dut.slot_start) begin
        cover_hits[COVER_LINK_GAP]++;
      end
      if (u_dut.tail_wait) begin
        cover_hits[COVER_TAIL_HOLD]++;
      end
      if (u_dut.u_enq.own_drop && u_dut.u_enq.own_drop_cause == GR_DROP_DISABLED) begin
        cover_hits[COVER_DISABLED_DROP]++;
      end
      if (u_dut.flush_query && !u_dut.flush_clear) begin
        cover_hits[COVER_FLUSH_FENCED_WAIT]++;
      end
    end
  end

  // One-cell packets offered every slot, with records sent without delay
  // With the scrubbers on: the link RAM's gap must not cost the rate.
  task automatic run_rate_tests();
    start("single_voq_rate");
    cfg.scrub_enable   = 1'b1;
    cfg.scrub_interval = 16'd40;
    record_delay       = 0;
    record_hold_pct    = 0;
    load_pct           = 100;
    drop_pct           = 0;
    deq_pct            = 100;
    max_cells          = 1;
    fixed_voq          = 1'b1;
    fixed_in_vc        = 0;
    generate_on        = 1'b1;
    enable_gap         = 0;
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
    cfg.scrub_enable   = 1'b1;
    cfg.scrub_interval = 16'd40;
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

  // Output disable: no new packets, no dequeues, then the flush after the drain time
  // The output is masked while one of its packets is part way out, when that comes
  // soon. A packet being presented for it is cut, and records not yet sent are held
  // back over the flush command, so those for the output reach the buffer while it
  // is masked.
  task automatic flush_output(int port);
    int wait_cycles;
    int hold_pct;
    int flush_drop_pct;
    hold_pct = record_hold_pct;
    flush_drop_pct = drop_pct;
    wait_cycles = 0;
    while (wait_cycles < 3000) begin
      bit started;
      started = 1'b0;
      for (int vc = 0; vc < VCS; vc++) begin
        int voq;
        voq = voq_of(port, vc);
        if (announced[voq].size() != 0) begin
          started |= announced[voq][0].dequeued != 0;
        end
      end
      if (started) begin
        break;
      end
      if (current == null || current.port != port) begin
        force_port = port;
      end
      run_cycles(1);
      wait_cycles++;
    end
    force_port = -1;
    deq_off[port] = 1'b1;
    port_off[port] = 1'b1;
    record_hold_pct = 100;
    if (current != null && current.port == port) begin
      if (current.presented != 0) begin
        current.drop = 1'b1;
        finish_current(cycle);
      end else begin
        current = null;
      end
    end
    // One more packet for the output, cut if its credits do not come
    wait_cycles = 0;
    while (current != null && wait_cycles < 400) begin
      run_cycles(1);
      wait_cycles++;
    end
    if (current == null && waiting.size() < RECORD_LAG) begin
      port_off[port] = 1'b0;
      force_port = port;
      wait_cycles = 0;
      while ((force_port >= 0 || current != null) && wait_cycles < 400) begin
        run_cycles(1);
        wait_cycles++;
        if (force_port < 0) begin
          generate_on = 1'b0;
        end
      end
      generate_on = 1'b1;
      port_off[port] = 1'b1;
      force_port = -1;
      if (current != null && current.presented != 0) begin
        current.drop = 1'b1;
        finish_current(cycle);
      end else begin
        current = null;
      end
    end
    run_cycles(GR_DRAIN_CYCLES);
    flush_request = port;
    cfg.port_en[port] = 1'b0;
    run_cycles(1);
    flush_masked = port;
    record_hold_pct = 0;
    run_cycles(2);
    check(fl_busy === 1'b1, "flush busy within two cycles");
    wait_cycles = 0;
    while (fl_busy === 1'b1 && wait_cycles < 4 * CFG.ibuf_cells + 200) begin
      run_cycles(1);
      wait_cycles++;
    end
    check(fl_busy === 1'b0, "flush of another output ends");
    foreach (waiting[index]) begin
      check(waiting[index].port != port,
            "records held for the flushed output sent during the flush");
    end
    flush_masked = -1;
    record_hold_pct = hold_pct;

    // A packet for the output whose record comes after the flush, while the output
    // is still disabled, must be dropped and not queued
    drop_pct = 0;
    port_off[port] = 1'b0;
    force_port = port;
    wait_cycles = 0;
    while ((force_port >= 0 || current != null) && wait_cycles < 2000) begin
      run_cycles(1);
      wait_cycles++;
      if (force_port < 0) begin
        generate_on = 1'b0;
      end
    end
    generate_on = 1'b1;
    port_off[port] = 1'b1;
    drop_pct = flush_drop_pct;
    check(current == null, "packet for the disabled output presented");
    wait_cycles = 0;
    while (wait_cycles < 2000) begin
      bit held;
      held = 1'b0;
      foreach (waiting[index]) begin
        held |= (waiting[index].port == port);
      end
      if (!held) begin
        break;
      end
      run_cycles(1);
      wait_cycles++;
    end
    run_cycles(64);
    cfg.port_en[port] = 1'b1;
    deq_off[port] = 1'b0;
    for (int vc = 0; vc < VCS; vc++) begin
      int voq;
      voq = voq_of(port, vc);
      check(!u_dut.u_announce.pending_q[voq] && u_dut.u_announce.announced_q[voq] == 0,
            "flushed VOQ left empty");
      ann_barred[voq] = 1'b0;
    end
    port_off[port] = 1'b0;
  endtask

  // Own port disable: link down, records held back, then the reinit
  task automatic reinit_own();
    int wait_cycles;
    int hold_pct;
    hold_pct = record_hold_pct;
    record_hold_pct = 100;
    run_cycles(40);
    input_off = 1'b1;
    run_cycles(GR_DRAIN_CYCLES + 40);
    cover_hits[COVER_REINIT_QUEUED] += (u_dut.u_account.queued_q != 0);
    cover_hits[COVER_REINIT_ASSEMBLY] += (u_dut.u_account.assembly_q != 0);
    flush_request = int'(PORT_INDEX);
    run_cycles(1);
    run_cycles(2);
    check(fl_busy === 1'b1, "reinit busy within two cycles");
    wait_cycles = 0;
    while (fl_busy === 1'b1 && wait_cycles < 2 * CFG.ibuf_cells + 200) begin
      run_cycles(1);
      wait_cycles++;
    end
    check(fl_busy === 1'b0, "reinit ends");
    check(int'(u_dut.u_free.free_cells) == CFG.ibuf_cells, "reinit: every cell on the free list");
    check(int'(u_dut.u_account.free_count) == CFG.ibuf_cells,
          "reinit: every cell free for credits");
    check(
        u_dut.u_account.queued_q == 0 && u_dut.u_account.assembly_q == 0 && u_dut.u_account.occupied_count == 0,
        "reinit: nothing held");
    for (int voq = 0; voq < VOQS; voq++) begin
      ann_barred[voq] = 1'b0;
    end
    record_hold_pct = hold_pct;
    input_off = 1'b0;
  endtask

  // Random traffic with every packet length allowed and no credit enable falls
  task automatic set_traffic(int load, int drop, int cut, int dequeue, int span);
    load_pct    = load;
    drop_pct    = drop;
    cut_pct     = cut;
    deq_pct     = dequeue;
    max_cells   = MAX_CELLS;
    voq_span    = span;
    generate_on = 1'b1;
    enable_gap  = 0;
  endtask

  // Fences on outputs in use, changed while no record is on its way
  task automatic run_fence_test();
    start("fenced_outputs");
    set_traffic(70, 10, 40, 70, 24);
    for (int round = 0; round < 6; round++) begin
      run_cycles(random_cycles / 16);
      generate_on = 1'b0;
      while (current != null || waiting.size() != 0) begin
        run_cycles(1);
      end
      run_cycles(20);
      ob_fence = '0;
      for (int index = 0; index < 6; index++) begin
        int voq;
        voq = ($urandom_range(voq_span - 1) * 37) % VOQS;
        ob_fence[voq/VCS][voq%VCS] = 1'b1;
      end
      generate_on = 1'b1;
    end
    ob_fence = '0;
    drain("fenced_outputs");
  endtask

  // MEMORY ERRORS
  // A cell's buffer address is found from its data in the cell RAM, then bits of the
  // stored cell or link word at that address are flipped.
  function automatic int find_cell(logic [CELL_BITS-1:0] data);
    for (int addr = 0; addr < CFG.ibuf_cells; addr++) begin
      if (u_dut.u_cell_ram.u_mem.mem[addr][CELL_BITS-1:0] === data) begin
        return addr;
      end
    end
    return -1;
  endfunction

  function automatic void flip_cell(int addr, int count);
    int width;
    int first_bit;
    width = $bits(u_dut.u_cell_ram.u_mem.mem[0]);
    first_bit = $urandom_range(width - 1);
    u_dut.u_cell_ram.u_mem.mem[addr][first_bit] = !u_dut.u_cell_ram.u_mem.mem[addr][first_bit];
    if (count == 2) begin
      int second_bit;
      second_bit = (first_bit + 1 + $urandom_range(width - 2)) % width;
      u_dut.u_cell_ram.u_mem.mem[addr][second_bit] = !u_dut.u_cell_ram.u_mem.mem[addr][second_bit];
    end
  endfunction

  function automatic void flip_link(int addr, int count);
    int width;
    int first_bit;
    width = $bits(u_dut.u_link_ram.u_mem.mem[0]);
    first_bit = $urandom_range(width - 1);
    u_dut.u_link_ram.u_mem.mem[addr][first_bit] = !u_dut.u_link_ram.u_mem.mem[addr][first_bit];
    if (count == 2) begin
      int second_bit;
      second_bit = (first_bit + 1 + $urandom_range(width - 2)) % width;
      u_dut.u_link_ram.u_mem.mem[addr][second_bit] = !u_dut.u_link_ram.u_mem.mem[addr][second_bit];
    end
  endfunction

  // Inverts a random bit of a RAM word and the bit above it, wrapping at the top, so
  // that the word can not be corrected.
  function automatic logic [FLIP_WORD_MAX-1:0] flip_adjacent(logic [FLIP_WORD_MAX-1:0] word,
                                                             int width);
    int first_bit;
    if (width > FLIP_WORD_MAX) begin
      $fatal(1, "flip_adjacent: a %0d-bit word is wider than %0d bits", width, FLIP_WORD_MAX);
    end
    first_bit = $urandom_range(width - 1);
    word[first_bit] = !word[first_bit];
    word[(first_bit+1)%width] = !word[(first_bit+1)%width];
    return word;
  endfunction

  function automatic void default_cfg();
    cfg = '0;
    cfg.port_en = '1;
    for (int cls = 0; cls < CFG.classes; cls++) begin
      cfg.ibuf_alpha[cls] = GR_ALPHA_ONE;
    end
  endfunction

  // Single and double flips in queued cells, single flips in their link words
  task automatic run_cell_error_test();
    int flips;
    start("cell_errors");
    cfg.scrub_enable   = 1'b1;
    cfg.scrub_interval = 16'd2;
    set_traffic(70, 10, 40, 50, 12);
    link_flips = 0;
    flips      = 0;
    for (int round = 0; round < 200; round++) begin
      int voq;
      run_cycles(40);
      voq = ($urandom_range(voq_span - 1) * 37) % VOQS;
      if (announced[voq].size() != 0 || unannounced[voq].size() != 0) begin
        packet_c packet;
        int index;
        int addr;
        packet = (unannounced[voq].size() != 0) ? unannounced[voq][0] : announced[voq][0];
        index  = $urandom_range(packet.cells - 1, packet.dequeued);
        if (index < packet.cells && packet.flips[index] == 0) begin
          addr = find_cell(packet.data[index]);
          if (addr >= 0) begin
            packet.flips[index] = 1 + (round % 2);
            flip_cell(addr, packet.flips[index]);
            flips++;
            if (round % 3 == 0) begin
              flip_link(addr, 1);
              link_flips++;
            end
          end
        end
      end
    end
    drain("cell_errors");
    $display(
        "cell errors: %0d cell words and %0d link words flipped, reported %0d/%0d cell and %0d/%0d pointer (corrected/lost)",
        flips, link_flips, ecc_seen[0][GR_MEM_CELL], ecc_seen[1][GR_MEM_CELL],
        ecc_seen[0][GR_MEM_PTR], ecc_seen[1][GR_MEM_PTR]);
    check(flips > 20 && link_flips > 5, "cell_errors: enough words flipped");
    check(ecc_seen[1][GR_MEM_PTR] == 0 && ecc_seen[0][GR_MEM_PTR] != 0,
          "cell_errors: link words corrected, none lost");
    default_cfg();
  endtask

  // Stops new packets, waits until every packet has left, and checks the cells each VC
  // has out of use. A VC with cells out of use holds no cell and keeps its reserve.
  task automatic check_out_of_use(string name, int stuck[VCS]);
    int wait_cycles;
    int stuck_total;
    generate_on = 1'b0;
    wait_cycles = 0;
    while (wait_cycles < 20000) begin
      bit busy;
      busy = (current != null) || (waiting.size() != 0) || (expected.size() != 0);
      for (int voq = 0; voq < VOQS; voq++) begin
        busy |= (unannounced[voq].size() != 0) || (announced[voq].size() != 0);
      end
      if (!busy) begin
        break;
      end
      run_cycles(1);
      wait_cycles++;
    end
    run_cycles(2 * VOQS + 200);

    // A VOQ already handed out is not read again while nothing writes its word.
    scan_reads = 0;
    run_cycles(2 * VOQS);
    check(scan_reads == 0, $sformatf(
          "%s: %0d VOQ count reads by the scan after the cells left use", name, scan_reads));

    stuck_total = 0;
    for (int vc = 0; vc < VCS; vc++) begin
      check(out_of_use_seen[vc] == stuck[vc], $sformatf(
            "%s: %0d cells of VC %0d out of use, %0d expected",
            name,
            out_of_use_seen[vc],
            vc,
            stuck[vc]
            ));
      occupied[vc] -= stuck[vc];
      stuck_total += stuck[vc];
      if (stuck[vc] != 0) begin
        check(int'(u_dut.u_account.u_credit.occupied_q[vc]) == 0 && outstanding[vc] >= RESERVE,
              $sformatf(
              "%s: VC %0d holds %0d cells and %0d credits after its cells left use",
              name,
              vc,
              u_dut.u_account.u_credit.occupied_q[vc],
              outstanding[vc]
              ));
      end
    end
    check(int'(u_dut.u_account.out_of_use_q) == stuck_total && stuck_total > 0, $sformatf(
          "%s: %0d cells out of use, %0d expected", name, u_dut.u_account.out_of_use_q, stuck_total
          ));
    $display("%s: %0d cells out of use", name, stuck_total);
    generate_on = 1'b1;
  endtask

  // A flush of the own port would be a reinit, so a test that flushes moves to port 0
  // when it picks the own port.
  function automatic int pick_port(bit flush_fenced);
    int port;
    port = $urandom_range(PORTS - 1);
    if (flush_fenced && port == int'(PORT_INDEX)) begin
      port = 0;
    end
    return port;
  endfunction

  // New packets and dequeues stop on the port while the others keep running.
  task automatic hold_port(int port);
    gen_off[port] = 1'b1;
    deq_off[port] = 1'b1;
    run_cycles(300);
  endtask

  task automatic release_port(int port, string name);
    gen_off[port] = 1'b0;
    deq_off[port] = 1'b0;
    run_cycles(random_cycles / 16);
    drain(name);
  endtask

  // The next new packet goes to the port and output VC given, with the cell count given
  // unless it is 0.
  task automatic force_packet(int port, int vc, int cells, int limit);
    int wait_cycles;
    force_port  = port;
    force_vc    = vc;
    force_cells = cells;
    wait_cycles = 0;
    while ((force_port >= 0 || current != null) && wait_cycles < limit) begin
      run_cycles(1);
      wait_cycles++;
    end
  endtask

  task automatic wait_announced(int voq, int count, int limit);
    int wait_cycles;
    wait_cycles = 0;
    while (announced[voq].size() < count && wait_cycles < limit) begin
      run_cycles(1);
      wait_cycles++;
    end
  endtask

  // Flush of an output, with the records for it masked
  task automatic start_flush(int port);
    flush_counted_seen = 0;
    flush_request      = port;
    run_cycles(1);
    flush_masked = port;
    run_cycles(2);
  endtask

  task automatic finish_flush();
    int wait_cycles;
    wait_cycles = 0;
    while (fl_busy === 1'b1 && wait_cycles < 4 * CFG.ibuf_cells + 2 * VOQS + 200) begin
      run_cycles(1);
      wait_cycles++;
    end
    flush_masked = -1;
    run_cycles(2);
  endtask

  // Two packets of three and four cells wait announced in a VOQ of a port other than the
  // own one, with new packets and dequeues stopped on that port. Both handles stay null
  // if they are not announced.
  task automatic queue_two_packets(string name, bit random_vc, output int port, output int voq,
                                   output packet_c first, output packet_c second);
    start(name);
    set_traffic(50, 0, 0, 60, 12);
    port = $urandom_range(PORTS - 2);
    voq  = voq_of(port, random_vc ? $urandom_range(VCS - 1) : 0);
    hold_port(port);
    for (int index = 0; index < 2; index++) begin
      force_packet(port, voq % VCS, 3 + index, 4000);
    end
    wait_announced(voq, 2, 2000);
    check(announced[voq].size() == 2, {name, ": two packets announced"});
    first  = null;
    second = null;
    if (announced[voq].size() == 2) begin
      first  = announced[voq][0];
      second = announced[voq][1];
    end
  endtask

  // A flush walk stopped at a lost link word frees the first cells of the head packet.
  // The rest of it and the packet behind go out of use.
  task automatic check_stopped_walk(string name, packet_c first, packet_c second, int freed);
    int stuck[VCS];
    check(flush_counted_seen == 1 && ecc_seen[1][GR_MEM_PTR] == 1, $sformatf(
          "%s: the flush waited %0d times for its stopped walk, %0d lost words",
          name,
          flush_counted_seen,
          ecc_seen[1][GR_MEM_PTR]
          ));
    occupied[first.in_vc] -= freed;
    stuck = '{default: 0};
    stuck[first.in_vc] += first.cells - freed;
    stuck[second.in_vc] += second.cells;
    check_out_of_use(name, stuck);
    reinit_own();
  endtask

  // A link word lost in the middle of a long packet: the packet ends as filler, the
  // VOQ is fenced and later packets for it are dropped. A reinit clears it. With
  // flush_fenced the output is flushed as soon as the VOQ is fenced instead, and the
  // flush must wait until the VOQ's cells are out of use before it clears the fence.
  task automatic run_pointer_error_test(bit flush_fenced);
    string   name;
    int      port;
    int      wait_cycles;
    int      voq;
    int      addr;
    int      stuck       [VCS];
    packet_c target;
    packet_c behind      [  2];
    name = flush_fenced ? "pointer_error_flush" : "pointer_error";
    start(name);
    cfg.scrub_enable   = 1'b1;
    cfg.scrub_interval = 16'd2;
    set_traffic(50, 0, cut_pct, 60, 12);
    port = pick_port(flush_fenced);
    hold_port(port);
    force_port  = port;
    force_cells = MAX_CELLS;
    wait_cycles = 0;
    while (force_port >= 0 && wait_cycles < 2000) begin
      run_cycles(1);
      wait_cycles++;
    end
    target = current;
    check(target != null && target.port == port && target.cells == MAX_CELLS,
          "pointer_error: long packet started");
    if (target == null) begin
      return;
    end
    voq = voq_of(target.port, target.vc);
    // Two short packets behind it, announced before the error
    for (int index = 0; index < 2; index++) begin
      force_packet(port, target.vc, 1 + index * 2, 2000);
    end
    wait_announced(voq, 3, 4000);
    check(announced[voq].size() == 3 && announced[voq][0] == target,
          "pointer_error: long packet announced with two behind it");
    if (announced[voq].size() == 3) begin
      behind[0] = announced[voq][1];
      behind[1] = announced[voq][2];
    end
    deq_off[port] = 1'b0;
    wait_cycles   = 0;
    while (target.dequeued < 1 + MAX_CELLS / 4 && wait_cycles < 4000) begin
      run_cycles(1);
      wait_cycles++;
    end
    deq_off[port] = 1'b1;
    run_cycles(GR_DEQ_LAT + 4);
    addr = find_cell(target.data[target.dequeued]);
    check(addr >= 0, "pointer_error: head cell found");
    if (addr >= 0) begin
      flip_link(addr, 2);
      target.break_at = target.dequeued;
    end
    deq_off[port] = 1'b0;
    wait_cycles   = 0;
    while (announced[voq].size() != 0 && !(flush_fenced && voq_fenced[voq])
           && wait_cycles < 4000) begin
      run_cycles(1);
      wait_cycles++;
    end
    if (flush_fenced) begin
      deq_off[port] = 1'b1;
      run_cycles(GR_DEQ_LAT + 4);
      check(fenced === 1'b1 && voq_fenced[voq], "pointer_error_flush: VOQ fenced");
      start_flush(port);
      finish_flush();
      check(fl_busy === 1'b0 && fenced === 1'b0,
            "pointer_error_flush: flush ends and clears the fence");
      check(flush_counted_seen == 1, $sformatf(
            "pointer_error_flush: the flush waited for the fenced VOQ %0d times", flush_counted_seen
            ));
    end else begin
      run_cycles(GR_DEQ_LAT + 4);
      check(announced[voq].size() == 0, "pointer_error: announced packets all sent");
      check(fenced === 1'b1 && voq_fenced[voq], "pointer_error: VOQ fenced");
    end
    check(ecc_seen[1][GR_MEM_PTR] != 0, "pointer_error: lost link word reported");
    cover_hits[COVER_FILLER] += (target.dequeued == target.cells && target.break_at >= 0);
    $display("pointer error: link of cell %0d of %0d lost, %0d pointer errors reported",
             target.break_at, target.cells, ecc_seen[1][GR_MEM_PTR]);

    // Later packets for the fenced VOQ are dropped at link time.
    for (int index = 0; index < (flush_fenced ? 0 : 3); index++) begin
      force_packet(port, target.vc, 0, 2000);
    end
    run_cycles(200);

    // Once its packets have gone, the fenced VOQ's cells leave the held counts of their
    // arrival VCs: the first cell of the broken packet, which holds its descriptor, the
    // cells after the lost link and both packets behind. The VCs keep their reserves.
    stuck = '{default: 0};
    if (target.break_at >= 0 && behind[1] != null) begin
      stuck[target.in_vc] += target.cells - target.break_at;
      stuck[behind[0].in_vc] += behind[0].cells;
      stuck[behind[1].in_vc] += behind[1].cells;
      // The model let the first cell go when it left.
      occupied[target.in_vc] += 1;
    end
    check_out_of_use(name, stuck);
    reinit_own();
    check(fenced === 1'b0, {name, ": reinit clears the fence"});
    release_port(port, name);
    default_cfg();
  endtask

  // A tail word lost under the announce pick of a VOQ held at the announce depth with
  // one more packet pending. The VOQ is fenced from the announce side, so the announced
  // packets still leave from the RAM, and the pending one keeps its cells for good.
  task automatic run_tail_error_test(bit flush_fenced);
    string   name;
    int      port;
    int      voq;
    int      wait_cycles;
    int      stuck       [VCS];
    packet_c pending;
    packet_c behind      [  $];
    name = flush_fenced ? "tail_error_flush" : "tail_error";
    start(name);
    set_traffic(50, 0, 0, 60, 12);
    port = pick_port(flush_fenced);
    voq  = voq_of(port, $urandom_range(VCS - 1));
    hold_port(port);
    for (int index = 0; index <= ANN_DEPTH; index++) begin
      force_packet(port, voq % VCS, 1 + index, 4000);
    end
    // The pending packet must be linked before its tail word is spoiled.
    wait_cycles = 0;
    while (u_dut.u_announce.pending_q[voq] !== 1'b1 && wait_cycles < 2000) begin
      run_cycles(1);
      wait_cycles++;
    end
    run_cycles(4);
    check(announced[voq].size() == ANN_DEPTH && unannounced[voq].size() == 1, {
          name, ": VOQ at the announce depth with one packet pending"});
    if (unannounced[voq].size() != 1) begin
      return;
    end
    pending = unannounced[voq][0];
    u_dut.u_enq.u_tail_ram.u_mem.mem[voq] = flip_adjacent(
        u_dut.u_enq.u_tail_ram.u_mem.mem[voq], $bits(u_dut.u_enq.u_tail_ram.u_mem.mem[0]));

    // The announced packets leave from the RAM, and the pick after the first one finds
    // the tail lost. With flush_fenced the output is flushed while the other two are
    // still announced, so only the flush can have the VOQ's cells counted.
    deq_off[port] = 1'b0;
    wait_cycles = 0;
    while (announced[voq].size() > (flush_fenced ? ANN_DEPTH - 1 : 0) && wait_cycles < 4000) begin
      run_cycles(1);
      wait_cycles++;
    end
    if (flush_fenced) begin
      deq_off[port] = 1'b1;
      wait_cycles   = 0;
      while (fenced !== 1'b1 && wait_cycles < 400) begin
        run_cycles(1);
        wait_cycles++;
      end
      run_cycles(GR_DEQ_LAT + 20);
      check(
          fenced === 1'b1 && ecc_seen[1][GR_MEM_PTR] == 1 && announced[voq].size() == ANN_DEPTH - 1,
          "tail_error_flush: VOQ fenced with two packets still announced");
      foreach (announced[voq][index]) begin
        behind.push_back(announced[voq][index]);
      end
      voq_fenced[voq] = 1'b1;
      start_flush(port);
      finish_flush();
      check(fl_busy === 1'b0 && fenced === 1'b0,
            "tail_error_flush: flush ends and clears the fence");
      check(flush_counted_seen == 1, $sformatf(
            "tail_error_flush: the flush waited for the fenced VOQ %0d times", flush_counted_seen));
    end else begin
      run_cycles(GR_DEQ_LAT + 20);
      check(announced[voq].size() == 0 && unannounced[voq].size() == 1,
            "tail_error: announced packets sent, the pending one kept");
      check(fenced === 1'b1 && ecc_seen[1][GR_MEM_PTR] == 1,
            "tail_error: VOQ fenced and the lost tail reported once");
      unannounced[voq].delete();
    end
    stuck = '{default: 0};
    stuck[pending.in_vc] += pending.cells;
    foreach (behind[index]) begin
      stuck[behind[index].in_vc] += behind[index].cells;
    end
    check_out_of_use(name, stuck);
    reinit_own();
    check(fenced === 1'b0, {name, ": reinit clears the fence"});
    release_port(port, name);
  endtask

  // A flush walk stopped by a lost link word: the walk frees the cells up to the lost
  // word, the VOQ gives no FLUSH record, and the cells it did not reach go out of use.
  task automatic run_flush_walk_error_test();
    int      port;
    int      voq;
    int      addr;
    packet_c first;
    packet_c second;
    queue_two_packets("flush_walk_error", 1'b1, port, voq, first, second);
    if (first == null) begin
      return;
    end
    addr = find_cell(first.data[1]);
    check(addr >= 0, "flush_walk_error: second cell found");
    if (addr < 0) begin
      return;
    end
    flip_link(addr, 2);

    // The walk frees the first two cells and stops at the lost link of the second.
    // The model takes no record for the VOQ, as for a fenced one.
    voq_fenced[voq] = 1'b1;
    start_flush(port);
    finish_flush();
    check(fl_busy === 1'b0 && fenced === 1'b0, "flush_walk_error: flush ends with nothing fenced");
    check_stopped_walk("flush_walk_error", first, second, 2);
    release_port(port, "flush_walk_error");
  endtask

  // A flush walk held at a lost link word: the link of a VOQ's head cell is lost, and
  // dropped packets on the drop walk take the free list push slots while the flush walk
  // stands on that cell. The lost word must be reported once however long the walk
  // waits, and only the head cell is freed.
  task automatic run_flush_wait_error_test();
    int      port;
    int      voq;
    int      wait_cycles;
    int      addr;
    int      held_slots;
    int      dropped_waiting;
    packet_c first;
    packet_c second;
    queue_two_packets("flush_wait_error", 1'b0, port, voq, first, second);
    if (first == null) begin
      return;
    end

    // Full-length dropped packets wait for their records
    drop_pct    = 100;
    generate_on = 1'b0;
    wait_cycles = 0;
    while ((current != null || waiting.size() != 0) && wait_cycles < 4000) begin
      run_cycles(1);
      wait_cycles++;
    end
    generate_on     = 1'b1;
    record_hold_pct = 100;
    dropped_waiting = 0;
    wait_cycles     = 0;
    while (dropped_waiting < RECORD_LAG && wait_cycles < 4000) begin
      if (current == null) begin
        force_port  = (port + 1) % (PORTS - 1);
        force_vc    = VCS - 1;
        force_cells = MAX_CELLS;
      end
      run_cycles(1);
      wait_cycles++;
      dropped_waiting = 0;
      foreach (waiting[index]) begin
        dropped_waiting += waiting[index].drop;
      end
    end
    generate_on = 1'b0;
    force_port  = -1;
    force_cells = 0;
    deq_pct     = 0;
    run_cycles(4);
    check(dropped_waiting != 0, "flush_wait_error: dropped packets wait for their records");
    addr = find_cell(first.data[0]);
    check(addr >= 0, "flush_wait_error: head cell found");
    if (addr < 0) begin
      record_hold_pct = 0;
      return;
    end
    flip_link(addr, 2);

    // The records go while the flush settles, so the drop walk runs while the flush
    // walk stands on the head cell. They are released when start_flush returns, not
    // on a compare with FLUSH_SETTLE, because Verilator 5.052 compiles a state name
    // of the free list read through the hierarchy as the value of FLUSH_IDLE.
    voq_fenced[voq] = 1'b1;
    start_flush(port);
    check(fl_busy === 1'b1 && !u_dut.u_free.link_read_q && !u_dut.u_free.link_held_q,
          "flush_wait_error: the walk reads no link before the records go");
    record_hold_pct = 0;
    held_slots      = 0;
    wait_cycles     = 0;
    while (fl_busy === 1'b1 && wait_cycles < 4 * CFG.ibuf_cells + 2 * VOQS + 200) begin
      run_cycles(1);
      wait_cycles++;
      // The walk has the head cell's link word in its push cycle and another push
      // takes the slot. Every term is a register or decoded from registers, so the
      // inputs driven in this time step cannot reach it.
      if (!u_dut.slot_start && !u_dut.u_free.flush_ready && !u_dut.u_free.flush_valid
          && (u_dut.u_free.link_read_q || u_dut.u_free.link_held_q)
          && int'(u_dut.u_free.flush_cell_q) == addr) begin
        held_slots++;
      end
    end
    flush_masked    = -1;
    record_hold_pct = 0;
    run_cycles(2);
    check(fl_busy === 1'b0 && fenced === 1'b0, "flush_wait_error: flush ends with nothing fenced");
    check(held_slots != 0, "flush_wait_error: the walk waited for a push slot on the lost word");
    deq_pct = 60;
    check_stopped_walk("flush_wait_error", first, second, 1);
    drop_pct = 0;
    release_port(port, "flush_wait_error");
  endtask

  // An arrival log entry lost under a dropped packet whose record waits: the cell is
  // never freed and goes out of use on the packet's arrival VC.
  task automatic run_log_error_test();
    localparam int LOG_DEPTH = 8 * CFG.max_pkt_cells;
    int      wait_cycles;
    int      addr;
    int      entry;
    int      stuck       [VCS];
    packet_c victim;
    start("log_error");
    set_traffic(70, 10, 0, 60, 24);
    run_cycles(400);

    // Hold the records until a dropped packet with all its cells written waits. From
    // here on every new packet is dropped.
    drop_pct        = 100;
    record_hold_pct = 100;
    victim          = null;
    wait_cycles     = 0;
    while (victim == null && wait_cycles < 4000) begin
      run_cycles(1);
      wait_cycles++;
      foreach (waiting[index]) begin
        if (victim == null && waiting[index].drop && waiting[index].presented != 0) begin
          victim = waiting[index];
        end
      end
    end
    generate_on = 1'b0;
    run_cycles(4);
    check(victim != null, "log_error: a dropped packet waits for its record");
    if (victim == null) begin
      record_hold_pct = 0;
      return;
    end
    addr  = find_cell(victim.data[0]);
    entry = -1;
    for (int index = 0; index < LOG_DEPTH; index++) begin
      int position;
      position = (int'(u_dut.u_free.log_record_ptr_q) + index) % LOG_DEPTH;
      if (entry < 0 && addr >= 0
          && (int'(u_dut.u_free.log_wr_ptr_q) - int'(u_dut.u_free.log_record_ptr_q)
              + 2 * LOG_DEPTH) % (2 * LOG_DEPTH) > index
          && int'(u_dut.u_free.u_log_ram.u_mem.mem[position][$clog2(
              CFG.ibuf_cells
          )-1:0]) == addr) begin
        entry = position;
      end
    end
    check(entry >= 0, "log_error: the log entry of the dropped cell found");
    if (entry >= 0) begin
      u_dut.u_free.u_log_ram.u_mem.mem[entry] = flip_adjacent(
          u_dut.u_free.u_log_ram.u_mem.mem[entry], $bits(u_dut.u_free.u_log_ram.u_mem.mem[0]));
    end
    record_hold_pct = 0;
    stuck = '{default: 0};
    stuck[victim.in_vc] = 1;
    // The model let every cell of the dropped packet go with its record.
    occupied[victim.in_vc] += 1;
    check_out_of_use("log_error", stuck);
    check(ecc_seen[1][GR_MEM_PTR] == 1, "log_error: the lost log entry reported once");
    reinit_own();
    run_cycles(random_cycles / 16);
    drain("log_error");
  endtask

  // A free list entry lost once the bump allocator is used up: the cell leaves use and
  // the free count, traffic goes on, and a reinit brings the cell back.
  task automatic run_free_error_test();
    int wait_cycles;
    int entry;
    int lost_before;
    start("free_list_error");
    set_traffic(70, 5, 40, 60, 24);
    wait_cycles = 0;
    while ((int'(u_dut.u_free.bump_q) != CFG.ibuf_cells || u_dut.u_free.list_count_q < 4)
           && wait_cycles < 40 * CFG.ibuf_cells) begin
      run_cycles(1);
      wait_cycles++;
    end
    check(int'(u_dut.u_free.bump_q) == CFG.ibuf_cells, "free_list_error: every cell used once");
    entry = int'(u_dut.u_free.list_rd_ptr_q);
    u_dut.u_free.u_list_ram.u_mem.mem[entry] = flip_adjacent(
        u_dut.u_free.u_list_ram.u_mem.mem[entry], $bits(u_dut.u_free.u_list_ram.u_mem.mem[0]));
    lost_before = lost_free_seen;
    wait_cycles = 0;
    while (lost_free_seen == lost_before && wait_cycles < 40 * CFG.ibuf_cells) begin
      run_cycles(1);
      wait_cycles++;
    end
    run_cycles(random_cycles / 16);
    check(lost_free_seen == lost_before + 1, $sformatf(
          "free_list_error: %0d free list entries lost, one expected", lost_free_seen - lost_before
          ));
    check(int'(u_dut.u_account.out_of_use_q) == 1, $sformatf(
          "free_list_error: %0d cells out of use, one expected", u_dut.u_account.out_of_use_q));
    check(ecc_seen[1][GR_MEM_PTR] == 1, "free_list_error: lost entry reported once");
    reinit_own();
    run_cycles(random_cycles / 16);
    drain("free_list_error");
  endtask

  // One packet of the given cells on arrival VC vc, to output 0 on the same VC
  task automatic send_packet(int vc, int cells);
    int wait_cycles;
    force_port  = 0;
    force_vc    = vc;
    force_cells = cells;
    fixed_in_vc = vc;
    load_pct    = 100;
    generate_on = 1'b1;
    wait_cycles = 0;
    while (force_port >= 0 && wait_cycles < 1000) begin
      run_cycles(1);
      wait_cycles++;
    end
    generate_on = 1'b0;
    while (current != null && wait_cycles < 1000) begin
      run_cycles(1);
      wait_cycles++;
    end
    check(force_port < 0 && current == null, $sformatf(
          "send_packet: %0d cells on VC %0d sent", cells, vc));
    fixed_in_vc = -1;
  endtask

  // A free list entry lost while every free cell is promised leaves the sender one
  // credit more than there are free cells. The sender then spends every credit with
  // no dequeue, so its last cell finds no free cell.
  task automatic run_no_address_test();
    int wait_cycles;
    int idle_cycles;
    int held;
    int promised;
    int unpromised;
    int flips;
    int lost_before;
    int first_vc;
    int budget[VCS];
    int budget_total;
    start("no_address");
    for (int cls = 0; cls < CFG.classes; cls++) begin
      cfg.ibuf_alpha[cls] = '1;
    end
    // Single cells only, because a packet stopped part way still holds its first cell
    set_traffic(70, 0, 0, 60, 24);
    max_cells   = 1;
    wait_cycles = 0;
    while (int'(u_dut.u_free.bump_q) != CFG.ibuf_cells && wait_cycles < 40 * CFG.ibuf_cells) begin
      run_cycles(1);
      wait_cycles++;
    end
    check(int'(u_dut.u_free.bump_q) == CFG.ibuf_cells, "no_address: every cell used once");

    // Fill the pool with no dequeues until the sender stalls
    deq_pct     = 0;
    idle_cycles = 0;
    wait_cycles = 0;
    while (idle_cycles < 400 && wait_cycles < 40 * CFG.ibuf_cells) begin
      run_cycles(1);
      wait_cycles++;
      idle_cycles = (ib_cell.valid === 1'b1) ? 0 : idle_cycles + 1;
    end
    generate_on = 1'b0;
    if (current != null && current.presented == 0) begin
      current = null;
    end
    run_cycles(200);
    check(current == null && waiting.size() == 0 && credit_pipe.size() == 0,
          "no_address: the sender is stalled with every record and credit delivered");

    // Lose as many list entries as there are unpromised free cells, and one more
    held     = 0;
    promised = 0;
    for (int vc = 0; vc < VCS; vc++) begin
      held += occupied[vc];
      promised += outstanding[vc];
    end
    unpromised = int'(u_dut.u_account.u_credit.free_q);
    check(u_dut.u_account.debt_count == 0 && held + promised + unpromised == CFG.ibuf_cells,
          $sformatf("no_address: %0d held, %0d promised and %0d free cells, %0d in the buffer",
                    held, promised, unpromised, CFG.ibuf_cells));
    flips = unpromised + 1;
    check(int'(u_dut.u_free.list_count_q) > flips, "no_address: the free list holds the entries");
    for (int index = 0; index < flips; index++) begin
      int entry;
      entry = (int'(u_dut.u_free.list_rd_ptr_q) + index) % CFG.ibuf_cells;
      u_dut.u_free.u_list_ram.u_mem.mem[entry] = flip_adjacent(
          u_dut.u_free.u_list_ram.u_mem.mem[entry], $bits(u_dut.u_free.u_list_ram.u_mem.mem[0]));
    end
    model_free = CFG.ibuf_cells - held - flips;

    // One cell reads the lost entries, and the last loss finds no free cell to take
    first_vc = -1;
    for (int vc = VCS - 1; vc >= 0; vc--) begin
      if (usable[vc] > 0) begin
        first_vc = vc;
      end
    end
    check(first_vc >= 0, "no_address: the sender holds credits");
    if (first_vc < 0) begin
      return;
    end
    lost_before = lost_free_seen;
    send_packet(first_vc, 1);
    run_cycles(2 * flips + 40);
    check(lost_free_seen == lost_before + flips, $sformatf(
          "no_address: %0d free list entries lost, %0d expected", lost_free_seen - lost_before,
          flips));
    check(u_dut.u_account.debt_count == 1, $sformatf(
          "no_address: %0d lost cells owed, one expected", u_dut.u_account.debt_count));

    // Spend every credit the sender holds
    budget_total = 0;
    for (int vc = 0; vc < VCS; vc++) begin
      budget[vc] = usable[vc];
      budget_total += budget[vc];
    end
    check(budget_total == model_free + 1, $sformatf(
          "no_address: the sender holds %0d credits for %0d free cells", budget_total,
          model_free));
    for (int vc = 0; vc < VCS; vc++) begin
      while (budget[vc] > 0) begin
        int cells;
        cells = (budget[vc] < MAX_CELLS) ? budget[vc] : MAX_CELLS;
        send_packet(vc, cells);
        budget[vc] -= cells;
      end
    end
    model_free = -1;

    // Every queued cell leaves intact, and the packet without a free cell is counted
    deq_pct     = 100;
    wait_cycles = 0;
    while (wait_cycles < 20 * CFG.ibuf_cells) begin
      bit busy;
      run_cycles(1);
      wait_cycles++;
      busy = (waiting.size() != 0) || (expected.size() != 0);
      for (int voq = 0; voq < VOQS; voq++) begin
        busy |= (unannounced[voq].size() != 0) || (announced[voq].size() != 0);
      end
      if (!busy) begin
        break;
      end
    end
    run_cycles(200);
    check(no_address_packets == 1, $sformatf(
          "no_address: %0d packets found no free cell, one expected", no_address_packets));
    $display("no_address: the dropped packet had %0d cells", no_address_sent);
    check(drops_expected.size() == 0, "no_address: the packet without a free cell counted once");
    check(u_dut.u_account.debt_count == 0 && int'(u_dut.u_account.out_of_use_q) == flips,
          $sformatf("no_address: %0d cells out of use and %0d owed, %0d and none expected",
                    u_dut.u_account.out_of_use_q, u_dut.u_account.debt_count, flips));
    reinit_own();
    set_traffic(70, 10, 40, 60, 24);
    run_cycles(random_cycles / 16);
    drain("no_address");
  endtask

  task automatic finish_run();
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "input buffer unit test failed");
    end
    $finish;
  endtask

  // TESTS

  initial begin
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    if (!$value$plusargs("cycles=%d", random_cycles)) begin
      random_cycles = 40_000;
    end
    rate_cycles        = 4_000;
    record_delay       = 5;
    record_hold_pct    = 25;
    passed             = 0;
    failed             = 0;
    emptied_cycle      = -10;
    flush_counted_seen = 0;
    lost_free_seen     = 0;
    emptied_voq        = -1;
    for (int index = 0; index < COVER_COUNT; index++) begin
      cover_hits[index] = 0;
    end
    fixed_in_vc  = -1;
    rotate_index = 0;

    if ($test$plusargs("no_address")) begin
      run_no_address_test();
      finish_run();
    end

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

    run_fence_test();
    run_cell_error_test();
    run_pointer_error_test(1'b0);
    run_pointer_error_test(1'b1);
    run_tail_error_test(1'b0);
    run_tail_error_test(1'b1);
    run_flush_walk_error_test();
    run_flush_wait_error_test();
    run_log_error_test();
    run_free_error_test();

    // Output disables and flushes with traffic to the other outputs going on
    start("flush_outputs");
    set_traffic(80, 10, 40, 50, 24);
    for (int round = 0; round < 4; round++) begin
      int port;
      run_cycles(random_cycles / 16);
      port = (($urandom_range(voq_span - 1) * 37) % VOQS) / VCS;
      if (port == int'(PORT_INDEX)) begin
        port = 0;
      end
      flush_output(port);
    end
    drain("flush_outputs");

    // Own port disable with cells queued, in assembly and in flight
    start("reinit");
    load_pct    = 80;
    deq_pct     = 20;
    generate_on = 1'b1;
    for (int round = 0; round < 3; round++) begin
      run_cycles(random_cycles / 16);
      reinit_own();
    end
    run_cycles(random_cycles / 16);
    drain("reinit");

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

    finish_run();
  end

endmodule
