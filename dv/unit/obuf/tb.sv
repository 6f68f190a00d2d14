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
  localparam int unsigned OWN_PORT = 1;
  localparam int unsigned RESERVE = CFG.vc_reserve;
  localparam int unsigned SHARED = CELLS - VCS * RESERVE;
  localparam int unsigned ECT_BIT = 8 * gr_pkg::GR_HB_FLAGS + 5;
  localparam int unsigned CAUSES = gr_pkg::GR_DROP_CAUSES;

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
  csr_cfg_t                            cfg;
  fl_cmd_t                             fl_cmd;
  logic                                fl_busy;
  logic       [               VCS-1:0] fence;
  drop_t                               drop;
  st_pkt_t                             mark;
  ecc_evt_t                            ecc;

  gr_obuf #(
      .CFG        (CFG),
      .cell_beat_t(cell_beat_t),
      .ob_free_t  (ob_free_t),
      .ob_head_t  (ob_head_t),
      .ob_rd_t    (ob_rd_t),
      .csr_cfg_t  (csr_cfg_t),
      .drop_t     (drop_t),
      .st_pkt_t   (st_pkt_t),
      .ecc_evt_t  (ecc_evt_t),
      .fl_cmd_t   (fl_cmd_t)
  ) dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .port_index(port_t'(OWN_PORT)),
      .xb_in     (xb_in),
      .ob_free   (ob_free),
      .depth     (depth),
      .head      (head),
      .rd        (rd),
      .rd_beat   (rd_beat),
      .init_done (init_done),
      .cfg       (cfg),
      .fl_cmd    (fl_cmd),
      .fl_busy   (fl_busy),
      .fence     (fence),
      .drop      (drop),
      .mark      (mark),
      .ecc       (ecc)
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
    bit ect;
    int expect_mark;  // 1 or 0 where the occupancy makes it certain, -1 otherwise
  } packet_t;

  typedef struct {
    int                due;
    bit                beat;
    logic [BEAT_W-1:0] data;
    packet_t           pkt;
    int                cell_index;
    bit                fill;        // poisoned filler after a fence, zero data
    bit                bad;         // cell with an uncorrectable word, data not checked
  } expect_t;

  // TEST KNOBS
  int unsigned poison_percent;
  int unsigned single_percent;
  int unsigned largest_percent;
  int unsigned send_gap_max;
  int unsigned read_percent;
  int unsigned open_limit;
  int unsigned send_tries;  // random flows tried per cycle to find one with cells to send
  int unsigned ect_percent;
  bit sending;
  bit sched_rule;  // admit by VC reserve and dynamic threshold instead of total room
  bit hold_admission;  // finish open packets, start none
  bit only_vcs;  // new packets only on the VCs in vc_enable
  bit [VCS-1:0] vc_enable;
  bit [VCS-1:0] read_enable;
  bit [P-1:0] input_stopped;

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
  int reserved_vc[VCS];  // cells admitted per VC, whole packets
  int sched_count[VCS];  // the scheduler's admission count: reserved less returned
  int held_model[VCS];  // whole packets whose first cell arrived, less returned
  int stored_vc[VCS];  // cells of the VC held in the buffer, as the ECN rule counts them
  int poison_vc[VCS];  // cells of finished poisoned packets, which may or may not be held
  int drop_seen[CAUSES];
  int drop_expect[CAUSES];
  int marks_seen[CFG.classes];
  int marks_read[CFG.classes];
  int marks_certain;
  int unmarks_certain;
  int ecc_corr_seen[2];
  int ecc_uncorr_seen[2];
  int context_uncorr_seen;  // uncorrectable context and cell count words, by source
  int peak_vc_count;
  int fill_vc;  // VC whose started packet turns into filler, -1 for none
  int fill_uid;  // packet on that VC whose cells after the first are filler
  bit model_checks;  // ECN and accounting checks, off while a fence changes the counts
  bit depth_checks;
  bit [VCS-1:0] fenced_model;
  int out_of_use;  // cells lost to errors, whose returns are withheld until a reinitialization
  int charged_vc;  // VC whose admission count keeps them, -1 for any VC
  int bad_uid;  // packet whose first cell holds an uncorrectable word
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

  function automatic logic [BEAT_W-1:0] beat_data(packet_t pkt, int cell_index, bit beat);
    logic [BEAT_W-1:0] data;
    data = payload(pkt.uid, cell_index, beat);
    if ((cell_index == 0) && (beat == 1'b0)) begin
      data[ECT_BIT] = pkt.ect;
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
    pkt.ect = ($urandom_range(99) < ect_percent);
    pkt.expect_mark = 0;
    return pkt;
  endfunction

  task automatic fill_flows(int packets);
    for (int n = 0; n < packets; n++) begin
      int src;
      int vc;
      src = $urandom_range(P - 1);
      vc  = $urandom_range(VCS - 1);
      if (only_vcs) begin
        while (!vc_enable[vc]) begin
          vc = $urandom_range(VCS - 1);
        end
      end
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
  function automatic void clear_phase_counts();
    arrived_cells = 0;
    freed_cells = 0;
    drops_expected = 0;
    drops_seen = 0;
    peak_occupancy = 0;
    peak_vc_count = 0;
    marks_certain = 0;
    unmarks_certain = 0;
    for (int v = 0; v < VCS; v++) begin
      arrived_vc[v]  = 0;
      freed_vc[v]    = 0;
      reserved_vc[v] = 0;
      poison_vc[v]   = 0;
    end
    for (int c = 0; c < CAUSES; c++) begin
      drop_seen[c]   = 0;
      drop_expect[c] = 0;
    end
    for (int c = 0; c < CFG.classes; c++) begin
      marks_seen[c] = 0;
      marks_read[c] = 0;
    end
    for (int k = 0; k < 2; k++) begin
      ecc_corr_seen[k]   = 0;
      ecc_uncorr_seen[k] = 0;
    end
    context_uncorr_seen = 0;
  endfunction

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
      sched_count[v] = 0;
      held_model[v] = 0;
      stored_vc[v] = 0;
      poison_vc[v] = 0;
    end
    clear_phase_counts();
    fill_vc = -1;
    bad_uid = -1;
    model_checks = 1'b1;
    depth_checks = 1'b1;
    fenced_model = '0;
    out_of_use = 0;
    charged_vc = -1;
    input_stopped = '0;
    read_enable = '1;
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
    // reservation accounting, before this cycle's returns are applied
    for (int v = 0; v < VCS; v++) begin
      check(dut.held_count[v] == held_model[v], $sformatf(
            "held_count[%0d] %0d, model %0d", v, dut.held_count[v], held_model[v]));
      check(held_model[v] <= sched_count[v], $sformatf(
            "VC %0d holds %0d cells, more than the %0d admitted", v, held_model[v], sched_count[v]
            ));
    end

    // read data
    if ((expected.size() != 0) && (expected[0].due == cycle)) begin
      expect_t  exp_beat;
      cell_sb_t exp_sb;
      exp_beat = expected.pop_front();
      exp_sb = sideband(exp_beat.pkt, exp_beat.cell_index, 1'b0);
      exp_sb.poison = 1'b0;
      check(rd_beat.valid === 1'b1, "rd_beat missing");
      check(rd_beat.beat === exp_beat.beat, "rd_beat beat index");
      if (exp_beat.fill || exp_beat.bad) begin
        check(
            rd_beat.sb.poison === 1'b1 && rd_beat.sb.last === exp_sb.last
              && rd_beat.sb.vc === exp_sb.vc && rd_beat.sb.first === exp_sb.first,
            $sformatf(
            "poisoned sideband uid %0d cell_index %0d", exp_beat.pkt.uid, exp_beat.cell_index));
        if (exp_beat.fill) begin
          check(rd_beat.data === '0, $sformatf(
                "filler data uid %0d cell_index %0d beat %0d",
                exp_beat.pkt.uid,
                exp_beat.cell_index,
                exp_beat.beat
                ));
        end
      end else begin
        check(rd_beat.data === exp_beat.data, $sformatf(
              "rd_beat data uid %0d cell_index %0d beat %0d",
              exp_beat.pkt.uid,
              exp_beat.cell_index,
              exp_beat.beat
              ));
        exp_sb.mark = rd_beat.sb.mark;
        check(rd_beat.sb === exp_sb, $sformatf(
              "rd_beat sideband uid %0d cell_index %0d", exp_beat.pkt.uid, exp_beat.cell_index));
        if (exp_beat.cell_index != 0) begin
          check(rd_beat.sb.mark === 1'b0, "mark on a cell other than the first");
        end else if (exp_beat.pkt.expect_mark >= 0) begin
          check(rd_beat.sb.mark === 1'(exp_beat.pkt.expect_mark), $sformatf(
                "uid %0d mark %0b, model %0d",
                exp_beat.pkt.uid,
                rd_beat.sb.mark,
                exp_beat.pkt.expect_mark
                ));
        end
        if ((exp_beat.cell_index == 0) && !exp_beat.beat && (rd_beat.sb.mark === 1'b1)) begin
          marks_read[exp_beat.pkt.vc/CFG.vcs_per_class]++;
        end
      end
    end else begin
      check(rd_beat.valid === 1'b0, "unexpected rd_beat");
    end

    // returned cells
    check(!$isunknown(ob_free.valid), "ob_free valid known");
    if (ob_free.valid === 1'b1) begin
      check(ob_free.count != 0, "ob_free count nonzero");
      check(ob_free.vc < VCS, "ob_free VC in range");
      freed_cells += ob_free.count;
      last_progress = cycle;
      freed_vc[ob_free.vc] += ob_free.count;
      admitted -= ob_free.count;
      occupancy -= ob_free.count;
      sched_count[ob_free.vc] -= ob_free.count;
      held_model[ob_free.vc] -= ob_free.count;
      stored_vc[ob_free.vc] -= ob_free.count;
      check(freed_vc[ob_free.vc] <= reserved_vc[ob_free.vc], $sformatf(
            "VC %0d returned more cells than were admitted", ob_free.vc));
    end

    // drops, marks and memory errors
    check(!$isunknown({drop.valid, mark.valid, ecc, fl_busy, fence}), "status outputs known");
    if (drop.valid === 1'b1) begin
      check(
          drop.cause inside {gr_pkg::GR_DROP_POISON, gr_pkg::GR_DROP_FENCED, gr_pkg::GR_DROP_FLUSH},
          $sformatf("drop cause %0d", drop.cause));
      drop_seen[drop.cause]++;
      if (drop.cause == gr_pkg::GR_DROP_POISON) begin
        drops_seen++;
      end
    end
    if (mark.valid === 1'b1) begin
      marks_seen[mark.cls]++;
    end
    context_uncorr_seen += int'(dut.context_err[1] === 1'b1);
    context_uncorr_seen += int'(dut.packet_cells_err[1] === 1'b1);
    for (int k = 0; k < 2; k++) begin
      ecc_corr_seen[k] += ecc.corr[k];
      ecc_uncorr_seen[k] += ecc.uncorr[k];
    end

    if (rd.valid === 1'b1 && rd.vc < VCS && dut.landing[rd.vc] === 1'b1
        && dut.head_valid[rd.vc] === 1'b0) begin
      landing_starts++;
    end

    // depth lags the cell_index events by two cycles
    if (depth_checks && (occupancy_hist.size() >= 2)) begin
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
        // A fenced VC shows nothing, and the directed test drops its packets.
        if ((complete[v].size() != 0) && (fence[v] !== 1'b1)) begin
          check(cycle - complete_since[v] <= HEAD_LIMIT, $sformatf(
                "head[%0d] not shown %0d cycles after its packet completed",
                v,
                cycle - complete_since[v]
                ));
        end
      end
    end
  endtask

  // The scheduler's admission rule, written from the specification: room for a
  // largest packet within the VC's reserve, or within alpha times the free
  // shared cells for the part beyond the reserve.
  function automatic bit admit_room(int vc);
    int shared_used;
    int shared_free;
    int reserve_free;
    int part;
    int need;
    int code;
    shared_used = 0;
    for (int v = 0; v < VCS; v++) begin
      if (sched_count[v] > RESERVE) begin
        shared_used += sched_count[v] - RESERVE;
      end
    end
    shared_free  = (shared_used >= SHARED) ? 0 : SHARED - shared_used;
    reserve_free = (sched_count[vc] >= RESERVE) ? 0 : RESERVE - sched_count[vc];
    part         = (sched_count[vc] > RESERVE) ? sched_count[vc] - RESERVE : 0;
    need         = (MAX_CELLS > reserve_free) ? MAX_CELLS - reserve_free : 0;
    code         = cfg.obuf_alpha[vc/CFG.vcs_per_class];
    if (need == 0) begin
      return 1'b1;
    end
    // alpha = 2 ** (code - 3), compared in eighths
    return (need <= shared_free) && (part * 8 < (shared_free << code));
  endfunction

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
      beat.data = beat_data(pkt, cell_index, 1'b1);
      beat.sb = sideband(pkt, cell_index, 1'b1);
      beat.sb.mark = $urandom_range(1);
      beat1_due = 1'b0;
      arrived_cells++;
      last_progress = cycle;
      arrived_vc[pkt.vc]++;
      occupancy++;
      stored_vc[pkt.vc]++;
      if (cell_index == 0) begin
        held_model[pkt.vc] += pkt.cells;
      end
      if (occupancy > peak_occupancy) begin
        peak_occupancy = occupancy;
      end
      if (sched_count[pkt.vc] > peak_vc_count) begin
        peak_vc_count = sched_count[pkt.vc];
      end
      open_next[beat1_flow]++;
      if (cell_index == pkt.cells - 1) begin
        open[beat1_flow] = 1'b0;
        open_count--;
        if (fenced_model[pkt.vc]) begin
          drop_expect[gr_pkg::GR_DROP_FENCED]++;
        end else if (pkt.poison_cell >= 0) begin
          drops_expected++;
          drop_expect[gr_pkg::GR_DROP_POISON]++;
          poison_vc[pkt.vc] += pkt.cells;
        end else begin
          int high;
          int low;
          int threshold;
          // The buffer counts this VC's cells at the last cell. Poisoned
          // packets may already have left its count, so they widen the window.
          high = stored_vc[pkt.vc];
          low = high - poison_vc[pkt.vc] - out_of_use;
          threshold = cfg.ecn_threshold[pkt.vc/CFG.vcs_per_class];
          pkt.expect_mark = -1;
          if (!pkt.ect || (high <= threshold)) begin
            pkt.expect_mark = 0;
            unmarks_certain += pkt.ect;
          end else if (low > threshold) begin
            pkt.expect_mark = 1;
            marks_certain++;
          end
          if (!model_checks) begin
            pkt.expect_mark = -1;
          end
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
      for (int tries = 0; tries < send_tries; tries++) begin
        flow = $urandom_range(FLOWS - 1);
        if (open[flow] || (pending[flow].size() != 0)) begin
          break;
        end
      end
      go = open[flow] && !input_stopped[flow/VCS];
      if (!go && !input_stopped[flow/VCS] && !hold_admission && (pending[flow].size() != 0)
          && (open_count < open_limit) && (admitted + pending[flow][0].cells <= CELLS)
          && (!sched_rule || admit_room(
              pending[flow][0].vc
          ))) begin
        open_pkt[flow] = pending[flow].pop_front();
        open_next[flow] = 0;
        open[flow] = 1'b1;
        open_count++;
        admitted += open_pkt[flow].cells;
        sched_count[open_pkt[flow].vc] += open_pkt[flow].cells;
        reserved_vc[open_pkt[flow].vc] += open_pkt[flow].cells;
        check(admitted <= CELLS, "model admitted more than the buffer");
        go = 1'b1;
      end
      if (go) begin
        packet_t pkt;
        int cell_index;
        pkt = open_pkt[flow];
        cell_index = open_next[flow];
        beat.valid = 1'b1;
        beat.beat = 1'b0;
        beat.data = beat_data(pkt, cell_index, 1'b0);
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
        if (!read_enable[v]) begin
          continue;
        end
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
        exp_beat.fill = (v == fill_vc) && (reading[v].uid == fill_uid) && (read_next[v] >= 1);
        exp_beat.bad = (reading[v].uid == bad_uid) && (read_next[v] == 0);
        exp_beat.data = beat_data(reading[v], read_next[v], 1'b0);
        expected.push_back(exp_beat);
        exp_beat.due++;
        exp_beat.beat = 1'b1;
        exp_beat.data = beat_data(reading[v], read_next[v], 1'b1);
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
      $display("unreturned %0d, out of use %0d, expected beats %0d, open %0d", unreturned(),
               out_of_use, expected.size(), open_count);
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

  function automatic int unreturned();
    int total;
    total = 0;
    for (int v = 0; v < VCS; v++) begin
      total += sched_count[v];
    end
    return total;
  endfunction

  task automatic drain(string name);
    int waited;
    sending = 1'b0;
    waited  = 0;
    while (waited < DRAIN_LIMIT) begin
      bit busy;
      busy = beat1_due || (open_count != 0) || (expected.size() != 0) || (fl_busy === 1'b1);
      for (int v = 0; v < VCS; v++) begin
        busy |= (complete[v].size() != 0) || (read_left[v] != 0);
      end
      busy |= (unreturned() != out_of_use);
      if (!busy) begin
        break;
      end
      step();
      waited++;
    end
    repeat (4) step();
    check(waited < DRAIN_LIMIT, $sformatf("%s: drain timed out", name));
    for (int v = 0; v < VCS; v++) begin
      if (out_of_use == 0) begin
        check(freed_vc[v] == reserved_vc[v], $sformatf(
              "%s: VC %0d returned %0d of %0d admitted cells", name, v, freed_vc[v], reserved_vc[v]
              ));
      end
      check(held_model[v] == sched_count[v], $sformatf(
            "%s: VC %0d counts cells not arrived", name, v));
    end
    check(unreturned() == out_of_use, $sformatf(
          "%s: %0d admitted cells not returned, %0d out of use", name, unreturned(), out_of_use));
    if (charged_vc >= 0) begin
      for (int v = 0; v < VCS; v++) begin
        check(sched_count[v] == ((v == charged_vc) ? out_of_use : 0), $sformatf(
              "%s: VC %0d keeps %0d cells in its admission count", name, v, sched_count[v]));
      end
    end
    check(drops_seen == drops_expected, $sformatf(
          "%s: %0d drops, model %0d", name, drops_seen, drops_expected));
    for (int c = 0; c < CAUSES; c++) begin
      check(drop_seen[c] == drop_expect[c], $sformatf(
            "%s: %0d drops of cause %0d, model %0d", name, drop_seen[c], c, drop_expect[c]));
    end
    for (int c = 0; c < CFG.classes; c++) begin
      check(marks_seen[c] == marks_read[c], $sformatf(
            "%s: class %0d has %0d mark reports and %0d marked packets read",
            name,
            c,
            marks_seen[c],
            marks_read[c]
            ));
    end
    // Cells lost with a queue word stay in the buffer, so they still count in depth.
    if (!dut.fence_q) begin
      check(depth === 4'(quantize(out_of_use)), $sformatf(
            "%s: depth %0d when empty with %0d cells out of use", name, depth, out_of_use));
    end
    $display(
        "%s: %0d cells, %0d drops, peak occupancy %0d, peak VC count %0d, marks %0d certain, %0d certain unmarked, cycle %0d, %0d passed, %0d failed",
        name, arrived_cells, drops_expected, peak_occupancy, peak_vc_count, marks_certain,
        unmarks_certain, cycle, passed, failed);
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
    clear_phase_counts();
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

  // DIRECTED CASES
  function automatic packet_t make_packet(int src, int vc, int cells, bit ect);
    packet_t pkt;
    pkt = new_packet(src, vc);
    pkt.cells = cells;
    pkt.bytes = cells * CELL_BYTES;
    pkt.poison_cell = -1;
    pkt.ect = ect;
    return pkt;
  endfunction

  // Runs until every pending packet of a running input has been sent.
  task automatic send_pending();
    sending = 1'b1;
    while (1) begin
      bit left;
      left = beat1_due;
      for (int f = 0; f < FLOWS && !left; f++) begin
        left = !input_stopped[f/VCS] && (open[f] || (pending[f].size() != 0));
      end
      if (!left) begin
        break;
      end
      step();
    end
  endtask

  task automatic set_knobs(int unsigned poison, int unsigned single, int unsigned largest,
                           int unsigned gap_max, int unsigned read);
    poison_percent = poison;
    single_percent = single;
    largest_percent = largest;
    send_gap_max = gap_max;
    read_percent = read;
    open_limit = FLOWS;
  endtask

  // Issues one flush command and waits for fl_busy to fall.
  task automatic flush_port(int port, bit quiet);
    int waited;
    step();
    fl_cmd.valid = 1'b1;
    fl_cmd.port  = port_t'(port);
    step();
    fl_cmd = '0;
    check(fl_busy === 1'b1, "fl_busy not raised in the cycle after the command");
    // The buffer clears its state at the next edge.
    if (port == OWN_PORT) begin
      clear_model();
    end
    waited = 0;
    // Reports in the first cycle were formed before the command took effect,
    // and the model has taken them before clearing.
    while ((fl_busy === 1'b1) && (waited < 4000)) begin
      if (quiet && (waited != 0)) begin
        check(ob_free.valid === 1'b0 && drop.valid === 1'b0 && mark.valid === 1'b0,
              "report during a reinitialization");
      end
      step();
      waited++;
    end
    check(waited < 4000, "fl_busy held");
  endtask

  task automatic ecn_directed();
    clear_phase_counts();
    set_knobs(0, 0, 0, 0, 0);
    cfg.ecn_threshold[0] = 10'd6;
    for (int n = 0; n < 12; n++) begin
      pending[0].push_back(make_packet(0, 0, 1, 1'b1));
    end
    for (int n = 0; n < 3; n++) begin
      pending[2*VCS+1].push_back(make_packet(2, 1, 2, 1'b0));
    end
    send_pending();
    repeat (10) step();
    // Single cells with the egress stopped: the count at each last cell is exact.
    check(marks_certain == 6 && unmarks_certain == 6, $sformatf(
          "ECN threshold: %0d certain marks and %0d certain unmarked, expected 6 and 6",
          marks_certain,
          unmarks_certain
          ));
    read_percent = 60;
    drain("ECN threshold");
    check(marks_seen[0] == 6, $sformatf("ECN threshold: %0d marks reported", marks_seen[0]));
  endtask

  // Largest part of a lone VC beyond its reserve that the dynamic threshold allows.
  function automatic int shared_limit(int code);
    int part;
    for (part = 0; part * 8 < ((SHARED - part) << code); part++) begin
    end
    return part;
  endfunction

  task automatic admission_directed(string name, int code, int vc);
    int bound;
    clear_phase_counts();
    set_knobs(0, 20, 40, 0, 0);
    for (int c = 0; c < CFG.classes; c++) begin
      cfg.obuf_alpha[c] = 3'(code);
    end
    sched_rule = 1'b1;
    only_vcs = 1'b1;
    vc_enable = '0;
    vc_enable[vc] = 1'b1;
    fill_flows(80);

    // The egress is stopped until admission stops, so the VC fills to its
    // threshold in the slot its last packet is admitted.
    sending = 1'b1;
    repeat (3000) step();
    hold_admission = 1'b1;
    while ((open_count != 0) || beat1_due) begin
      step();
    end
    repeat (4) step();
    hold_admission = 1'b0;
    bound = RESERVE + shared_limit(code) + MAX_CELLS;
    check(sched_count[vc] > RESERVE, $sformatf("%s: VC %0d never used the shared pool", name, vc));
    check(peak_vc_count <= bound, $sformatf(
          "%s: VC count %0d above the dynamic threshold bound %0d", name, peak_vc_count, bound));
    check(held_model[vc] == sched_count[vc], $sformatf(
          "%s: %0d cells admitted, %0d arrived in whole", name, sched_count[vc], held_model[vc]));
    check(dut.free_count == CELLS - sched_count[vc], $sformatf(
          "%s: %0d free cells with %0d admitted", name, dut.free_count, sched_count[vc]));
    read_percent = 30;
    send_pending();
    drain(name);
    sched_rule = 1'b0;
    only_vcs   = 1'b0;
    vc_enable  = '1;
    for (int c = 0; c < CFG.classes; c++) begin
      cfg.obuf_alpha[c] = gr_pkg::GR_ALPHA_ONE;
    end
  endtask

  task automatic flush_directed(int port);
    int flushed;
    clear_phase_counts();
    set_knobs(15, 10, 50, 0, 40);
    model_checks = 1'b0;
    depth_checks = 1'b0;
    for (int n = 0; n < 120; n++) begin
      int src;
      int vc;
      src = (port + 2 * $urandom_range(2)) % P;
      vc  = $urandom_range(VCS - 1);
      pending[src*VCS+vc].push_back(new_packet(src, vc));
    end
    for (int v = 0; v < 4; v++) begin
      pending[port*VCS+v].push_front(make_packet(port, v, MAX_CELLS, 1'b1));
    end

    // Stop the input while several of its packets are part way in, let its
    // last beats arrive, then flush its contexts while the others keep sending.
    sending = 1'b1;
    for (int waited = 0; waited < 4000; waited++) begin
      int opened;
      opened = 0;
      for (int v = 0; v < VCS; v++) begin
        opened += open[port*VCS+v];
      end
      if (opened >= 3) begin
        break;
      end
      step();
    end
    input_stopped[port] = 1'b1;
    repeat (40) step();
    flushed = 0;
    for (int v = 0; v < VCS; v++) begin
      int flow;
      flow = port * VCS + v;
      pending[flow].delete();
      if (open[flow]) begin
        packet_t pkt;
        int sent;
        pkt  = open_pkt[flow];
        sent = open_next[flow];
        if ((pkt.poison_cell >= 0) && (pkt.poison_cell < sent)) begin
          drop_expect[gr_pkg::GR_DROP_POISON]++;
          drops_expected++;
        end else begin
          drop_expect[gr_pkg::GR_DROP_FLUSH]++;
        end
        occupancy += pkt.cells - sent;
        stored_vc[v] += pkt.cells - sent;
        open[flow] = 1'b0;
        open_count--;
        flushed++;
      end
    end
    flush_port(port, 1'b0);
    input_stopped[port] = 1'b0;
    check(flushed != 0, "context flush: no open packet to flush");
    send_pending();
    drain($sformatf("context flush of input %0d, %0d packets", port, flushed));
    model_checks = 1'b1;
    depth_checks = 1'b1;
  endtask

  task automatic reinit_directed(string name);
    clear_phase_counts();
    set_knobs(10, 20, 20, 0, 0);
    fill_flows(200);
    sending = 1'b1;
    repeat (400) step();
    sending = 1'b0;
    while (beat1_due) begin
      step();
    end
    repeat (8) step();
    flush_port(OWN_PORT, 1'b1);
    repeat (3) step();
    check(depth === '0 && dut.free_count == CELLS && fence === '0, $sformatf(
          "%s: buffer not empty after reinitialization", name));
    for (int v = 0; v < VCS; v++) begin
      check(head[v].valid === 1'b0 && dut.held_count[v] == 0, $sformatf(
            "%s: VC %0d not empty after reinitialization", name, v));
    end
    $display("%s: reinitialized at cycle %0d, %0d passed, %0d failed", name, cycle, passed, failed);
  endtask

  task automatic cell_error_directed();
    int first;
    int second;
    clear_phase_counts();
    set_knobs(0, 0, 0, 0, 0);
    pending[3].push_back(make_packet(0, 3, 3, 1'b0));
    pending[3].push_back(make_packet(0, 3, 2, 1'b0));
    send_pending();
    repeat (10) step();
    check(dut.front_valid[3] == 2'b11, "cell errors: both packets not in the front");
    first = dut.head_desc[3].pid;
    second = dut.front_desc[3][1].pid;

    // Two flipped bits poison the first packet's first cell, one is corrected.
    dut.u_cell_ram.u_mem.mem[first][3] = ~dut.u_cell_ram.u_mem.mem[first][3];
    dut.u_cell_ram.u_mem.mem[first][BEAT_W+3] = ~dut.u_cell_ram.u_mem.mem[first][BEAT_W+3];
    dut.u_cell_ram.u_mem.mem[second][9] = ~dut.u_cell_ram.u_mem.mem[second][9];
    bad_uid = complete[3][0].uid;
    read_percent = 50;
    drain("cell errors");
    bad_uid = -1;
    check(ecc_uncorr_seen[gr_pkg::GR_MEM_CELL] == 1 && ecc_corr_seen[gr_pkg::GR_MEM_CELL] == 1,
          $sformatf(
          "cell errors: %0d uncorrectable and %0d corrected reported",
          ecc_uncorr_seen[gr_pkg::GR_MEM_CELL],
          ecc_corr_seen[gr_pkg::GR_MEM_CELL]
          ));
  endtask

  // Sends packets on the other VCs, whose returns carry the charge for cells
  // out of use.
  task automatic other_vc_traffic(int vc);
    only_vcs = 1'b1;
    vc_enable = '1;
    vc_enable[vc] = 1'b0;
    set_knobs(0, 50, 0, 1, 40);
    fill_flows(30);
    send_pending();
    only_vcs = 1'b0;
  endtask

  // Reads the head packet's first cell on the VC and stops the egress.
  task automatic start_head(int vc);
    read_enable = '0;
    read_enable[vc] = 1'b1;
    read_percent = 100;
    while (read_left[vc] == 0) begin
      step();
    end
    read_percent = 0;
  endtask

  typedef enum {
    FENCE_LINK,
    FENCE_PACKET_RAM
  } fence_source_e;

  // Two flipped bits in a pointer word of a queued packet fence the VC once the
  // egress has started the head packet.
  task automatic fence_directed(int vc, fence_source_e source);
    int pid;
    int waited;
    int queued;
    string name;
    name = (source == FENCE_LINK) ? "link word" : "packet RAM word";
    start_error_case();
    pending[0*VCS+vc].push_back(make_packet(0, vc, 4, 1'b0));
    pending[0*VCS+vc].push_back(make_packet(0, vc, 3, 1'b0));
    pending[0*VCS+vc].push_back(make_packet(0, vc, 2, 1'b0));
    pending[3*VCS+vc].push_back(make_packet(3, vc, 5, 1'b0));
    pending[4*VCS+vc+1].push_back(make_packet(4, vc + 1, 2, 1'b0));
    send_pending();
    repeat (10) step();

    // Break the link word of the head packet's first cell, or the packet RAM
    // word of the first packet behind the front.
    out_of_use = -1;
    for (int k = 0; k < complete[vc].size(); k++) begin
      out_of_use += complete[vc][k].cells;
    end
    charged_vc = vc;
    if (source == FENCE_LINK) begin
      pid = dut.head_desc[vc].pid;
      dut.u_link_ram.u_mem.mem[pid][0] = ~dut.u_link_ram.u_mem.mem[pid][0];
      dut.u_link_ram.u_mem.mem[pid][2] = ~dut.u_link_ram.u_mem.mem[pid][2];
    end else begin
      check(dut.u_queues.rest_q[vc] != 0, "packet RAM fence: nothing behind the front");
      pid = dut.u_queues.fetch_pid_q[vc];
      dut.u_queues.u_info_ram.u_mem.mem[pid][3] = ~dut.u_queues.u_info_ram.u_mem.mem[pid][3];
      dut.u_queues.u_info_ram.u_mem.mem[pid][6] = ~dut.u_queues.u_info_ram.u_mem.mem[pid][6];
    end
    fill_vc  = vc;
    fill_uid = complete[vc][0].uid;
    start_head(vc);
    waited = 0;
    while ((fence[vc] !== 1'b1) && (waited < 200)) begin
      step();
      waited++;
    end
    check(fence === VCS'(1) << vc, $sformatf("%s fence: fence %b", name, fence));
    read_percent = 60;

    // Every packet still queued on the VC is dropped, later ones too.
    queued = complete[vc].size();
    drop_expect[gr_pkg::GR_DROP_FENCED] += queued;
    complete[vc].delete();
    fenced_model[vc] = 1'b1;
    read_enable = '1;
    pending[1*VCS+vc].push_back(make_packet(1, vc, 3, 1'b1));
    pending[2*VCS+vc].push_back(make_packet(2, vc, 1, 1'b1));
    pending[2*VCS+vc+1].push_back(make_packet(2, vc + 1, 2, 1'b0));
    send_pending();
    other_vc_traffic(vc);
    drain($sformatf("%s fence on VC %0d, %0d queued packets dropped", name, vc, queued));
    check(queued == 3, $sformatf("%s fence: %0d packets were queued behind the head", name, queued
          ));
    check(fence === VCS'(1) << vc, $sformatf("%s fence: fence not held", name));
    check(ecc_uncorr_seen[gr_pkg::GR_MEM_PTR] >= 1, $sformatf("%s fence: not reported", name));
    fill_vc = -1;
  endtask

  // Reassembly context word read back from the stored word, data in the low bits.
  function automatic int context_head(int src, int vc);
    localparam int unsigned ADDR_W = $clog2(CELLS);
    logic [$bits(dut.u_context.u_context_ram.u_mem.mem[0])-1:0] word;
    word = dut.u_context.u_context_ram.u_mem.mem[src*VCS+vc];
    return int'(word[2*ADDR_W-1:ADDR_W]);
  endfunction

  // Directed error cases run alone, without the model and depth checks.
  task automatic start_error_case();
    clear_phase_counts();
    set_knobs(0, 0, 0, 0, 0);
    depth_checks = 1'b0;
    model_checks = 1'b0;
  endtask

  // Two flipped bits make a context word uncorrectable.
  task automatic flip_context_bits(int row, int first_bit, int second_bit);
    dut.u_context.u_context_ram.u_mem.mem[row][first_bit] =
        ~dut.u_context.u_context_ram.u_mem.mem[row][first_bit];
    dut.u_context.u_context_ram.u_mem.mem[row][second_bit] =
        ~dut.u_context.u_context_ram.u_mem.mem[row][second_bit];
  endtask

  // Sends the first cells of a packet from input 0 and holds the rest back.
  task automatic open_packet(int vc, int cells, int sent, int poison_cell);
    packet_t pkt;
    pkt = make_packet(0, vc, cells, 1'b0);
    pkt.poison_cell = poison_cell;
    pkt.poison_beat = 1'b1;
    pending[vc].push_back(pkt);
    sending = 1'b1;
    while (!(open[vc] && (open_next[vc] == sent) && !beat1_due)) begin
      input_stopped[0] = open[vc] && (open_next[vc] == sent);
      step();
    end
    input_stopped[0] = 1'b1;
    repeat (6) step();
  endtask

  // Opens a packet on input 0 and breaks its context word. The cells already in,
  // given as lost, leave use and stay charged to the VC.
  task automatic open_lost_context(int vc, int cells, int sent, int first_bit, int second_bit,
                                   int lost);
    start_error_case();
    open_packet(vc, cells, sent, -1);
    flip_context_bits(vc, first_bit, second_bit);
    out_of_use = lost;
    charged_vc = vc;
  endtask

  // Two flipped bits in the context word of a packet part way in fence its VC
  // when its next cell arrives.
  task automatic context_fence_directed(int vc);
    int waited;
    int queued;
    start_error_case();
    pending[3*VCS+vc].push_back(make_packet(3, vc, 3, 1'b0));
    pending[4*VCS+vc].push_back(make_packet(4, vc, 2, 1'b0));
    send_pending();
    open_packet(vc, MAX_CELLS, 2, -1);
    // The two cells in, the five queued, and the cell that meets the error.
    out_of_use = 2 + 3 + 2 + 1;
    charged_vc = vc;
    flip_context_bits(vc, 1, 5);
    input_stopped[0] = 1'b0;
    waited = 0;
    while ((fence[vc] !== 1'b1) && (waited < 400)) begin
      step();
      waited++;
    end
    check(fence === VCS'(1) << vc, $sformatf("context fence: fence %b", fence));
    queued = complete[vc].size();
    drop_expect[gr_pkg::GR_DROP_FENCED] += queued;
    complete[vc].delete();
    fenced_model[vc] = 1'b1;
    read_percent = 60;
    send_pending();
    other_vc_traffic(vc);
    drain($sformatf("context fence on VC %0d, %0d queued packets dropped", vc, queued));
    check(queued == 2, $sformatf("context fence: %0d packets were queued", queued));
    check(drop_seen[gr_pkg::GR_DROP_FENCED] == 3,
          "context fence: packet in reassembly not dropped");
  endtask

  // Two flipped bits in the first link of a poisoned packet stop the drop
  // walker after one cell, and the rest of the packet leaves use.
  task automatic walker_error_directed(int vc);
    int first;
    start_error_case();
    open_packet(vc, 4, 2, 3);
    first = context_head(0, vc);
    dut.u_link_ram.u_mem.mem[first][1] = ~dut.u_link_ram.u_mem.mem[first][1];
    dut.u_link_ram.u_mem.mem[first][3] = ~dut.u_link_ram.u_mem.mem[first][3];
    out_of_use = 3;
    charged_vc = vc;
    input_stopped[0] = 1'b0;
    send_pending();
    other_vc_traffic(vc);
    drain($sformatf("drop walker error on VC %0d", vc));
    check(fence === '0, "drop walker error: a VC was fenced");
    check(ecc_uncorr_seen[gr_pkg::GR_MEM_PTR] >= 1, "drop walker error: not reported");
  endtask

  // Takes an open packet of input 0 out of the model as its input is flushed.
  // The cells that never arrived are returned, and the packet is dropped with
  // the given cause.
  task automatic forget_open(int vc, int cause);
    packet_t pkt;
    pkt = open_pkt[vc];
    pending[vc].delete();
    drop_expect[cause]++;
    occupancy += pkt.cells - open_next[vc];
    stored_vc[vc] += pkt.cells - open_next[vc];
    open[vc] = 1'b0;
    open_count--;
  endtask

  // Two flipped bits in the first link of a packet part way in from a flushed
  // input stop the drop walker after one cell. The three cells behind it leave
  // use, and the two cells that never arrived are still returned.
  task automatic flush_walker_error_directed(int vc);
    int first;
    start_error_case();
    open_packet(vc, 6, 4, -1);
    first = context_head(0, vc);
    dut.u_link_ram.u_mem.mem[first][2] = ~dut.u_link_ram.u_mem.mem[first][2];
    dut.u_link_ram.u_mem.mem[first][4] = ~dut.u_link_ram.u_mem.mem[first][4];
    out_of_use = 3;
    charged_vc = vc;
    forget_open(vc, gr_pkg::GR_DROP_FLUSH);
    flush_port(0, 1'b0);
    input_stopped[0] = 1'b0;
    other_vc_traffic(vc);
    drain($sformatf("flush through a broken link on VC %0d", vc));
    check(fence === '0, "flush link error: a VC was fenced");
    check(ecc_uncorr_seen[gr_pkg::GR_MEM_PTR] >= 1, "flush link error: not reported");
  endtask

  // Two flipped bits in the context word of a packet part way in from a
  // flushed input fence its VC. The packet is dropped as fenced, its two cells
  // in leave use and stay in the VC's admission count, and the four that never
  // arrived are returned. With lost_context_traffic, other inputs then send
  // whole packets on the fenced VC, which must be returned in full.
  task automatic flush_context_error_directed(int vc);
    open_lost_context(vc, 6, 2, 1, 5, 2);
    forget_open(vc, gr_pkg::GR_DROP_FENCED);
    flush_port(0, 1'b0);
    input_stopped[0] = 1'b0;
    check(fence === VCS'(1) << vc, $sformatf("flush context error: fence %b", fence));
    fenced_model[vc] = 1'b1;
    if ($test$plusargs("lost_context_traffic")) begin
      for (int src = 2; src < 5; src++) begin
        pending[src*VCS+vc].push_back(make_packet(src, vc, 3, 1'b0));
      end
      send_pending();
    end
    other_vc_traffic(vc);
    drain($sformatf("flush through a lost context on VC %0d", vc));
    check(ecc_uncorr_seen[gr_pkg::GR_MEM_PTR] >= 1, "flush context error: not reported");
  endtask

  // Lets input 0 send cells of its open packet on the VC until the given
  // number is in, then stops it again.
  task automatic continue_packet(int vc, int sent);
    input_stopped[0] = 1'b0;
    while (!((open_next[vc] == sent) && !beat1_due)) begin
      input_stopped[0] = (open_next[vc] == sent);
      step();
    end
    input_stopped[0] = 1'b1;
    repeat (6) step();
  endtask

  // Two flipped bits in the packet cell count of a context word are found when
  // the packet's third cell arrives. The VC is fenced and that cell leaves use.
  // A flush of input 0 then drops the packet as fenced, its three cells in stay
  // in the VC's admission count, and the three that never arrived are returned.
  // Whole packets from other inputs on the fenced VC are returned in full. With
  // lose_at_flush, a fourth cell arrives on the fenced VC and the rewritten
  // word is lost again before the flush, which then works from the cell count
  // copy on a VC that is already fenced.
  task automatic arrival_context_flush_directed(int vc, bit lose_at_flush);
    localparam int unsigned ADDR_W = $clog2(CELLS);
    localparam int unsigned CELLS_W = $clog2(MAX_CELLS + 1);
    localparam int unsigned PKT_CELLS_LSB = 2 * ADDR_W + CELLS_W;
    open_lost_context(vc, 6, 2, PKT_CELLS_LSB + 1, PKT_CELLS_LSB + 2, 3);
    continue_packet(vc, 3);
    check(fence === VCS'(1) << vc, $sformatf("arrival context error: fence %b", fence));
    fenced_model[vc] = 1'b1;
    if (lose_at_flush) begin
      continue_packet(vc, 4);
      flip_context_bits(vc, 1, 5);
    end
    forget_open(vc, gr_pkg::GR_DROP_FENCED);
    flush_port(0, 1'b0);
    input_stopped[0] = 1'b0;
    for (int src = 2; src < 5; src++) begin
      pending[src*VCS+vc].push_back(make_packet(src, vc, 3, 1'b0));
    end
    send_pending();
    other_vc_traffic(vc);
    drain($sformatf("flush after a lost context word on VC %0d, lost again %0b", vc, lose_at_flush
          ));
    check((context_uncorr_seen == 1 + lose_at_flush) && (ecc_uncorr_seen[gr_pkg::GR_MEM_PTR] >= 1),
          $sformatf(
          "arrival context error: %0d lost words found, %0d reported",
          context_uncorr_seen,
          ecc_uncorr_seen[gr_pkg::GR_MEM_PTR]
          ));
  endtask

  // Two flipped bits in the context word of a packet are found by its last
  // cell. The VC is fenced, the packet is dropped as fenced, its three cells
  // stay in the VC's admission count, and packets from other inputs on the
  // fenced VC are returned in full.
  task automatic last_cell_context_directed(int vc);
    open_lost_context(vc, 3, 2, 2, 6, 3);
    fenced_model[vc] = 1'b1;
    input_stopped[0] = 1'b0;
    send_pending();
    repeat (4) step();
    check(fence === VCS'(1) << vc, $sformatf("last cell context error: fence %b", fence));
    for (int src = 2; src < 5; src++) begin
      pending[src*VCS+vc].push_back(make_packet(src, vc, 2, 1'b0));
    end
    send_pending();
    other_vc_traffic(vc);
    drain($sformatf("context word lost at the last cell on VC %0d", vc));
    check(
        drop_seen[gr_pkg::GR_DROP_FENCED] == 4, $sformatf(
        "last cell context error: %0d packets dropped as fenced", drop_seen[gr_pkg::GR_DROP_FENCED]
        ));
    check(context_uncorr_seen == 1, $sformatf(
          "last cell context error: %0d lost words found", context_uncorr_seen));
  endtask

  // Two flipped bits in the context word of an idle context, found by a flush
  // of input 0, and in another, found by the first cell of a packet, are only
  // counted. Two flipped bits in the cell count copy of an open packet are
  // counted as the flush reads it, and the flush goes on from the context word.
  task automatic idle_context_error_directed(int vc);
    start_error_case();
    open_packet(vc, 6, 2, -1);
    dut.u_context.u_cells_ram.u_mem.mem[vc][0] = ~dut.u_context.u_cells_ram.u_mem.mem[vc][0];
    dut.u_context.u_cells_ram.u_mem.mem[vc][2] = ~dut.u_context.u_cells_ram.u_mem.mem[vc][2];
    flip_context_bits(vc + 1, 1, 5);
    forget_open(vc, gr_pkg::GR_DROP_FLUSH);
    flush_port(0, 1'b0);
    input_stopped[0] = 1'b0;
    check(fence === '0, $sformatf("idle context error: fence %b after the flush", fence));
    check((context_uncorr_seen == 2) && (ecc_uncorr_seen[gr_pkg::GR_MEM_PTR] >= 2), $sformatf(
          "idle context error: %0d lost words found by the flush, %0d reported",
          context_uncorr_seen,
          ecc_uncorr_seen[gr_pkg::GR_MEM_PTR]
          ));
    flip_context_bits(vc + 2, 3, 7);
    pending[vc+2].push_back(make_packet(0, vc + 2, 3, 1'b0));
    send_pending();
    other_vc_traffic(vc);
    read_percent = 60;
    drain($sformatf("lost words of idle contexts on VCs %0d and %0d", vc + 1, vc + 2));
    check(fence === '0, $sformatf("idle context error: fence %b", fence));
    check((context_uncorr_seen == 3) && (ecc_uncorr_seen[gr_pkg::GR_MEM_PTR] >= 3), $sformatf(
          "idle context error: %0d lost words found, %0d reported",
          context_uncorr_seen,
          ecc_uncorr_seen[gr_pkg::GR_MEM_PTR]
          ));
  endtask

  // The egress streams largest packets on another VC, which holds the drop
  // walker off, while poisoned packets pile up on the drop queue. Two flipped
  // bits in the packet info word of the first linked packet behind the front
  // lose the linked part when the front is refilled. Those cells stay in the
  // VC's admission count, and no VC is fenced.
  task automatic drop_queue_error_directed(int vc);
    int stream_vc;
    int linked;
    int pid;
    start_error_case();
    stream_vc = (vc + 1) % VCS;
    for (int src = 1; src < 5; src++) begin
      for (int n = 0; n < 3; n++) begin
        pending[src*VCS+stream_vc].push_back(make_packet(src, stream_vc, MAX_CELLS, 1'b0));
      end
    end
    send_pending();
    repeat (10) step();
    read_enable = '0;
    read_enable[stream_vc] = 1'b1;
    read_percent = 100;
    send_tries = FLOWS;
    for (int n = 0; n < 12; n++) begin
      packet_t pkt;
      pkt = make_packet(n % P, vc, 2, 1'b0);
      pkt.poison_cell = n % 2;
      pkt.poison_beat = 1'b1;
      pending[(n%P)*VCS+vc].push_back(pkt);
    end
    send_pending();
    send_tries = 8;
    repeat (4) step();
    linked = dut.u_queues.rest_q[VCS];
    check((linked >= 1) && (dut.u_queues.front_count_q[VCS] == 2) && !dut.u_queues.busy_q[VCS],
          $sformatf("drop queue error: %0d packets linked behind the front", linked));
    pid = dut.u_queues.fetch_pid_q[VCS];
    dut.u_queues.u_info_ram.u_mem.mem[pid][2] = ~dut.u_queues.u_info_ram.u_mem.mem[pid][2];
    dut.u_queues.u_info_ram.u_mem.mem[pid][9] = ~dut.u_queues.u_info_ram.u_mem.mem[pid][9];
    out_of_use = 2 * linked;
    charged_vc = vc;
    read_enable = '1;
    read_percent = 60;
    drain($sformatf("drop queue error with %0d linked packets on VC %0d", linked, vc));
    check(fence === '0, $sformatf("drop queue error: fence %b", fence));
    check(ecc_uncorr_seen[gr_pkg::GR_MEM_PTR] >= 1, "drop queue error: not reported");
  endtask

  // Two flipped bits in the next packet word of the last packet linked behind
  // a VC queue's front. That word is not followed, so the packet is delivered
  // and the error only counted.
  task automatic stale_next_directed(int vc);
    int pid;
    clear_phase_counts();
    set_knobs(0, 0, 0, 0, 0);
    read_enable = '0;
    for (int n = 0; n < 3; n++) begin
      pending[n*VCS+vc].push_back(make_packet(n, vc, 2, 1'b0));
    end
    send_pending();
    repeat (10) step();
    check((dut.u_queues.rest_q[vc] == 1) && (dut.u_queues.front_count_q[vc] == 2), $sformatf(
          "stale next word: %0d packets linked behind the front", dut.u_queues.rest_q[vc]));
    pid = dut.u_queues.fetch_pid_q[vc];
    dut.u_queues.u_next_ram.u_mem.mem[pid][0] = ~dut.u_queues.u_next_ram.u_mem.mem[pid][0];
    dut.u_queues.u_next_ram.u_mem.mem[pid][3] = ~dut.u_queues.u_next_ram.u_mem.mem[pid][3];
    read_enable = '1;
    read_percent = 60;
    drain($sformatf("stale next packet word on VC %0d", vc));
    check(fence === '0, $sformatf("stale next word: fence %b", fence));
    check(ecc_uncorr_seen[gr_pkg::GR_MEM_PTR] >= 1, "stale next word: not reported");
  endtask

  task automatic free_error_directed();
    int entry;
    check(dut.u_free.fifo_count_q != 0, "free list error: FIFO empty");
    entry = dut.u_free.fifo_head_q;
    dut.u_free.u_fifo_ram.u_mem.mem[entry][1] = ~dut.u_free.u_fifo_ram.u_mem.mem[entry][1];
    dut.u_free.u_fifo_ram.u_mem.mem[entry][4] = ~dut.u_free.u_fifo_ram.u_mem.mem[entry][4];
    out_of_use = 1;
    depth_checks = 1'b0;
    run_phase("free list error", 300, 0, 50, 0, 1, 60, FLOWS);
    check(dut.out_of_use == 1 && dut.free_count == CELLS - 1, $sformatf(
          "free list error: %0d cells out of use, %0d free", dut.out_of_use, dut.free_count));
    check(ecc_uncorr_seen[gr_pkg::GR_MEM_PTR] >= 1, "free list error: not reported");
    depth_checks = 1'b1;
  endtask

  // A single flipped bit in an idle link word is found and rewritten by the scrubber.
  task automatic scrub_directed();
    int address;
    logic [$bits(dut.u_link_ram.u_mem.mem[0])-1:0] word;
    clear_phase_counts();
    address = $urandom_range(CELLS - 1);
    word = dut.u_link_ram.u_mem.mem[address];
    dut.u_link_ram.u_mem.mem[address][1] = ~dut.u_link_ram.u_mem.mem[address][1];
    repeat (3 * CELLS) step();
    check(dut.u_link_ram.u_mem.mem[address] === word, "scrub: link word not rewritten");
    check(ecc_corr_seen[gr_pkg::GR_MEM_PTR] == 1, $sformatf(
          "scrub: %0d corrected errors reported", ecc_corr_seen[gr_pkg::GR_MEM_PTR]));
    $display("scrub: cycle %0d, %0d passed, %0d failed", cycle, passed, failed);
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
    cfg = '0;
    cfg.scrub_enable = 1'b1;
    cfg.scrub_interval = 16'd64;
    for (int c = 0; c < CFG.classes; c++) begin
      cfg.ecn_threshold[c] = '1;
      cfg.obuf_alpha[c] = gr_pkg::GR_ALPHA_ONE;
    end
    fl_cmd = '0;
    ect_percent = 50;
    send_tries = 8;
    sched_rule = 1'b0;
    hold_admission = 1'b0;
    only_vcs = 1'b0;
    vc_enable = '1;
    reset_dut();

    // Thresholds low enough that the random phases mark some packets.
    for (int c = 0; c < CFG.classes; c++) begin
      cfg.ecn_threshold[c] = gr_pkg::GR_ECN_W'($urandom_range(40, 4));
    end

    run_phase("mixed", 1500, 10, 20, 10, 3, 60, FLOWS);
    run_phase("single back-to-back", 1500, 0, 100, 0, 0, 100, FLOWS);
    run_phase("largest interleaved", 200, 0, 0, 100, 1, 50, FLOWS);
    run_phase("poisoned", 800, 50, 20, 20, 2, 70, FLOWS);
    run_phase("slow egress", 600, 5, 10, 10, 0, 15, FLOWS);
    run_phase("full buffer", 3 * CELLS, 0, 100, 0, 0, 4, FLOWS);
    check(peak_occupancy == CELLS, "full buffer: the last cell was never taken");

    ecn_directed();
    admission_directed("alpha 8 on one VC", 6, 4);
    admission_directed("alpha 1/8 on one VC", 0, 7);
    cell_error_directed();
    scrub_directed();
    flush_directed(2);
    flush_directed(0);
    free_error_directed();
    reinit_directed("reinit after a free list error");
    fence_directed(5, FENCE_LINK);
    reinit_directed("reinit after a link fence");
    fence_directed(8, FENCE_PACKET_RAM);
    reinit_directed("reinit after a packet RAM fence");
    context_fence_directed(2);
    reinit_directed("reinit after a context fence");
    walker_error_directed(10);
    reinit_directed("reinit after a drop walker error");
    flush_walker_error_directed(6);
    reinit_directed("reinit after a flush through a broken link");
    flush_context_error_directed(3);
    reinit_directed("reinit after a flush through a lost context");
    arrival_context_flush_directed(4, 1'b0);
    reinit_directed("reinit after a flush after a lost context word");
    arrival_context_flush_directed(4, 1'b1);
    reinit_directed("reinit after a flush through a context word lost twice");
    last_cell_context_directed(11);
    reinit_directed("reinit after a context word lost at the last cell");
    idle_context_error_directed(5);
    drop_queue_error_directed(7);
    reinit_directed("reinit after a drop queue error");
    stale_next_directed(9);
    run_phase("after reinit", 600, 10, 20, 10, 2, 60, FLOWS);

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
