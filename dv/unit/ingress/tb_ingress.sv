// Unit testbench for gr_ingress with a link partner, a route responder and an input buffer model.
`include "gr_typedef.svh"

`ifndef TB_CFG
`define TB_CFG GR_CFG_FULL
`endif

module tb;

  import gr_pkg::*;

  localparam gr_cfg_t CFG = gr_pkg::`TB_CFG;
  localparam int unsigned PORTS = CFG.ports;
  localparam int unsigned PORT_W = gr_port_w(CFG);
  localparam int unsigned BEAT_BITS = CFG.beat_bits;
  localparam int unsigned BEAT_BYTES = gr_keep_w(CFG);
  localparam int unsigned CELL_BYTES = gr_cell_bytes(CFG);
  localparam int unsigned MAX_BYTES = gr_max_pkt_bytes(CFG);
  localparam int unsigned MAX_BEATS = CFG.max_pkt_cells * 2;
  localparam int unsigned VCS = gr_vcs(CFG);
  localparam int unsigned VPC = CFG.vcs_per_class;
  localparam int unsigned ROUTE_LAT = 4;
  localparam int unsigned CREDIT_CAP = 48;
  localparam int unsigned MY_PORT = 1;

  `GR_TYPEDEF_ALL(CFG)

  // DUT
  logic     clk;
  logic     rst_n;
  csr_cfg_t cfg;
  logic     init_done;
  logic     link_up;
  logic     port_ready;
  logic     rx_valid;
  logic     rx_ready;
  beat_t    rx_beat;
  crd_t     rx_crd;
  crd_t     crd_grant;
  logic     crd_enable;
  rt_req_t  rt_req;
  rt_rsp_t  rt_rsp;
  ib_cell_t ib_cell;
  ib_pkt_t  ib_pkt;
  drop_t    drop;
  crd_t     rx_rls;
  crd_t     crd_release;

  gr_ingress #(
      .CFG      (CFG),
      .beat_t   (beat_t),
      .crd_t    (crd_t),
      .rt_req_t (rt_req_t),
      .rt_rsp_t (rt_rsp_t),
      .ib_cell_t(ib_cell_t),
      .ib_pkt_t (ib_pkt_t),
      .drop_t   (drop_t),
      .csr_cfg_t(csr_cfg_t)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .port_index (PORT_W'(MY_PORT)),
      .cfg        (cfg),
      .init_done  (init_done),
      .link_up    (link_up),
      .port_ready (port_ready),
      .rx_valid   (rx_valid),
      .rx_ready   (rx_ready),
      .rx_beat    (rx_beat),
      .rx_crd     (rx_crd),
      .crd_grant  (crd_grant),
      .crd_enable (crd_enable),
      .rt_req     (rt_req),
      .rt_rsp     (rt_rsp),
      .ib_cell    (ib_cell),
      .ib_pkt     (ib_pkt),
      .drop       (drop),
      .rx_rls     (rx_rls),
      .crd_release(crd_release)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // SCORE
  int unsigned     passed;
  int unsigned     failed;
  longint unsigned cycle;

  function automatic void check(logic ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL at cycle %0d: %s", cycle, what);
    end
  endfunction

  // INDEPENDENT HEADER CRC
  function automatic logic [15:0] ref_crc(logic [127:0] header_bytes);
    logic [15:0] crc;
    crc = 16'hFFFF;
    for (int b = 0; b < 14; b++) begin
      crc = crc ^ {header_bytes[8*b+:8], 8'h00};
      for (int k = 0; k < 8; k++) begin
        crc = crc[15] ? ((crc << 1) ^ 16'h1021) : (crc << 1);
      end
    end
    return crc;
  endfunction

  // PACKETS
  typedef logic [BEAT_BITS-1:0] data_t;
  typedef logic [BEAT_BYTES-1:0] keep_t;

  typedef struct {
    data_t       data[$];
    keep_t       keep[$];
    logic        err[$];
    int unsigned vc;        // tuser VC
    logic        live;      // beat 0 sent with the link up
    logic        link_cut;  // link dropped in the middle
    int unsigned credited;  // cells the partner sent against credit
    // expectations filled in by the model
    int          cells;     // presented cells, -1 when set by the link cut
    logic        drop;
    gr_drop_e    cause;
    gr_hdr_t     hdr;
  } pkt_t;

  pkt_t sent            [$];  // live packets in order
  int   route_rsp_index;

  function automatic keep_t lanes(int unsigned count);
    keep_t mask;
    mask = '0;
    for (int i = 0; i < BEAT_BYTES; i++) mask[i] = (i < count);
    return mask;
  endfunction

  // Builds a well-formed packet of the given length, class and VC.
  function automatic pkt_t make_packet(int unsigned length, int unsigned cls, int unsigned phase);
    pkt_t                pkt;
    gr_hdr_t             hdr;
    logic        [127:0] hdr_bytes;
    int unsigned         beats;
    hdr           = gr_hdr_t'({$urandom, $urandom, $urandom});
    hdr.cls       = 2'(cls);
    hdr.vc        = 4'(cls * VPC + phase);
    hdr.hop_phase = 2'(phase);
    hdr.length    = 12'(length);
    hdr_bytes     = {$urandom, $urandom, $urandom, $urandom};
    hdr_bytes     = gr_hdr_pack(hdr_bytes, hdr);
    hdr.crc       = ref_crc(hdr_bytes);
    hdr_bytes     = gr_hdr_pack(hdr_bytes, hdr);
    beats         = (length + BEAT_BYTES - 1) / BEAT_BYTES;
    for (int i = 0; i < beats; i++) begin
      data_t word;
      for (int w = 0; w < BEAT_BITS / 32; w++) word[32*w+:32] = $urandom;
      if (i == 0) word[127:0] = hdr_bytes;
      pkt.data.push_back(word);
      pkt.keep.push_back((i == beats - 1) ? lanes(((length - 1) % BEAT_BYTES) + 1) : '1);
      pkt.err.push_back(1'b0);
    end
    pkt.vc       = cls * VPC + phase;
    pkt.live     = 1'b0;
    pkt.link_cut = 1'b0;
    pkt.credited = 0;
    return pkt;
  endfunction

  function automatic int unsigned cells_of(pkt_t pkt);
    return (pkt.data.size() + 1) / 2;
  endfunction

  // Rewrites beat 0 with a new header and a correct CRC.
  function automatic void set_header(ref pkt_t pkt, gr_hdr_t hdr);
    logic [127:0] hdr_bytes;
    hdr_bytes          = pkt.data[0][127:0];
    hdr_bytes          = gr_hdr_pack(hdr_bytes, hdr);
    hdr.crc            = ref_crc(hdr_bytes);
    pkt.data[0][127:0] = gr_hdr_pack(hdr_bytes, hdr);
  endfunction

  // REFERENCE MODEL
  // Expected presented cells and drop cause from the framing and drop rules; the route part of
  // the cause is added when the response is known.
  function automatic void model_packet(ref pkt_t pkt);
    gr_hdr_t     hdr;
    logic        hdr_bad;
    logic        framing;
    logic        causes     [GR_DROP_CAUSES];
    int unsigned length;
    int unsigned want_beats;
    int unsigned want_cells;
    int unsigned presented;

    hdr    = gr_hdr_unpack(pkt.data[0][127:0]);
    length = hdr.length;
    foreach (causes[i]) causes[i] = 1'b0;

    causes[GR_DROP_ERR] = pkt.err[pkt.err.size()-1];
    causes[GR_DROP_OVERRUN] = (pkt.credited < cells_of(pkt));
    causes[GR_DROP_CRC] = (ref_crc(pkt.data[0][127:0]) != hdr.crc);
    causes[GR_DROP_VC] = (hdr.vc != pkt.vc);
    causes[GR_DROP_CLASS] = (hdr.cls != hdr.vc / VPC);
    causes[GR_DROP_LENGTH] = (length < 16) || (length > MAX_BYTES);
    hdr_bad = causes[GR_DROP_CRC] || causes[GR_DROP_VC] || causes[GR_DROP_CLASS] ||
        causes[GR_DROP_LENGTH];

    want_beats = (length + BEAT_BYTES - 1) / BEAT_BYTES;
    want_cells = (length + CELL_BYTES - 1) / CELL_BYTES;
    framing = (pkt.data.size() != want_beats);
    for (int i = 0; i < pkt.data.size(); i++) begin
      keep_t want_keep;
      want_keep = (i == want_beats - 1) ? lanes(((length - 1) % BEAT_BYTES) + 1) : '1;
      if (pkt.keep[i] != want_keep) framing = 1'b1;
    end
    causes[GR_DROP_FRAMING] = framing;

    presented = hdr_bad ? 0 : cells_of(pkt);
    if (!hdr_bad && presented > want_cells) presented = want_cells;
    if (presented > pkt.credited) presented = pkt.credited;

    pkt.cells = pkt.link_cut ? -1 : presented;
    pkt.hdr   = hdr;
    pkt.drop  = 1'b0;
    pkt.cause = GR_DROP_ERR;
    if (pkt.link_cut) causes[GR_DROP_LINK] = 1'b1;
    for (int i = GR_DROP_CAUSES - 1; i >= 0; i--) begin
      if (causes[i]) begin
        pkt.drop  = 1'b1;
        pkt.cause = gr_drop_e'(i);
      end
    end
  endfunction

  // ROUTE RESPONDER
  rt_rsp_t route_rsp [        $];  // responses in request order
  rt_rsp_t route_pipe[ROUTE_LAT];

  function automatic rt_rsp_t random_route();
    rt_rsp_t r;
    r             = '0;
    r.valid       = 1'b1;
    r.drop        = ($urandom_range(0, 9) == 0);
    r.cause       = gr_drop_e'(GR_DROP_MISS + $urandom_range(0, 2));
    r.port        = PORT_W'($urandom_range(0, PORTS - 1));
    r.vc          = 4'($urandom_range(0, VCS - 1));
    r.nonmin      = 1'($urandom);
    r.inter_group = 8'($urandom);
    return r;
  endfunction

  int request_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < ROUTE_LAT; i++) route_pipe[i] <= '0;
    end else begin
      rt_rsp_t next;
      next = '0;
      if (rt_req.valid) begin
        next = random_route();
        route_rsp.push_back(next);
        if (request_count < sent.size()) begin
          check(rt_req.hdr == sent[request_count].hdr, $sformatf(
                "route request %0d carries the packet header", request_count));
        end else begin
          check(1'b0, "route request without a live packet");
        end
        request_count++;
      end
      route_pipe[0] <= next;
      for (int i = 1; i < ROUTE_LAT; i++) route_pipe[i] <= route_pipe[i-1];
    end
  end

  assign rt_rsp = route_pipe[ROUTE_LAT-1];

  // INPUT BUFFER MODEL: CREDIT GRANTS
  int ibuf_outstanding[VCS];
  logic grant_pause[VCS];
  int grant_rate;
  int grant_only_vc;

  always @(posedge clk) begin
    if (!rst_n || !crd_enable) begin
      for (int v = 0; v < VCS; v++) ibuf_outstanding[v] = 0;
    end else begin
      if (crd_grant.valid) ibuf_outstanding[crd_grant.vc] += crd_grant.count;
      if (ib_cell.valid) ibuf_outstanding[ib_cell.in_vc] -= 1;
      if (crd_release.valid) ibuf_outstanding[crd_release.vc] -= crd_release.count;
    end
  end

  always @(negedge clk) begin
    crd_grant <= '0;
    if (rst_n && crd_enable && ($urandom_range(0, 99) < grant_rate)) begin
      int v;
      int count;
      v     = (grant_only_vc >= 0) ? grant_only_vc : $urandom_range(0, VCS - 1);
      count = $urandom_range(1, 4);
      if (!grant_pause[v] && ibuf_outstanding[v] + count <= CREDIT_CAP) begin
        crd_grant.valid <= 1'b1;
        crd_grant.vc    <= 4'(v);
        crd_grant.count <= 5'(count);
      end
    end
  end

  // LINK PARTNER CREDITS
  int partner_credits[VCS];
  int grants_seen;

  always @(posedge clk) begin
    if (!rst_n || !link_up) begin
      for (int v = 0; v < VCS; v++) partner_credits[v] = 0;
    end else if (rx_crd.valid) begin
      partner_credits[rx_crd.vc] += rx_crd.count;
      grants_seen++;
    end
  end

  // Grants reach rx_crd one cycle after crd_grant, unless port_ready has fallen by then.
  crd_t grant_q;

  always @(posedge clk) begin
    if (rst_n) begin
      if (grant_q.valid && crd_enable && port_ready) begin
        check(rx_crd.valid && rx_crd.vc == grant_q.vc && rx_crd.count == grant_q.count,
              "grant forwarded to rx_crd one cycle later");
      end
    end
    grant_q <= crd_grant;
  end

  // CREDIT RELEASE FROM THE PARTNER
  // The partner gives back up to what it holds, or asks for more to check the clipping.
  crd_t releases_seen[$];
  longint releases_asked;
  longint releases_forwarded;

  always @(posedge clk) begin
    if (rst_n && crd_release.valid) begin
      releases_seen.push_back(crd_release);
      releases_forwarded += crd_release.count;
    end
  end

  // Drives one release record for a cycle and returns the count the buffer should see.
  task automatic send_release(int unsigned v, int unsigned count, output int unsigned expect_count);
    int unsigned held;
    @(negedge clk);
    held         = (partner_credits[v] > 0) ? partner_credits[v] : 0;
    expect_count = (link_up && crd_enable) ? ((count < held) ? count : held) : 0;
    rx_rls.valid = 1'b1;
    rx_rls.vc    = 4'(v);
    rx_rls.count = 5'(count);
    releases_asked += count;
    if (link_up) begin
      partner_credits[v] -= expect_count;
    end
    @(negedge clk);
    rx_rls = '0;
  endtask

  // OUTPUT MONITORS
  typedef struct {
    ib_cell_t        value;
    longint unsigned at;
  } obs_cell_t;

  typedef struct {
    ib_pkt_t         rec;
    longint unsigned at;
  } obs_rec_t;

  obs_cell_t       cells_seen     [$];
  obs_rec_t        recs_seen      [$];
  drop_t           drops_seen     [$];
  longint unsigned since_reset;
  longint unsigned last_cell_slot;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      since_reset    = 0;
      last_cell_slot = '1;
    end else begin
      if (ib_cell.valid) begin
        check(last_cell_slot != since_reset / 2, "two cells in one slot");
        last_cell_slot = since_reset / 2;
        cells_seen.push_back('{value: ib_cell, at: cycle});
      end
      if (ib_pkt.valid) recs_seen.push_back('{rec: ib_pkt, at: cycle});
      if (drop.valid) drops_seen.push_back(drop);
      since_reset++;
    end
  end

  // PARTNER DRIVER
  int   idle_percent;
  int   saved_idle;
  int   cut_after_beat;  // beat index of the next packet after which link_up drops, or -1
  int   cut_cycles;
  logic cut_flush;  // the MAC sends the rest of a cut packet while the link is down
  int   disable_after_beat;  // beat index of the next packet after which the port is disabled
  int   disable_hold;  // cycles the MAC keeps the next beat offered before the link falls

  task automatic send_beat(data_t data, keep_t keep, logic last, logic err, int unsigned vc);
    while ($urandom_range(0, 99) < idle_percent) @(negedge clk);
    rx_valid     = 1'b1;
    rx_beat.data = data;
    rx_beat.keep = keep;
    rx_beat.last = last;
    rx_beat.err  = err;
    rx_beat.vc   = 4'(vc);
    begin
      int waited;
      waited = 0;
      do begin
        @(posedge clk);
        waited++;
      end while (!rx_ready && waited < 1000);
      if (!rx_ready) begin
        check(1'b0, "rx_ready stuck low");
        $display("%0d passed, %0d failed", passed, failed);
        $fatal(1, "ingress unit test stalled");
      end
    end
    @(negedge clk);
    rx_valid = 1'b0;
    rx_beat  = 'x;
  endtask

  // Sends a packet. The partner spends one credit per cell while it has them; with
  // allow_overrun clear it first waits until it holds credits for every cell.
  task automatic send_packet(pkt_t pkt, logic allow_overrun = 1'b0);
    int unsigned cells;
    int          waited;
    logic        was_cut;
    cells   = cells_of(pkt);
    waited  = 0;
    was_cut = 1'b0;
    if (link_up && !allow_overrun) begin
      while (partner_credits[pkt.vc] < cells && waited < 4000) begin
        @(negedge clk);
        waited++;
      end
      check(partner_credits[pkt.vc] >= cells, "partner credits arrive");
    end
    pkt.live     = link_up && crd_enable;
    pkt.credited = 0;
    if (pkt.live) begin
      pkt.credited = (partner_credits[pkt.vc] < cells) ? partner_credits[pkt.vc] : cells;
      partner_credits[pkt.vc] -= pkt.credited;
      model_packet(pkt);
      sent.push_back(pkt);
    end
    // After a cut the MAC either abandons the packet or sends its rest while the link is
    // down. Either way the next packet after the link rises starts with its header beat.
    for (int i = 0; i < pkt.data.size(); i++) begin
      send_beat(pkt.data[i], pkt.keep[i], i == pkt.data.size() - 1, pkt.err[i], pkt.vc);
      if (i == disable_after_beat) begin
        pkt_t cut;
        cfg.port_en[MY_PORT] = 1'b0;
        cut = sent[sent.size()-1];
        cut.link_cut = 1'b1;
        model_packet(cut);
        sent[sent.size()-1] = cut;
        disable_after_beat  = -1;
        // rx_ready may still be high at the next edge, so the MAC waits one cycle first.
        @(negedge clk);
        rx_valid     = 1'b1;
        rx_beat.data = pkt.data[i+1];
        rx_beat.keep = pkt.keep[i+1];
        rx_beat.last = (i + 1 == pkt.data.size() - 1);
        rx_beat.err  = pkt.err[i+1];
        rx_beat.vc   = 4'(pkt.vc);
        repeat (disable_hold) begin
          @(posedge clk);
          check(!rx_ready && !port_ready, "disabled port takes no beat");
          @(negedge clk);
        end
        link_up  = 1'b0;
        rx_valid = 1'b0;
        rx_beat  = 'x;
        repeat (4) @(negedge clk);
        cfg.port_en[MY_PORT] = 1'b1;
        repeat (3) @(negedge clk);
        link_up = 1'b1;
        repeat (3) @(negedge clk);
        break;
      end
      if (i == cut_after_beat) begin
        pkt_t cut;
        link_up      = 1'b0;
        cut          = sent[sent.size()-1];
        cut.link_cut = 1'b1;
        model_packet(cut);
        sent[sent.size()-1] = cut;
        cut_after_beat = -1;
        was_cut = 1'b1;
        if (!cut_flush) break;
      end
    end
    if (was_cut) begin
      repeat (cut_cycles) @(negedge clk);
      link_up = 1'b1;
    end
  endtask

  // RANDOM PACKETS
  typedef enum int {
    K_GOOD,
    K_CRC,
    K_VC,
    K_CLASS,
    K_SHORT,
    K_LONG,
    K_EARLY_LAST,
    K_LATE_LAST,
    K_KEEP_LAST,
    K_KEEP_MIDDLE,
    K_ERR,
    K_ERR_MIDDLE,
    K_CRC_AND_ERR,
    K_KINDS
  } kind_e;

  int kind_seen[K_KINDS];

  function automatic int unsigned random_length();
    case ($urandom_range(
        0, 3
    ))
      0: return ($urandom_range(0, 3) == 0) ? 16 : $urandom_range(16, BEAT_BYTES);
      1: return $urandom_range(16, 2 * CELL_BYTES);
      2: return MAX_BYTES - $urandom_range(0, BEAT_BYTES);
      default: return $urandom_range(16, MAX_BYTES);
    endcase
  endfunction

  function automatic pkt_t random_packet(kind_e kind);
    pkt_t        pkt;
    gr_hdr_t     hdr;
    int unsigned cls;
    int unsigned length;
    cls    = $urandom_range(0, CFG.classes - 1);
    length = random_length();
    if (kind == K_KEEP_MIDDLE || kind == K_ERR_MIDDLE) begin
      length = $urandom_range(2 * BEAT_BYTES + 1, MAX_BYTES);
    end
    if (kind == K_EARLY_LAST) length = $urandom_range(BEAT_BYTES + 1, MAX_BYTES);
    pkt = make_packet(length, cls, $urandom_range(0, VPC - 1));
    hdr = gr_hdr_unpack(pkt.data[0][127:0]);
    case (kind)
      K_CRC, K_CRC_AND_ERR: begin
        int bit_index;
        bit_index = $urandom_range(0, 127);
        pkt.data[0][bit_index] = !pkt.data[0][bit_index];
        if (kind == K_CRC_AND_ERR) pkt.err[pkt.err.size()-1] = 1'b1;
      end
      K_VC: pkt.vc = (pkt.vc + $urandom_range(1, VCS - 1)) % VCS;
      K_CLASS: begin
        hdr.vc = 4'((hdr.vc + VPC * $urandom_range(1, CFG.classes - 1)) % VCS);
        pkt.vc = hdr.vc;
        set_header(pkt, hdr);
      end
      K_SHORT: begin
        hdr.length = ($urandom_range(0, 1) == 0) ? 12'd15 : 12'($urandom_range(0, 15));
        set_header(pkt, hdr);
        while (pkt.data.size() > 1) begin
          void'(pkt.data.pop_back());
          void'(pkt.keep.pop_back());
          void'(pkt.err.pop_back());
        end
        pkt.keep[0] = lanes(BEAT_BYTES);
      end
      K_LONG: begin
        hdr.length = ($urandom_range(0, 1) == 0) ? 12'(MAX_BYTES + 1) :
            12'($urandom_range(MAX_BYTES + 1, 4095));
        set_header(pkt, hdr);
      end
      K_EARLY_LAST: begin
        int keep_beats;
        keep_beats = $urandom_range(1, pkt.data.size() - 1);
        while (pkt.data.size() > keep_beats) begin
          void'(pkt.data.pop_back());
          void'(pkt.keep.pop_back());
          void'(pkt.err.pop_back());
        end
      end
      K_LATE_LAST: begin
        int extra;
        extra = $urandom_range(1, 3);
        pkt.keep[pkt.keep.size()-1] = '1;
        for (int i = 0; i < extra; i++) begin
          data_t word;
          for (int w = 0; w < BEAT_BITS / 32; w++) word[32*w+:32] = $urandom;
          pkt.data.push_back(word);
          pkt.keep.push_back('1);
          pkt.err.push_back(1'b0);
        end
      end
      K_KEEP_LAST: begin
        pkt.keep[pkt.keep.size()-1] = pkt.keep[pkt.keep.size()-1] ^
            keep_t'(1 << $urandom_range(1, BEAT_BYTES - 1));
      end
      K_KEEP_MIDDLE: pkt.keep[1] = pkt.keep[1] ^ keep_t'(1 << $urandom_range(0, BEAT_BYTES - 1));
      K_ERR: pkt.err[pkt.err.size()-1] = 1'b1;
      K_ERR_MIDDLE: pkt.err[1] = 1'b1;
      default: ;
    endcase
    kind_seen[kind]++;
    return pkt;
  endfunction

  // RECONCILIATION
  // Walks the live packets in order and matches the cells, records and drops seen.
  int checked_packets;

  task automatic reconcile();
    while (sent.size() != 0) begin
      pkt_t            pkt;
      rt_rsp_t         route;
      int              cells;
      logic            dropped;
      gr_drop_e        cause;
      longint unsigned last_cell_at;

      pkt = sent.pop_front();
      if (route_rsp.size() == 0) begin
        check(1'b0, "no route request for a live packet");
        continue;
      end
      route = route_rsp.pop_front();
      request_count--;

      // Cells
      cells = pkt.cells;
      if (cells < 0) begin
        cells = 0;
        while (cells < cells_of(
            pkt
        ) && cells < cells_seen.size() && cells_seen[cells].value.data[BEAT_BITS-1:0] ==
            pkt.data[2*cells] && cells_seen[cells].value.first == (cells == 0)) begin
          cells++;
        end
      end
      last_cell_at = 0;
      if ($test$plusargs("debug")) begin
        $display(
            "pkt %0d: beats %0d cells %0d credited %0d drop %0b cause %s cut %0b seen %0d first %h",
            checked_packets, pkt.data.size(), cells, pkt.credited, pkt.drop, pkt.cause.name(),
            pkt.link_cut, cells_seen.size(), pkt.data[0][31:0]);
        foreach (cells_seen[j])
        $display(
            "   seen %0d first %0b last %0b at %0d data %h",
            j,
            cells_seen[j].value.first,
            cells_seen[j].value.last,
            cells_seen[j].at,
            cells_seen[j].value.data[31:0]
        );
      end
      for (int i = 0; i < cells; i++) begin
        obs_cell_t seen;
        logic      last;
        if (cells_seen.size() == 0) begin
          check(1'b0, $sformatf("packet %0d cell %0d missing", checked_packets, i));
          break;
        end
        seen = cells_seen.pop_front();
        last = (2 * i + 2 >= pkt.data.size());
        check(seen.value.data[BEAT_BITS-1:0] == pkt.data[2*i], $sformatf(
              "packet %0d cell %0d beat 0 data", checked_packets, i));
        if (2 * i + 1 < pkt.data.size()) begin
          check(seen.value.data[2*BEAT_BITS-1:BEAT_BITS] == pkt.data[2*i+1], $sformatf(
                "packet %0d cell %0d beat 1 data", checked_packets, i));
        end
        check(
            seen.value.first == (i == 0) && seen.value.last == last &&
              seen.value.in_vc == 4'(pkt.vc),
            $sformatf("packet %0d cell %0d flags", checked_packets, i));
        last_cell_at = seen.at;
      end

      // Final drop decision: lowest cause of the packet and its route response
      dropped = pkt.drop || route.drop;
      cause   = pkt.drop ? pkt.cause : route.cause;
      if (pkt.drop && route.drop && route.cause < pkt.cause) cause = route.cause;

      if (cells > 0) begin
        if (recs_seen.size() == 0) begin
          check(1'b0, $sformatf("packet %0d record missing", checked_packets));
        end else begin
          obs_rec_t seen;
          seen = recs_seen.pop_front();
          check(seen.at > last_cell_at, "record after the last cell");
          check(seen.rec.drop == dropped, $sformatf(
                "packet %0d record drop %0b want %0b", checked_packets, seen.rec.drop, dropped));
          check(
              32'(seen.rec.cells) == cells && seen.rec.in_vc == 4'(pkt.vc) &&
                seen.rec.bytes == pkt.hdr.length,
              $sformatf(
              "packet %0d record cells %0d want %0d", checked_packets, seen.rec.cells, cells));
          if (!dropped) begin
            check(
                seen.rec.port == route.port && seen.rec.vc == route.vc &&
                  seen.rec.nonmin == route.nonmin && seen.rec.inter_group == route.inter_group,
                $sformatf("packet %0d record route fields", checked_packets));
          end
        end
      end
      if (dropped) begin
        if (drops_seen.size() == 0) begin
          check(1'b0, $sformatf("packet %0d drop missing", checked_packets));
        end else begin
          drop_t seen;
          seen = drops_seen.pop_front();
          check(seen.cause == cause, $sformatf(
                "packet %0d cause %s want %s", checked_packets, seen.cause.name(), cause.name()));
          check(seen.cls == pkt.hdr.cls, $sformatf(
                "packet %0d drop class %0d want header class %0d",
                checked_packets,
                seen.cls,
                pkt.hdr.cls
                ));
        end
      end
      checked_packets++;
    end
    check(cells_seen.size() == 0, $sformatf("%0d unexpected cells", cells_seen.size()));
    check(recs_seen.size() == 0, $sformatf("%0d unexpected records", recs_seen.size()));
    check(drops_seen.size() == 0, $sformatf("%0d unexpected drops", drops_seen.size()));
    check(route_rsp.size() == 0, $sformatf("%0d unexpected route requests", route_rsp.size()));
    cells_seen.delete();
    recs_seen.delete();
    drops_seen.delete();
    route_rsp.delete();
    request_count = 0;
  endtask

  // Lets everything in flight land, then checks that the partner and the buffer agree on
  // every VC's outstanding credits.
  task automatic quiesce_and_check();
    int saved_rate;
    saved_rate = grant_rate;
    grant_rate = 0;
    repeat (60) @(negedge clk);
    reconcile();
    if (link_up && crd_enable) begin
      for (int v = 0; v < VCS; v++) begin
        check(partner_credits[v] == ibuf_outstanding[v], $sformatf(
              "VC %0d partner holds %0d credits, buffer counts %0d",
              v,
              partner_credits[v],
              ibuf_outstanding[v]
              ));
      end
    end
    grant_rate = saved_rate;
  endtask

  // MAIN
  initial begin
    passed             = 0;
    failed             = 0;
    cycle              = 0;
    grants_seen        = 0;
    request_count      = 0;
    checked_packets    = 0;
    idle_percent       = 20;
    grant_rate         = 30;
    cut_after_beat     = -1;
    disable_after_beat = -1;
    disable_hold       = 1;
    cut_cycles         = 20;
    cut_flush          = 1'b0;
    foreach (grant_pause[v]) grant_pause[v] = 1'b0;
    grant_only_vc = -1;
    foreach (kind_seen[k]) kind_seen[k] = 0;
    rst_n                = 1'b1;
    init_done            = 1'b0;
    link_up              = 1'b0;
    rx_valid             = 1'b1;
    rx_beat              = '0;
    rx_rls               = '0;
    releases_asked       = 0;
    releases_forwarded   = 0;
    cfg                  = '0;
    cfg.port_en[MY_PORT] = 1'b1;
    // Reset is asserted with an edge, so a random start state is cleared at once.
    #1 rst_n = 1'b0;

    // Reset: nothing is accepted while reset is held or before initialization ends.
    repeat (4) begin
      @(posedge clk);
      check(!rx_ready, "rx_ready low in reset");
    end
    @(negedge clk);
    rst_n    = 1'b1;
    rx_valid = 1'b0;
    repeat (6) begin
      @(posedge clk);
      check(!rx_ready && !port_ready && !crd_enable, "closed before init_done");
    end
    @(negedge clk);
    init_done = 1'b1;
    repeat (3) @(negedge clk);
    check(port_ready, "port_ready after init_done");
    check(!crd_enable, "no credits while the link is down");

    // Beats are taken and dropped while the link is down.
    begin
      pkt_t pkt;
      pkt = random_packet(K_GOOD);
      send_packet(pkt);
      repeat (20) @(negedge clk);
      check(cells_seen.size() == 0 && drops_seen.size() == 0 && route_rsp.size() == 0,
            "a packet on a down link leaves no trace");
    end

    link_up = 1'b1;
    repeat (5) @(negedge clk);
    check(crd_enable, "credits enabled with the link up");

    // Well-formed traffic
    for (int n = 0; n < 150; n++) send_packet(random_packet(K_GOOD));
    quiesce_and_check();

    // Every drop cause the ingress decides, mixed with good packets
    for (int n = 0; n < 600; n++) begin
      kind_e kind;
      kind = ($urandom_range(0, 2) == 0) ? K_GOOD : kind_e'($urandom_range(1, K_KINDS - 1));
      if (n % 50 == 0) idle_percent = $urandom_range(0, 60);
      send_packet(random_packet(kind));
    end
    quiesce_and_check();

    // Overrun: no credit at all, then credit for only part of the packet
    for (int n = 0; n < 20; n++) begin
      pkt_t pkt;
      int   v;
      pkt = random_packet(K_GOOD);
      v = pkt.vc;
      grant_pause[v] = 1'b1;
      repeat (4) @(negedge clk);
      if (n % 2 == 0) begin
        // Spend the VC's credits so that the next packet finds none.
        while (partner_credits[v] > 0) begin
          pkt_t filler;
          filler = make_packet($urandom_range(16, BEAT_BYTES), v / VPC, v % VPC);
          if (cells_of(filler) > partner_credits[v]) break;
          send_packet(filler);
        end
        send_packet(pkt, 1'b1);
      end else begin
        pkt_t long_pkt;
        long_pkt = make_packet(MAX_BYTES, v / VPC, v % VPC);
        send_packet(long_pkt, 1'b1);
      end
      repeat (10) @(negedge clk);
      grant_pause[v] = 1'b0;
      quiesce_and_check();
    end

    // Overrun on the first cell, with credit arriving for the later cells: the rest of the
    // packet stays discarded. The partner has broken the credit protocol, so the link is
    // cycled afterwards to bring both ends back to zero. The packet is sent without idle
    // cycles, because a late beat 0 would meet the delayed grant and not overrun at all.
    saved_idle   = idle_percent;
    idle_percent = 0;
    for (int n = 0; n < 6; n++) begin
      pkt_t pkt;
      int   v;
      pkt = make_packet(MAX_BYTES, $urandom_range(0, CFG.classes - 1), 0);
      v = pkt.vc;
      link_up = 1'b0;
      foreach (grant_pause[k]) grant_pause[k] = 1'b1;
      repeat (4) @(negedge clk);
      link_up = 1'b1;
      repeat (4) @(negedge clk);
      fork
        begin
          repeat (8) @(negedge clk);
          grant_only_vc  = v;
          grant_pause[v] = 1'b0;
        end
      join_none
      send_packet(pkt, 1'b1);
      repeat (10) @(negedge clk);
      grant_only_vc = -1;
      foreach (grant_pause[k]) grant_pause[k] = 1'b0;
      link_up = 1'b0;
      repeat (4) @(negedge clk);
      link_up = 1'b1;
      repeat (4) @(negedge clk);
      quiesce_and_check();
    end
    idle_percent = saved_idle;

    // Link down after three or four beats of a longest packet on VC 0. The MAC abandons it,
    // and after the link rises sends a two-cell packet on VC 0 and one on VC 1. Both must be
    // delivered whole, with their credits back in step.
    cut_flush = 1'b0;
    for (int n = 0; n < 4; n++) begin
      pkt_t pkt;
      pkt = make_packet(MAX_BYTES, 0, 0);
      cut_after_beat = 2 + n % 2;
      cut_cycles = 100;
      send_packet(pkt);
      repeat (100) @(negedge clk);
      check(crd_enable, "credits enabled again after the link returns");
      if (n < 2) begin
        send_packet(make_packet(2 * CELL_BYTES, 0, 0));
        send_packet(make_packet(2 * CELL_BYTES, 0, 1));
      end else begin
        send_packet(make_packet(2 * CELL_BYTES, 0, 1));
        send_packet(make_packet(2 * CELL_BYTES, 0, 0));
      end
      check(sent.size() == 3, "three live packets around the link drop");
      quiesce_and_check();
    end

    // Link down in the middle of a packet, then traffic again
    for (int n = 0; n < 12; n++) begin
      pkt_t pkt;
      pkt = make_packet(MAX_BYTES - $urandom_range(0, CELL_BYTES),
                        $urandom_range(0, CFG.classes - 1), 0);
      cut_after_beat = $urandom_range(0, pkt.data.size() - 2);
      cut_cycles = $urandom_range(4, 30);
      cut_flush = (n % 2 == 1);
      send_packet(pkt);
      wait (link_up);
      repeat (6) @(negedge clk);
      check(crd_enable, "credits enabled again after the link returns");
      for (int k = 0; k < 10; k++)
      send_packet(random_packet(
                  kind_e'($urandom_range(0, 2) == 0 ? $urandom_range(1, K_KINDS - 1) : K_GOOD)));
      quiesce_and_check();
    end

    // Credit release: records within what the partner holds pass through, larger ones are
    // clipped to it, and none pass while the link is down.
    grant_rate = 0;
    repeat (40) @(negedge clk);
    releases_seen.delete();
    for (int n = 0; n < 60; n++) begin
      int unsigned v;
      int unsigned count;
      int unsigned expect_count;
      v     = $urandom_range(0, VCS - 1);
      count = (n % 3 == 0) ? $urandom_range(1, 16) : $urandom_range(1, 4);
      if (n % 10 == 9) begin
        for (int k = 0; k < 3 && partner_credits[v] > 0; k++) begin
          send_packet(make_packet(CELL_BYTES, v / VPC, v % VPC));
        end
      end
      send_release(v, count, expect_count);
      repeat (3) @(negedge clk);
      if (expect_count == 0) begin
        check(releases_seen.size() == 0, $sformatf(
              "release of %0d on VC %0d with nothing outstanding was forwarded", count, v));
      end else begin
        check(
            releases_seen.size() == 1 && releases_seen[0].vc == 4'(v) &&
                  releases_seen[0].count == 5'(expect_count),
            $sformatf(
            "release of %0d on VC %0d: %0d records, want one of %0d",
            count,
            v,
            releases_seen.size(),
            expect_count
            ));
      end
      releases_seen.delete();
      if (n % 20 == 19) begin
        grant_rate = 30;
        repeat (200) @(negedge clk);
        grant_rate = 0;
        repeat (20) @(negedge clk);
      end
    end
    quiesce_and_check();

    // Releases during traffic, never more than the partner holds
    grant_rate = 30;
    fork
      begin : release_traffic
        for (int k = 0; k < 150; k++) send_packet(random_packet(K_GOOD));
      end
      begin : release_driver
        repeat (300) begin
          int unsigned v;
          int unsigned expect_count;
          repeat ($urandom_range(2, 12)) @(negedge clk);
          v = $urandom_range(0, VCS - 1);
          if (partner_credits[v] > 8) begin
            send_release(v, $urandom_range(
                         1, (partner_credits[v] > 24) ? 16 : partner_credits[v] - 8), expect_count);
          end
        end
      end
    join
    quiesce_and_check();
    releases_seen.delete();

    // Releases while the link is down are ignored.
    @(negedge clk);
    link_up = 1'b0;
    repeat (3) @(negedge clk);
    for (int n = 0; n < 10; n++) begin
      int unsigned expect_count;
      send_release($urandom_range(0, VCS - 1), $urandom_range(1, 16), expect_count);
    end
    repeat (3) @(negedge clk);
    check(releases_seen.size() == 0, "release forwarded while the link was down");
    link_up = 1'b1;
    repeat (4) @(negedge clk);
    for (int k = 0; k < 20; k++) send_packet(random_packet(K_GOOD));
    quiesce_and_check();
    releases_seen.delete();
    check(releases_forwarded > 0 && releases_forwarded < releases_asked, $sformatf(
          "%0d credits asked back, %0d forwarded", releases_asked, releases_forwarded));

    // Port disable: port_ready falls, so the MAC takes the link down, and both ends start
    // again from zero credits when the port is enabled.
    @(negedge clk);
    cfg.port_en[MY_PORT] = 1'b0;
    repeat (2) @(negedge clk);
    check(!port_ready && !crd_enable, "disabled port is closed");
    link_up = 1'b0;
    repeat (4) @(negedge clk);
    cfg.port_en[MY_PORT] = 1'b1;
    repeat (2) @(negedge clk);
    check(port_ready && !crd_enable, "enabled port waits for the link");
    link_up = 1'b1;
    repeat (3) @(negedge clk);
    check(crd_enable, "credits enabled once the link is up");
    for (int k = 0; k < 20; k++) send_packet(random_packet(K_GOOD));
    quiesce_and_check();

    // Port disable in the middle of a longest packet. The MAC keeps the next beat offered,
    // which must not be taken, until it takes the link down and abandons the packet. The
    // packet ends as a LINK drop with the cells taken before the disable.
    for (int n = 0; n < 8; n++) begin
      pkt_t        pkt;
      int unsigned length;
      int unsigned cls;
      int unsigned class_vc;
      length = MAX_BYTES - $urandom_range(0, CELL_BYTES);
      cls = $urandom_range(0, CFG.classes - 1);
      class_vc = $urandom_range(0, VPC - 1);
      pkt = make_packet(length, cls, class_vc);
      disable_after_beat = $urandom_range(0, pkt.data.size() - 2);
      disable_hold = $urandom_range(1, 40);
      send_packet(pkt);
      for (int k = 0; k < 10; k++)
      send_packet(random_packet(
                  kind_e'($urandom_range(0, 2) == 0 ? $urandom_range(1, K_KINDS - 1) : K_GOOD)));
      quiesce_and_check();
    end

    // A port that is not enabled takes nothing, link up or down.
    @(negedge clk);
    cfg.port_en[MY_PORT] = 1'b0;
    repeat (2) @(negedge clk);
    rx_valid = 1'b1;
    rx_beat = '0;
    rx_beat.last = 1'b1;
    for (int k = 0; k < 60; k++) begin
      if (k == 30) link_up = 1'b0;
      @(posedge clk);
      check(!rx_ready, "rx_ready low on a port that is not enabled");
      @(negedge clk);
    end
    rx_valid = 1'b0;
    cfg.port_en[MY_PORT] = 1'b1;
    repeat (3) @(negedge clk);
    check(port_ready, "port ready again after the enable");
    link_up = 1'b1;
    repeat (3) @(negedge clk);
    check(cells_seen.size() == 0 && drops_seen.size() == 0 && route_rsp.size() == 0,
          "beats offered to a port that is not enabled leave no trace");
    for (int k = 0; k < 20; k++) send_packet(random_packet(K_GOOD));
    quiesce_and_check();

    // Reset in the middle of traffic. The MAC sees port_ready fall and takes the link down,
    // so both ends restart from zero credits. A beat is offered from the first cycle after
    // reset and must wait for init_done.
    fork
      begin : traffic
        forever send_packet(random_packet(K_GOOD));
      end
    join_none
    repeat ($urandom_range(100, 300)) @(negedge clk);
    disable fork;
    rst_n     = 1'b0;
    init_done = 1'b0;
    link_up   = 1'b0;
    rx_valid  = 1'b1;
    rx_beat   = '0;
    @(posedge clk);
    check(!rx_ready && !ib_cell.valid && !ib_pkt.valid && !drop.valid && !rx_crd.valid, $sformatf(
          "outputs idle in reset (ready %b cell %b pkt %b drop %b crd %b)",
          rx_ready,
          ib_cell.valid,
          ib_pkt.valid,
          drop.valid,
          rx_crd.valid
          ));
    sent.delete();
    cells_seen.delete();
    recs_seen.delete();
    drops_seen.delete();
    route_rsp.delete();
    request_count = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (5) begin
      @(posedge clk);
      check(!rx_ready, "nothing accepted after reset before init_done");
    end
    @(negedge clk);
    init_done = 1'b1;
    rx_valid  = 1'b0;
    begin
      pkt_t pkt;
      pkt = random_packet(K_GOOD);
      send_packet(pkt);
    end
    repeat (10) @(negedge clk);
    check(cells_seen.size() == 0 && drops_seen.size() == 0 && route_rsp.size() == 0,
          "a packet before the link comes up leaves no trace");
    link_up = 1'b1;
    repeat (4) @(negedge clk);
    for (int k = 0; k < 40; k++)
    send_packet(random_packet(
                kind_e'($urandom_range(0, 2) == 0 ? $urandom_range(1, K_KINDS - 1) : K_GOOD)));
    quiesce_and_check();

    for (int k = 0; k < K_KINDS; k++) begin
      check(kind_seen[k] > 0, $sformatf("packet kind %0d exercised", k));
    end
    check(checked_packets > 800, $sformatf("%0d packets checked", checked_packets));

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "ingress unit test failed");
    $finish;
  end

endmodule
