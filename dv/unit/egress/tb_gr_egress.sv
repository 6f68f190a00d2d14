// Unit testbench for gr_egress with its own output buffer, link partner and receiver models.
`include "gr_typedef.svh"

`ifndef TB_CFG
`define TB_CFG gr_pkg::GR_CFG_LAYOUT
`endif

module tb_gr_egress;

  import gr_pkg::*;

  localparam gr_cfg_t CFG = `TB_CFG;

  `GR_TYPEDEF_ALL(CFG)

  localparam int VCS = gr_vcs(CFG);
  localparam int BEAT_BYTES = gr_keep_w(CFG);
  localparam int CELL_BYTES = gr_cell_bytes(CFG);
  localparam int MAX_BYTES = gr_max_pkt_bytes(CFG);
  localparam int PORT = CFG.ports - 1;
  localparam int CREDIT_CAP = 48;  // cells the partner may have granted and not seen used
  localparam int LATENCY_LIMIT = 6;  // eligible to first tx beat, from the architecture budget

  // PACKET
  class tb_pkt;
    int           id;
    int           vc;
    int           bytes;
    int           cells;
    byte unsigned data            [];
    int           src;
    bit           nonmin;
    byte unsigned inter_group;
    bit           mark;
    int           poison_cell;
    bit           global_port;
    longint       start_cycle;
    longint       last_rd_cycle;
    longint       last_seen_cycle;
  endclass

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // DUT
  csr_cfg_t             cfg;
  logic                 link_up;
  logic                 tx_valid;
  logic                 tx_ready;
  beat_t                tx_beat;
  crd_t                 tx_crd;
  ob_head_t   [VCS-1:0] head;
  ob_rd_t               rd;
  cell_beat_t           rd_beat;

  gr_egress #(
      .CFG        (CFG),
      .beat_t     (beat_t),
      .crd_t      (crd_t),
      .ob_head_t  (ob_head_t),
      .ob_rd_t    (ob_rd_t),
      .cell_beat_t(cell_beat_t),
      .csr_cfg_t  (csr_cfg_t)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .port_index(port_t'(PORT)),
      .cfg       (cfg),
      .link_up   (link_up),
      .tx_valid  (tx_valid),
      .tx_ready  (tx_ready),
      .tx_beat   (tx_beat),
      .tx_crd    (tx_crd),
      .head      (head),
      .rd        (rd),
      .rd_beat   (rd_beat)
  );

  // CHECKS
  int pass_count = 0;
  int fail_count = 0;

  function automatic void check(bit condition, string what);
    if (condition) begin
      pass_count++;
    end else begin
      fail_count++;
      if (fail_count <= 20) begin
        $display("FAIL %0t: %s", $time, what);
      end
    end
  endfunction

  // REFERENCE CRC
  // CRC-16 with polynomial 0x1021 and initial value 0xFFFF, fed a byte at a time.
  function automatic logic [15:0] ref_crc(byte unsigned bytes[], int count);
    logic [15:0] crc = 16'hFFFF;
    for (int index = 0; index < count; index++) begin
      crc = crc ^ {bytes[index], 8'h00};
      repeat (8) begin
        crc = crc[15] ? ((crc << 1) ^ 16'h1021) : (crc << 1);
      end
    end
    return crc;
  endfunction

  // Header bytes as the next hop must see them.
  function automatic void expected_header(tb_pkt pkt, output byte unsigned header[16]);
    byte unsigned        check_bytes[];
    logic         [15:0] crc;
    bit                  ect;
    bit                  ce;
    for (int index = 0; index < 16; index++) begin
      header[index] = pkt.data[index];
    end
    ect = header[3][5];
    ce = header[3][6] | (pkt.mark & ect);
    header[3] = {header[3][7], ce, ect, pkt.nonmin, 4'(pkt.vc)};
    header[4] = pkt.inter_group;
    if (pkt.global_port) begin
      header[2][7:6] = header[2][7:6] + 2'd1;
    end
    check_bytes = new[14];
    for (int index = 0; index < 14; index++) begin
      check_bytes[index] = header[index];
    end
    crc        = ref_crc(check_bytes, 14);
    header[14] = crc[15:8];
    header[15] = crc[7:0];
  endfunction

  // MODEL STATE
  tb_pkt                vc_queue           [VCS] [$];
  tb_pkt                reading            [VCS];
  int                   read_cell          [VCS];
  tb_pkt                expect_queue       [  $];
  int                   model_credit       [VCS];
  int                   strict_pointer;
  int                   shared_pointer;
  bit         [VCS-1:0] eligible_prev;
  bit                   link_prev;
  longint               cycle;
  longint               last_rd_cycle_seen;
  int                   low_prefix         [  $];
  cell_beat_t           return_slot        [  8];
  beat_t                rx_beats           [  $];
  bit                   rx_last_seen;
  longint               rx_last_seen_cycle;
  bit                   prev_stall;
  beat_t                prev_beat;
  int                   next_id;
  int                   delivered;
  longint               last_progress;

  // SCENARIO KNOBS
  int                   ready_percent;
  int                   credit_percent;
  int                   poison_percent;
  int                   packet_percent;
  int                   vc_limit;
  int                   min_bytes;
  int                   max_bytes;
  bit                   even_beats_only;
  int                   queue_limit;
  int                   to_generate;
  bit                   generating;

  function automatic bit link_low_between(longint first, longint last);
    int prior;
    if (last >= low_prefix.size()) begin
      last = low_prefix.size() - 1;
    end
    prior = (first > 0) ? low_prefix[first-1] : 0;
    return (low_prefix[last] - prior) > 0;
  endfunction

  function automatic tb_pkt make_packet(int vc, int bytes, int poison_cell);
    tb_pkt pkt = new();
    pkt.id          = next_id++;
    pkt.vc          = vc;
    pkt.bytes       = bytes;
    pkt.cells       = (bytes + CELL_BYTES - 1) / CELL_BYTES;
    pkt.data        = new[pkt.cells * CELL_BYTES];
    pkt.src         = $urandom_range(CFG.ports - 1);
    pkt.nonmin      = $urandom_range(1);
    pkt.inter_group = $urandom_range(255);
    pkt.mark        = $urandom_range(1);
    pkt.poison_cell = poison_cell;
    pkt.global_port = (cfg.port_type[PORT] == 2'(GR_PORT_GLOBAL));
    foreach (pkt.data[index]) begin
      pkt.data[index] = $urandom_range(255);
    end
    pkt.data[5] = bytes[7:0];
    pkt.data[6] = {pkt.data[6][7:4], 4'(bytes >> 8)};
    return pkt;
  endfunction

  function automatic int random_bytes();
    int bytes;
    bytes = $urandom_range(max_bytes, min_bytes);
    if (even_beats_only) begin
      int beats;
      beats = (bytes + BEAT_BYTES - 1) / BEAT_BYTES;
      if (beats % 2 == 1) begin
        bytes = (beats + 1) * BEAT_BYTES;
        if (bytes > MAX_BYTES) begin
          bytes = MAX_BYTES;
        end
      end
    end
    return bytes;
  endfunction

  function automatic cell_beat_t cell_beat(tb_pkt pkt, int cell_index, int beat);
    cell_beat_t result;
    int         base;
    result.valid          = 1'b1;
    result.beat           = beat[0];
    result.sb.first       = (cell_index == 0);
    result.sb.last        = (cell_index == pkt.cells - 1);
    result.sb.pkt_cells   = cells_t'(pkt.cells);
    result.sb.pkt_bytes   = len_t'(pkt.bytes);
    result.sb.vc          = vc_t'(pkt.vc);
    result.sb.src         = port_t'(pkt.src);
    result.sb.nonmin      = pkt.nonmin;
    result.sb.inter_group = pkt.inter_group;
    result.sb.mark        = pkt.mark;
    result.sb.poison      = (cell_index == pkt.poison_cell);
    base                  = (2 * cell_index + beat) * BEAT_BYTES;
    if (base >= pkt.bytes) begin
      // The unused half of an odd packet's last cell carries no defined data.
      result.data = 'x;
    end else begin
      for (int lane = 0; lane < BEAT_BYTES; lane++) begin
        result.data[8*lane+:8] = pkt.data[base+lane];
      end
    end
    return result;
  endfunction

  // Round robin over a candidate set starting at the pointer.
  function automatic int rr_pick(bit [VCS-1:0] candidates, int pointer);
    for (int step = 0; step < VCS; step++) begin
      int vc;
      vc = (pointer + step) % VCS;
      if (candidates[vc]) begin
        return vc;
      end
    end
    return -1;
  endfunction

  function automatic void check_packet(tb_pkt pkt);
    byte unsigned header      [16];
    int           beats;
    int           final_lanes;
    bit           must_err;
    bit           may_err;
    bit           framing_ok;
    bit           data_ok;
    bit           vc_ok;
    beats       = (pkt.bytes + BEAT_BYTES - 1) / BEAT_BYTES;
    final_lanes = ((pkt.bytes - 1) % BEAT_BYTES) + 1;
    expected_header(pkt, header);
    check(rx_beats.size() == beats, $sformatf(
          "packet %0d: %0d beats, expected %0d", pkt.id, rx_beats.size(), beats));
    framing_ok = 1'b1;
    data_ok    = 1'b1;
    vc_ok      = 1'b1;
    for (int beat = 0; beat < rx_beats.size() && beat < beats; beat++) begin
      for (int lane = 0; lane < BEAT_BYTES; lane++) begin
        bit keep_expected;
        int offset;
        keep_expected = (beat < beats - 1) || (lane < final_lanes);
        offset        = beat * BEAT_BYTES + lane;
        if (rx_beats[beat].keep[lane] !== keep_expected) begin
          framing_ok = 1'b0;
        end
        if (keep_expected) begin
          byte unsigned want;
          want = (offset < 16) ? header[offset] : pkt.data[offset];
          if (rx_beats[beat].data[8*lane+:8] !== want) begin
            data_ok = 1'b0;
          end
        end
      end
      if (rx_beats[beat].last !== (beat == beats - 1)) begin
        framing_ok = 1'b0;
      end
      if (rx_beats[beat].vc !== vc_t'(pkt.vc)) begin
        vc_ok = 1'b0;
      end
      if ((beat != beats - 1) && (rx_beats[beat].err !== 1'b0)) begin
        framing_ok = 1'b0;
      end
    end
    check(framing_ok, $sformatf(
          "packet %0d (%0d bytes): tkeep, tlast or early err wrong", pkt.id, pkt.bytes));
    check(data_ok, $sformatf("packet %0d: data or rewritten header wrong", pkt.id));
    check(vc_ok, $sformatf("packet %0d: tuser vc wrong", pkt.id));

    // The packet must be aborted if the link was down between its start and its last beat
    // reaching the output FIFO, and must not be if the link stayed up until that beat was
    // offered on tx and no cell was poisoned.
    must_err = (pkt.poison_cell >= 0) || link_low_between(
        pkt.start_cycle, pkt.last_rd_cycle + GR_OBUF_RD_LAT + (((pkt.bytes - 1) / BEAT_BYTES) % 2));
    may_err = (pkt.poison_cell >= 0) || link_low_between(pkt.start_cycle, pkt.last_seen_cycle);
    if (rx_beats.size() == beats) begin
      if (must_err) begin
        check(rx_beats[beats-1].err === 1'b1, $sformatf("packet %0d: err missing", pkt.id));
      end else if (!may_err) begin
        check(rx_beats[beats-1].err === 1'b0, $sformatf("packet %0d: unexpected err", pkt.id));
      end
    end
  endfunction

  function automatic void reset_models();
    for (int vc = 0; vc < VCS; vc++) begin
      vc_queue[vc].delete();
      reading[vc]      = null;
      read_cell[vc]    = 0;
      model_credit[vc] = 0;
    end
    expect_queue.delete();
    rx_beats.delete();
    for (int slot = 0; slot < 8; slot++) begin
      return_slot[slot] = '0;
    end
    strict_pointer     = 0;
    shared_pointer     = 0;
    eligible_prev      = '0;
    link_prev          = 1'b0;
    rx_last_seen       = 1'b0;
    prev_stall         = 1'b0;
    last_rd_cycle_seen = -10;
  endfunction

  // CYCLE MODEL
  always @(posedge clk) begin
    if (!rst_n) begin
      head    <= '0;
      rd_beat <= '0;
      tx_crd  <= '0;
      low_prefix.push_back(((low_prefix.size() > 0) ? low_prefix[$] : 0) + (link_up ? 0 : 1));
      cycle++;
    end else begin
      int picked;

      // Reads issued this cycle
      if (rd.valid) begin
        int    vc;
        tb_pkt pkt;
        vc = int'(rd.vc);
        check(cycle - last_rd_cycle_seen >= 2, "two rd in one slot");
        last_rd_cycle_seen = cycle;
        if (vc >= VCS) begin
          check(1'b0, $sformatf("rd for VC %0d out of range", vc));
        end else begin
          if (reading[vc] == null) begin
            bit [VCS-1:0] candidates;
            int           strict_class;
            check(vc_queue[vc].size() > 0, $sformatf("rd starts VC %0d with nothing queued", vc));
            check(link_prev, "packet started while the link was down");
            strict_class = -1;
            for (int cls = CFG.classes - 1; cls >= 0; cls--) begin
              if (cfg.class_strict[cls] &&
                  (|eligible_prev[cls*CFG.vcs_per_class+:CFG.vcs_per_class])) begin
                strict_class = cls;
              end
            end
            candidates = '0;
            for (int other = 0; other < VCS; other++) begin
              if (strict_class >= 0) begin
                candidates[other] = eligible_prev[other] &&
                    (other / CFG.vcs_per_class == strict_class);
              end else begin
                candidates[other] = eligible_prev[other] &&
                    !cfg.class_strict[other/CFG.vcs_per_class];
              end
            end
            picked = rr_pick(candidates, (strict_class >= 0) ? strict_pointer : shared_pointer);
            check(
                picked == vc, $sformatf(
                "arbitration: started VC %0d, expected %0d (eligible %b)", vc, picked, eligible_prev
                ));
            if (picked >= 0) begin
              if (strict_class >= 0) begin
                strict_pointer = (picked + 1) % VCS;
              end else begin
                shared_pointer = (picked + 1) % VCS;
              end
            end
            if (vc_queue[vc].size() > 0) begin
              pkt = vc_queue[vc].pop_front();
              check(model_credit[vc] >= pkt.cells, $sformatf(
                    "VC %0d started with %0d credits for %0d cells", vc, model_credit[vc], pkt.cells
                    ));
              model_credit[vc] -= pkt.cells;
              pkt.start_cycle = cycle - 1;
              reading[vc]     = pkt;
              read_cell[vc]   = 0;
              expect_queue.push_back(pkt);
            end
          end
          pkt = reading[vc];
          if (pkt != null) begin
            return_slot[(cycle+GR_OBUF_RD_LAT)%8]   = cell_beat(pkt, read_cell[vc], 0);
            return_slot[(cycle+GR_OBUF_RD_LAT+1)%8] = cell_beat(pkt, read_cell[vc], 1);
            read_cell[vc]++;
            if (read_cell[vc] == pkt.cells) begin
              pkt.last_rd_cycle = cycle;
              reading[vc]       = null;
            end
          end
        end
      end

      // Eligibility as the DUT sees it in this cycle
      for (int vc = 0; vc < VCS; vc++) begin
        eligible_prev[vc] = head[vc].valid && (model_credit[vc] >= int'(head[vc].cells));
      end
      link_prev = link_up;

      // Credits
      if (!link_up) begin
        for (int vc = 0; vc < VCS; vc++) begin
          model_credit[vc] = 0;
        end
      end else if (tx_crd.valid) begin
        model_credit[tx_crd.vc] += int'(tx_crd.count);
      end
      low_prefix.push_back(((low_prefix.size() > 0) ? low_prefix[$] : 0) + (link_up ? 0 : 1));

      // Receiver
      if (prev_stall) begin
        check(tx_valid && (tx_beat === prev_beat), "tx beat changed or dropped while stalled");
      end
      prev_stall = tx_valid && !tx_ready;
      prev_beat  = tx_beat;
      if (tx_valid && tx_beat.last && !rx_last_seen) begin
        rx_last_seen       = 1'b1;
        rx_last_seen_cycle = cycle;
      end
      if (tx_valid && tx_ready) begin
        rx_beats.push_back(tx_beat);
        last_progress = cycle;
        if (tx_beat.last) begin
          if (expect_queue.size() == 0) begin
            check(1'b0, "packet on tx that was never started");
          end else begin
            tb_pkt pkt;
            pkt = expect_queue.pop_front();
            pkt.last_seen_cycle = rx_last_seen_cycle;
            check_packet(pkt);
            delivered++;
          end
          rx_beats.delete();
          rx_last_seen = 1'b0;
        end
      end

      // New packets
      if (generating && to_generate > 0 && $urandom_range(99) < packet_percent) begin
        int vc;
        vc = $urandom_range(vc_limit - 1);
        if (vc_queue[vc].size() < queue_limit) begin
          int poison_cell;
          int bytes;
          bytes       = random_bytes();
          poison_cell = -1;
          if ($urandom_range(99) < poison_percent) begin
            poison_cell = $urandom_range((bytes + CELL_BYTES - 1) / CELL_BYTES - 1);
          end
          vc_queue[vc].push_back(make_packet(vc, bytes, poison_cell));
          to_generate--;
        end
      end

      // Drive the next cycle
      for (int vc = 0; vc < VCS; vc++) begin
        ob_head_t next_head;
        next_head = '0;
        if (vc_queue[vc].size() > 0) begin
          next_head.valid = 1'b1;
          next_head.cells = cells_t'(vc_queue[vc][0].cells);
          next_head.bytes = len_t'(vc_queue[vc][0].bytes);
        end
        head[vc] <= next_head;
      end
      rd_beat <= return_slot[(cycle+1)%8];
      return_slot[(cycle+1)%8] = '0;
      tx_ready <= ($urandom_range(99) < ready_percent);
      begin
        crd_t next_crd;
        int   vc;
        int   count;
        next_crd = '0;
        vc       = $urandom_range(VCS - 1);
        count    = $urandom_range(16, 1);
        if (link_up && $urandom_range(
                99
            ) < credit_percent && model_credit[vc] + count <= CREDIT_CAP) begin
          next_crd.valid = 1'b1;
          next_crd.vc    = vc_t'(vc);
          next_crd.count = 5'(count);
        end
        tx_crd <= next_crd;
      end
      cycle++;
    end
  end

  // SCENARIOS
  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic run_traffic(int packets, int limit_cycles);
    longint begin_cycle;
    to_generate = packets;
    generating = 1'b1;
    begin_cycle = cycle;
    last_progress = cycle;
    while ((to_generate > 0 || expect_queue.size() > 0 || queued_packets() > 0) &&
           (cycle - last_progress < limit_cycles)) begin
      @(posedge clk);
    end
    generating = 1'b0;
    check(to_generate == 0 && expect_queue.size() == 0 && queued_packets() == 0, $sformatf(
          "traffic stalled after %0d cycles with %0d packets left",
          cycle - begin_cycle,
          to_generate + expect_queue.size() + queued_packets()
          ));
    wait_cycles(20);
  endtask

  function automatic int queued_packets();
    int total = 0;
    for (int vc = 0; vc < VCS; vc++) begin
      total += vc_queue[vc].size();
    end
    return total;
  endfunction

  task automatic set_defaults();
    ready_percent   = 70;
    credit_percent  = 40;
    poison_percent  = 0;
    packet_percent  = 30;
    vc_limit        = VCS;
    min_bytes       = GR_HDR_BYTES;
    max_bytes       = MAX_BYTES;
    even_beats_only = 1'b0;
    queue_limit     = 3;
  endtask

  // WATCHDOG
  initial begin
    #5_000_000;
    $display("%0d passed, %0d failed", pass_count, fail_count + 1);
    $fatal(1, "watchdog: the test did not finish");
  end

  initial begin
    byte unsigned check_string[];
    string        digits;

    // Reference CRC against the published check value of this CRC-16 variant
    digits       = "123456789";
    check_string = new[9];
    for (int index = 0; index < 9; index++) begin
      check_string[index] = digits[index];
    end
    check(ref_crc(check_string, 9) == 16'h29B1, "reference CRC check value");

    cfg        = '0;
    link_up    = 1'b0;
    tx_ready   = 1'b0;
    next_id    = 0;
    delivered  = 0;
    cycle      = 0;
    generating = 1'b0;
    set_defaults();
    reset_models();
    cfg.class_strict = CFG.classes'(1);
    wait_cycles(5);
    rst_n = 1'b1;
    wait_cycles(5);
    link_up = 1'b1;

    // Random traffic, endpoint port, class 0 strict
    $display("phase: random traffic");
    run_traffic(400, 3000);

    // Global port, hop phase increment, no strict classes, all ready
    $display("phase: global port");
    cfg.port_type[PORT] = 2'(GR_PORT_GLOBAL);
    cfg.class_strict    = '0;
    ready_percent       = 100;
    run_traffic(200, 3000);

    // Two strict classes and scarce credits so arbitration has choices
    $display("phase: strict classes, scarce credits");
    cfg.port_type[PORT] = 2'(GR_PORT_LOCAL);
    cfg.class_strict    = CFG.classes'(2'b11);
    credit_percent      = 10;
    packet_percent      = 60;
    queue_limit         = 4;
    run_traffic(300, 4000);
    set_defaults();

    // Poisoned cells
    $display("phase: poison");
    poison_percent = 30;
    run_traffic(150, 3000);
    set_defaults();

    // Link drops mid-packet
    $display("phase: link down");
    fork
      run_traffic(300, 6000);
      begin
        repeat (12) begin
          wait_cycles($urandom_range(200, 40));
          link_up = 1'b0;
          wait_cycles($urandom_range(30, 1));
          link_up = 1'b1;
        end
      end
    join

    // Throughput: back-to-back even-beat packets with plentiful credits
    $display("phase: throughput");
    cfg.class_strict = '0;
    ready_percent    = 100;
    credit_percent   = 100;
    packet_percent   = 0;
    even_beats_only  = 1'b1;
    min_bytes        = GR_HDR_BYTES;
    max_bytes        = 4 * CELL_BYTES;
    wait_cycles(60);
    begin
      int bubbles;
      int beats;
      for (int index = 0; index < 40; index++) begin
        vc_queue[index%VCS].push_back(make_packet(index % VCS, random_bytes(), -1));
      end
      while (!tx_valid) @(posedge clk);
      bubbles = 0;
      beats   = 0;
      @(negedge clk);
      while (queued_packets() > 0 || expect_queue.size() > 0) begin
        if (tx_valid) begin
          beats++;
        end else begin
          bubbles++;
        end
        @(negedge clk);
      end
      $display("throughput: %0d beats, %0d idle cycles", beats, bubbles);
      check(bubbles == 0, $sformatf(
            "throughput: %0d idle cycles between back-to-back packets", bubbles));
    end
    wait_cycles(20);

    // Latency on an idle port
    $display("phase: latency");
    begin
      longint enqueue_cycle;
      @(negedge clk);
      vc_queue[0].push_back(make_packet(0, GR_HDR_BYTES * 4, -1));
      @(negedge clk);
      enqueue_cycle = cycle;  // head is valid from this cycle
      while (!tx_valid) @(negedge clk);
      check(cycle - enqueue_cycle <= LATENCY_LIMIT, $sformatf(
            "latency %0d cycles from eligible to tvalid", cycle - enqueue_cycle));
      $display("latency: %0d cycles", cycle - enqueue_cycle);
    end
    wait_cycles(40);
    set_defaults();

    // Reset in mid-traffic, then traffic again
    $display("phase: reset under traffic");
    to_generate = 1000;
    generating  = 1'b1;
    wait_cycles(300);
    rst_n      = 1'b0;
    generating = 1'b0;
    wait_cycles(3);
    reset_models();
    check(!tx_valid && !rd.valid, "tx and rd quiet in reset");
    @(negedge clk);
    rst_n = 1'b1;
    run_traffic(200, 3000);

    $display("%0d packets delivered", delivered);
    check(delivered > 1000, "enough packets delivered");
    $display("%0d passed, %0d failed", pass_count, fail_count);
    if (fail_count != 0) begin
      $fatal(1, "tb_gr_egress: %0d checks failed", fail_count);
    end
    $finish;
  end

endmodule
