// Receive side of one port: header checks, segmentation into cells and link credits.
module gr_ingress #(
    parameter gr_pkg::gr_cfg_t CFG = gr_pkg::GR_CFG_FULL,
    parameter type beat_t = logic,
    parameter type crd_t = logic,
    parameter type rt_req_t = logic,
    parameter type rt_rsp_t = logic,
    parameter type ib_cell_t = logic,
    parameter type ib_pkt_t = logic,
    parameter type drop_t = logic,
    parameter type csr_cfg_t = logic,
    localparam int unsigned PORT_W = gr_pkg::gr_port_w(CFG)
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic     [PORT_W-1:0] port_index,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the port enables of the shared configuration are used here.
    input  csr_cfg_t              cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                  init_done,
    input  logic                  link_up,
    output logic                  port_ready,
    input  logic                  rx_valid,
    output logic                  rx_ready,
    input  beat_t                 rx_beat,
    output crd_t                  rx_crd,
    input  crd_t                  crd_grant,
    output logic                  crd_enable,
    output rt_req_t               rt_req,
    input  rt_rsp_t               rt_rsp,
    output ib_cell_t              ib_cell,
    output ib_pkt_t               ib_pkt,
    output drop_t                 drop,
    input  crd_t                  rx_rls,
    output crd_t                  crd_release
);

  import gr_pkg::*;

  // SIZES
  localparam int unsigned BEAT_BITS = CFG.beat_bits;
  localparam int unsigned BEAT_BYTES = gr_keep_w(CFG);
  localparam int unsigned BEAT_SHIFT = $clog2(BEAT_BYTES);
  localparam int unsigned CELL_BYTES = gr_cell_bytes(CFG);
  localparam int unsigned CELL_SHIFT = $clog2(CELL_BYTES);
  localparam int unsigned MAX_BYTES = gr_max_pkt_bytes(CFG);
  localparam int unsigned MAX_BEATS = CFG.max_pkt_cells * CFG.cell_beats;
  localparam int unsigned BEAT_IDX_W = $clog2(MAX_BEATS) + 1;
  localparam int unsigned CELLS_W = gr_cells_w(CFG);
  localparam int unsigned VCS = gr_vcs(CFG);
  localparam int unsigned CRD_W = gr_ibuf_count_w(CFG);
  localparam int unsigned END_DEPTH = 4;
  localparam int unsigned RSP_DEPTH = 4;
  localparam int unsigned REQ_COUNT_W = 3;

  if (CFG.cell_beats != 2) begin : g_bad_cell
    $error("gr_ingress: segmentation assumes two beats per cell");
  end

  if (BEAT_BITS < GR_HDR_BITS) begin : g_bad_beat
    $error("gr_ingress: the header must fit in beat 0");
  end

  typedef logic [GR_VC_W-1:0] vc_t;
  typedef logic [CELLS_W-1:0] cells_t;
  typedef logic [GR_LEN_W-1:0] len_t;
  typedef logic [BEAT_IDX_W-1:0] beat_idx_t;
  typedef logic [BEAT_BYTES-1:0] keep_t;
  typedef logic [CRD_W-1:0] credit_t;

  // HEADER CRC TABLE
  localparam int unsigned CRC_BITS = 8 * GR_CRC_BYTES;

  typedef logic [CRC_BITS-1:0] crc_data_t;

  function automatic logic [15:0] crc_serial(crc_data_t data);
    logic [15:0] state;
    state = GR_CRC_INIT;
    for (int byte_index = 0; byte_index < GR_CRC_BYTES; byte_index++) begin
      for (int bit_index = 7; bit_index >= 0; bit_index--) begin
        state = {state[14:0], 1'b0} ^
            ((state[15] ^ data[8*byte_index+bit_index]) ? GR_CRC_POLY : 16'h0000);
      end
    end
    return state;
  endfunction

  function automatic logic [15:0][CRC_BITS-1:0] crc_masks();
    logic [15:0][CRC_BITS-1:0] masks;
    logic [15:0] column;
    for (int data_bit = 0; data_bit < CRC_BITS; data_bit++) begin
      column = crc_serial(crc_data_t'(1) << data_bit) ^ crc_serial('0);
      for (int crc_bit = 0; crc_bit < 16; crc_bit++) begin
        masks[crc_bit][data_bit] = column[crc_bit];
      end
    end
    return masks;
  endfunction

  localparam logic [15:0][CRC_BITS-1:0] CRC_MASK = crc_masks();
  localparam logic [15:0] CRC_BASE = crc_serial('0);

  typedef enum logic [1:0] {
    PKT_IDLE,
    PKT_LIVE,
    PKT_SILENT
  } pkt_state_e;

  typedef struct packed {
    logic                  presented;
    logic                  dropped;
    gr_drop_e              cause;
    logic [GR_CLASS_W-1:0] cls;        // header class
    vc_t                   in_vc;
    cells_t                cells;
    len_t                  bytes;
  } end_rec_t;

  function automatic gr_drop_e first_cause(gr_drop_e a, gr_drop_e b);
    return (a < b) ? a : b;
  endfunction

  // PORT STATE
  // The datapath enable follows port_ready, a cycle behind rx_ready, so a beat taken in the
  // last cycle of rx_ready before a disable is still checked and routed as an enabled one.
  logic phase_q;
  logic enable_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q    <= 1'b0;
      enable_q   <= 1'b0;
      port_ready <= 1'b0;
    end else begin
      phase_q    <= !phase_q;
      enable_q   <= link_up && port_ready;
      port_ready <= cfg.port_en[port_index] && init_done;
    end
  end

  assign crd_enable = enable_q;

  // ACCEPT
  // The first beat of a cell is taken only in the second cycle of a slot and the second beat
  // only in the first, so every cell completes in the first cycle of a slot. A one-beat cell
  // costs a cycle of tready before the next packet.
  logic      accept;
  logic      half_q;
  logic      half_d;
  beat_idx_t beat_idx_q;

  // The MAC abandons a packet when link_up falls and starts the next one with a header beat
  // after it rises. Beats offered while the link is down are taken off the stream and ignored,
  // and the beat count restarts, so the first beat after the rise is always beat 0.
  assign accept = rx_valid && rx_ready && link_up;
  assign half_d = !link_up ? 1'b0 : (accept ? (!rx_beat.last && !half_q) : half_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_ready   <= 1'b0;
      half_q     <= 1'b0;
      beat_idx_q <= '0;
    end else begin
      if (cfg.port_en[port_index]) begin
        rx_ready <= init_done && (half_d ? phase_q : !phase_q);
      end else begin
        rx_ready <= 1'b0;
      end
      half_q <= half_d;
      if (!link_up) begin
        beat_idx_q <= '0;
      end else if (accept) begin
        if (rx_beat.last) begin
          beat_idx_q <= '0;
        end else if (beat_idx_q != '1) begin
          beat_idx_q <= beat_idx_q + 1'b1;
        end
      end
    end
  end

  // BEAT CAPTURE
  logic [  BEAT_BITS-1:0] lo_q;
  logic [  BEAT_BITS-1:0] hi_q;
  logic [GR_HDR_BITS-1:0] hdr_raw_q;
  vc_t                    in_vc_q;

  // A one-beat cell carries a zero upper half, so the cell RAM's check bits
  // are computed over defined data.
  always_ff @(posedge clk) begin
    if (accept && !half_q) begin
      lo_q <= rx_beat.data;
      hi_q <= '0;
    end
    if (accept && half_q) begin
      hi_q <= rx_beat.data;
    end
    if (accept && (beat_idx_q == '0)) begin
      hdr_raw_q <= rx_beat.data[GR_HDR_BITS-1:0];
      in_vc_q   <= rx_beat.vc;
    end
  end

  // CHECK STAGE REGISTERS
  logic      chk_valid_q;
  logic      chk_first_q;
  logic      chk_last_q;
  logic      chk_err_q;
  keep_t     chk_keep_q;
  beat_idx_t chk_idx_q;
  logic      tail_pending_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_valid_q    <= 1'b0;
      chk_first_q    <= 1'b0;
      chk_last_q     <= 1'b0;
      tail_pending_q <= 1'b0;
    end else begin
      chk_valid_q    <= accept;
      chk_first_q    <= accept && (beat_idx_q == '0);
      chk_last_q     <= accept && rx_beat.last;
      tail_pending_q <= accept && !half_q && rx_beat.last;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      chk_err_q  <= rx_beat.err;
      chk_keep_q <= rx_beat.keep;
      chk_idx_q  <= beat_idx_q;
    end
  end

  // HEADER CHECKS
  // The checks start on beat 0 as it is accepted, and their partial results are captured
  // with the header: the CRC difference, the VC, class and length flags and the length
  // geometry. The cycle after then only reduces the difference and picks the cause.
  gr_hdr_t         hdr;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the checked fields of the arriving header are read.
  gr_hdr_t         rx_hdr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic     [15:0] crc_calc;
  logic     [15:0] crc_diff_q;
  logic            vc_bad_q;
  logic            class_bad_q;
  logic            length_bad_q;
  logic            crc_bad;
  logic            vc_bad;
  logic            class_bad;
  logic            length_bad;
  logic            hdr_bad;
  gr_drop_e        hdr_cause;

  assign hdr    = gr_hdr_unpack(hdr_raw_q);
  assign rx_hdr = gr_hdr_unpack(rx_beat.data[GR_HDR_BITS-1:0]);

  // The CRC is taken as one XOR per bit over a constant mask of the header bits, because
  // the bit-serial form synthesizes to a chain too long for the port budget.
  for (genvar crc_bit = 0; crc_bit < 16; crc_bit++) begin : g_crc
    assign crc_calc[crc_bit] = CRC_BASE[crc_bit] ^
        (^(rx_beat.data[CRC_BITS-1:0] & CRC_MASK[crc_bit]));
  end

  logic [GR_VC_W+1:0] class_base;

  assign class_base = (GR_VC_W + 2)'(rx_hdr.cls) * (GR_VC_W + 2)'(CFG.vcs_per_class);

  // LENGTH GEOMETRY
  len_t                       length_less_one;
  beat_idx_t                  last_beat_idx;
  keep_t                      last_keep;
  len_t                       expected_cells;
  beat_idx_t                  last_beat_idx_q;
  logic      [BEAT_SHIFT-1:0] last_lane_q;
  len_t                       expected_cells_q;
  logic                       framing_bad;
  logic                       expect_last;

  assign length_less_one = rx_hdr.length - 1'b1;
  assign last_beat_idx = beat_idx_t'(length_less_one >> BEAT_SHIFT);
  assign last_keep = {BEAT_BYTES{1'b1}} >> (BEAT_SHIFT'(BEAT_BYTES - 1) - last_lane_q);
  assign expected_cells = (rx_hdr.length + len_t'(CELL_BYTES - 1)) >> CELL_SHIFT;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_diff_q       <= '0;
      vc_bad_q         <= 1'b0;
      class_bad_q      <= 1'b0;
      length_bad_q     <= 1'b0;
      last_beat_idx_q  <= '0;
      last_lane_q      <= '0;
      expected_cells_q <= '0;
    end else if (accept && (beat_idx_q == '0)) begin
      crc_diff_q <= crc_calc ^ rx_hdr.crc;
      vc_bad_q <= (rx_hdr.vc != rx_beat.vc);
      class_bad_q <= ((GR_VC_W + 2)'(rx_hdr.vc) < class_base) ||
          ((GR_VC_W + 2)'(rx_hdr.vc) >= class_base + (GR_VC_W + 2)'(CFG.vcs_per_class));
      length_bad_q <= (32'(rx_hdr.length) < GR_HDR_BYTES) || (32'(rx_hdr.length) > MAX_BYTES);
      last_beat_idx_q <= last_beat_idx;
      last_lane_q <= length_less_one[BEAT_SHIFT-1:0];
      expected_cells_q <= expected_cells;
    end
  end

  assign crc_bad    = (crc_diff_q != '0);
  assign vc_bad     = vc_bad_q;
  assign class_bad  = class_bad_q;
  assign length_bad = length_bad_q;

  always_comb begin
    if (crc_bad) begin
      hdr_cause = GR_DROP_CRC;
    end else if (vc_bad) begin
      hdr_cause = GR_DROP_VC;
    end else if (class_bad) begin
      hdr_cause = GR_DROP_CLASS;
    end else begin
      hdr_cause = GR_DROP_LENGTH;
    end
  end

  assign hdr_bad = crc_bad || vc_bad || class_bad || length_bad;

  assign expect_last = (chk_idx_q == last_beat_idx_q);
  assign framing_bad     = (chk_last_q != expect_last) ||
      (chk_keep_q != (expect_last ? last_keep : {BEAT_BYTES{1'b1}}));

  // CELL DECISION
  logic                 cell_event;
  logic                 cell_last;
  beat_idx_t            cell_beat_idx;
  logic                 cell_first;
  logic                 within_length;
  logic                 has_credit;
  logic                 live_now;
  logic                 cell_live;
  logic                 present;

  pkt_state_e           pkt_state_q;
  pkt_state_e           pkt_state_d;
  logic                 overrun_q;
  logic                 cause_valid_q;
  gr_drop_e             cause_q;
  cells_t               cells_q;

  credit_t    [VCS-1:0] outstanding_q;
  credit_t    [VCS-1:0] returns_q;

  logic                 pkt_start;
  logic                 abort;
  logic                 end_event;
  logic                 base_overrun;
  logic                 base_cause_valid;
  gr_drop_e             base_cause;
  cells_t               base_cells;
  logic                 overrun_d;
  logic                 cause_valid_d;
  gr_drop_e             cause_d;
  cells_t               cells_d;

  assign cell_event    = (accept && half_q) || tail_pending_q;
  assign cell_last     = tail_pending_q || rx_beat.last;
  assign cell_beat_idx = tail_pending_q ? chk_idx_q : beat_idx_q;
  assign cell_first    = (cell_beat_idx >> 1) == '0;
  assign within_length = 32'(cell_beat_idx >> 1) < 32'(expected_cells_q);
  assign has_credit    = (32'(in_vc_q) < VCS) && (outstanding_q[in_vc_q] != '0);
  assign live_now      = (chk_valid_q && chk_first_q) ? enable_q : (pkt_state_q == PKT_LIVE);
  assign cell_live     = cell_event && live_now && enable_q;
  assign present       = cell_live && has_credit && !hdr_bad && !base_overrun && within_length;

  logic cell_valid_q;
  vc_t  cell_vc_q;
  logic cell_first_q;
  logic cell_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cell_valid_q <= 1'b0;
    end else begin
      cell_valid_q <= present;
    end
  end

  always_ff @(posedge clk) begin
    if (present) begin
      cell_vc_q    <= in_vc_q;
      cell_first_q <= cell_first;
      cell_last_q  <= cell_last;
    end
  end

  // Both halves are read straight from the capture registers, which hold still for the cycle
  // the cell is shown.
  always_comb begin
    ib_cell       = '0;
    ib_cell.valid = cell_valid_q;
    ib_cell.data  = {hi_q, lo_q};
    ib_cell.in_vc = cell_vc_q;
    ib_cell.first = cell_first_q;
    ib_cell.last  = cell_last_q;
  end

  // PACKET STATE
  assign pkt_start = chk_valid_q && chk_first_q;
  assign abort     = (pkt_state_q == PKT_LIVE) && !enable_q;
  assign end_event = (chk_valid_q && chk_last_q && live_now) || abort;

  always_comb begin
    pkt_state_d = pkt_state_q;
    if (pkt_start) begin
      pkt_state_d = enable_q ? PKT_LIVE : PKT_SILENT;
    end else if (abort) begin
      pkt_state_d = PKT_SILENT;
    end
    if (chk_valid_q && chk_last_q) begin
      pkt_state_d = PKT_IDLE;
    end
  end

  always_comb begin
    base_overrun     = pkt_start ? 1'b0 : overrun_q;
    base_cause_valid = pkt_start ? 1'b0 : cause_valid_q;
    base_cause       = cause_q;
    base_cells       = pkt_start ? '0 : cells_q;

    overrun_d        = base_overrun;
    cause_valid_d    = base_cause_valid;
    cause_d          = base_cause;
    cells_d          = base_cells;

    if (present) begin
      cells_d = base_cells + 1'b1;
    end
    if (cell_live && !has_credit) begin
      overrun_d = 1'b1;
    end

    // Causes are folded lowest first, so the one kept is the lowest that applies.
    if (live_now) begin
      if (pkt_start && hdr_bad) begin
        cause_d       = cause_valid_d ? first_cause(cause_d, hdr_cause) : hdr_cause;
        cause_valid_d = 1'b1;
      end
      if (chk_valid_q && framing_bad) begin
        cause_d       = cause_valid_d ? first_cause(cause_d, GR_DROP_FRAMING) : GR_DROP_FRAMING;
        cause_valid_d = 1'b1;
      end
      if (chk_valid_q && chk_last_q && chk_err_q) begin
        cause_d       = cause_valid_d ? first_cause(cause_d, GR_DROP_ERR) : GR_DROP_ERR;
        cause_valid_d = 1'b1;
      end
      if (cell_live && !has_credit) begin
        cause_d       = cause_valid_d ? first_cause(cause_d, GR_DROP_OVERRUN) : GR_DROP_OVERRUN;
        cause_valid_d = 1'b1;
      end
      if (abort) begin
        cause_d       = cause_valid_d ? first_cause(cause_d, GR_DROP_LINK) : GR_DROP_LINK;
        cause_valid_d = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pkt_state_q   <= PKT_IDLE;
      overrun_q     <= 1'b0;
      cause_valid_q <= 1'b0;
      cause_q       <= GR_DROP_ERR;
      cells_q       <= '0;
    end else begin
      pkt_state_q   <= pkt_state_d;
      overrun_q     <= overrun_d;
      cause_valid_q <= cause_valid_d;
      cause_q       <= cause_d;
      cells_q       <= cells_d;
    end
  end

  // ROUTE REQUEST
  always_comb begin
    rt_req       = '0;
    rt_req.valid = pkt_start && enable_q;
    rt_req.hdr   = hdr;
  end

  // CREDITS
  // A credited cell that is not presented goes straight back to the partner as a fresh
  // credit, because the input buffer never learns about it and would otherwise lose it.
  logic                      grant_fwd;
  logic                      return_any;
  vc_t                       return_vc;
  logic [GR_CRD_COUNT_W-1:0] return_count;
  logic                      emit;
  vc_t                       emit_vc;
  logic [GR_CRD_COUNT_W-1:0] emit_count;
  logic                      consume;

  assign grant_fwd = enable_q && crd_grant.valid;
  assign consume   = cell_live && has_credit;

  // ARRIVAL
  // A credited cell lowers its VC's count a cycle after its decision, which keeps the port
  // off the counters. Decisions are a slot apart, so the next one sees the lowered count.
  logic consume_q;
  vc_t  consume_vc_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      consume_q    <= 1'b0;
      consume_vc_q <= '0;
    end else begin
      consume_q    <= enable_q && consume;
      consume_vc_q <= in_vc_q;
    end
  end

  // RELEASE FROM UPSTREAM
  // The record is registered first and applied in the next cycle. It is cut to the credits
  // that no cell has started to use: the count less an arrival still to be taken off and
  // less the credit of a cell whose first beat is in (a cell being decided now is one of
  // them). The input buffer therefore never sees more given back than it granted. The VC
  // is registered one-hot and each counter cuts its own release, so no count is muxed.
  crd_t                                          rls_q;
  logic [           VCS-1:0]                     rls_named_q;
  logic                                          release_ok;
  logic                                          in_cell;
  logic [           VCS-1:0][GR_CRD_COUNT_W-1:0] release_cut;
  logic [GR_CRD_COUNT_W-1:0]                     release_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rls_q       <= '0;
      rls_named_q <= '0;
    end else begin
      rls_q.valid <= link_up && rx_rls.valid && (32'(rx_rls.vc) < VCS);
      rls_q.vc    <= rx_rls.vc;
      rls_q.count <= rx_rls.count;
      for (int v = 0; v < VCS; v++) begin
        rls_named_q[v] <= link_up && rx_rls.valid && (32'(rx_rls.vc) == v);
      end
    end
  end

  assign release_ok = enable_q && rls_q.valid;
  assign in_cell    = (half_q || tail_pending_q) && live_now;

  // The cut for no, one and two credits in use is formed from the count alone, and the
  // cell state only picks one.
  always_comb begin
    release_count = '0;
    for (int v = 0; v < VCS; v++) begin
      logic [2:0][GR_CRD_COUNT_W-1:0] cut;
      logic [1:0]                     taken;
      for (int used = 0; used < 3; used++) begin
        credit_t room;
        room = (outstanding_q[v] > CRD_W'(used)) ? outstanding_q[v] - CRD_W'(used) : '0;
        cut[used] = (CRD_W'(rls_q.count) > room) ? GR_CRD_COUNT_W'(room) : rls_q.count;
      end
      taken = 2'(in_cell && (32'(in_vc_q) == v)) + 2'(consume_q && (32'(consume_vc_q) == v));
      release_cut[v] = (enable_q && rls_named_q[v]) ? cut[taken] : '0;
      release_count = release_count | release_cut[v];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crd_release <= '0;
    end else begin
      crd_release.valid <= release_ok && (release_count != '0);
      crd_release.vc    <= rls_q.vc;
      crd_release.count <= release_count;
    end
  end

  always_comb begin
    return_any   = 1'b0;
    return_vc    = '0;
    return_count = '0;
    for (int v = VCS - 1; v >= 0; v--) begin
      if (returns_q[v] != '0) begin
        return_any = 1'b1;
        return_vc = vc_t'(v);
        return_count = (32'(returns_q[v]) > GR_CRD_MAX) ?
            GR_CRD_COUNT_W'(GR_CRD_MAX) : GR_CRD_COUNT_W'(returns_q[v]);
      end
    end
  end

  // A record is cut at the register with the present link and the next port_ready, because
  // enable_q is a cycle late and the port must show no record once either has fallen.
  assign emit       = grant_fwd || (enable_q && return_any);
  assign emit_vc    = grant_fwd ? crd_grant.vc : return_vc;
  assign emit_count = grant_fwd ? crd_grant.count : return_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_crd <= '0;
    end else begin
      rx_crd.valid <= emit && link_up && cfg.port_en[port_index] && init_done;
      if (emit) begin
        rx_crd.vc    <= emit_vc;
        rx_crd.count <= emit_count;
      end
    end
  end

  // A credited cell that is not presented is added to the returns a cycle later, which
  // keeps the header checks off the return counters.
  logic lost_q;
  vc_t  lost_vc_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lost_q    <= 1'b0;
      lost_vc_q <= '0;
    end else begin
      lost_q    <= enable_q && consume && !present;
      lost_vc_q <= in_vc_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
      returns_q     <= '0;
    end else if (!enable_q) begin
      outstanding_q <= '0;
      returns_q     <= '0;
    end else begin
      for (int v = 0; v < VCS; v++) begin
        outstanding_q[v] <= outstanding_q[v] +
            ((emit && (32'(emit_vc) == v)) ? CRD_W'(emit_count) : '0) -
            CRD_W'(consume_q && (32'(consume_vc_q) == v)) - CRD_W'(release_cut[v]);
        returns_q[v] <= returns_q[v] + CRD_W'(lost_q && (32'(lost_vc_q) == v)) -
            ((!grant_fwd && return_any && (32'(return_vc) == v)) ? CRD_W'(return_count) : '0);
      end
    end
  end

  // PACKET END RECORDS
  end_rec_t                           end_push_data;
  end_rec_t                           end_head;
  logic                               end_empty;
  logic                               end_full;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the full flags of the two queues are checked.
  logic     [$clog2(END_DEPTH+1)-1:0] end_count;
  logic     [$clog2(RSP_DEPTH+1)-1:0] rsp_count;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    end_push_data.presented = (cells_d != '0);
    end_push_data.dropped   = cause_valid_d;
    end_push_data.cause     = cause_d;
    end_push_data.cls       = hdr.cls;
    end_push_data.in_vc     = in_vc_q;
    end_push_data.cells     = cells_d;
    end_push_data.bytes     = hdr.length;
  end

  // ROUTE RESPONSES
  rt_rsp_t rsp_head;
  rt_rsp_t rsp_current;
  logic    rsp_empty;
  logic    rsp_full;
  logic    rsp_available;
  logic    merge;

  assign rsp_current   = rsp_empty ? rt_rsp : rsp_head;
  assign rsp_available = rsp_current.valid;
  assign merge         = !end_empty && rsp_available;

  gr_fifo #(
      .T    (end_rec_t),
      .DEPTH(END_DEPTH)
  ) u_end_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (end_event),
      .push_data(end_push_data),
      .pop      (merge),
      .pop_data (end_head),
      .empty    (end_empty),
      .full     (end_full),
      .count    (end_count)
  );

  gr_fifo #(
      .T    (rt_rsp_t),
      .DEPTH(RSP_DEPTH)
  ) u_rsp_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (rt_rsp.valid && !(merge && rsp_empty)),
      .push_data(rt_rsp),
      .pop      (merge && !rsp_empty),
      .pop_data (rsp_head),
      .empty    (rsp_empty),
      .full     (rsp_full),
      .count    (rsp_count)
  );

  // RECORD OUTPUT
  logic     final_drop;
  gr_drop_e final_cause;

  assign final_drop = end_head.dropped || rsp_current.drop;

  always_comb begin
    if (end_head.dropped && rsp_current.drop) begin
      final_cause = first_cause(end_head.cause, rsp_current.cause);
    end else if (end_head.dropped) begin
      final_cause = end_head.cause;
    end else begin
      final_cause = rsp_current.cause;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ib_pkt <= '0;
      drop   <= '0;
    end else begin
      ib_pkt.valid <= merge && end_head.presented;
      drop.valid   <= merge && final_drop;
      if (merge) begin
        ib_pkt.drop        <= final_drop;
        ib_pkt.in_vc       <= end_head.in_vc;
        ib_pkt.port        <= rsp_current.port;
        ib_pkt.vc          <= rsp_current.vc;
        ib_pkt.cells       <= end_head.cells;
        ib_pkt.bytes       <= end_head.bytes;
        ib_pkt.nonmin      <= rsp_current.nonmin;
        ib_pkt.inter_group <= rsp_current.inter_group;
        drop.cause         <= final_cause;
        drop.cls           <= end_head.cls;
      end
    end
  end

  // ASSERTIONS
  logic [REQ_COUNT_W-1:0] req_outstanding_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_outstanding_q <= '0;
    end else begin
      req_outstanding_q <= req_outstanding_q + REQ_COUNT_W'(rt_req.valid) -
          REQ_COUNT_W'(rt_rsp.valid);
    end
  end

  a_rsp_expected :
  assert property (@(posedge clk) disable iff (!rst_n) rt_rsp.valid |-> (req_outstanding_q != '0))
  else $error("gr_ingress: route response without a request");

  a_ready_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) rx_ready |-> $past(init_done))
  else $error("gr_ingress: rx_ready before initialization");

  a_ready_needs_port :
  assert property (@(posedge clk) disable iff (!rst_n) rx_ready |-> port_ready)
  else $error("gr_ingress: rx_ready while port_ready is low");

  a_closed_when_disabled :
  assert property (@(posedge clk) disable iff (!rst_n) !cfg.port_en[port_index] |=> !rx_ready)
  else $error("gr_ingress: rx_ready on a port that is not enabled");

  a_ready_alternate :
  assert property (@(posedge clk) disable iff (!rst_n)
    port_ready && !rx_ready && link_up |=> rx_ready || !port_ready)
  else $error("gr_ingress: rx_ready low for two cycles on a ready port with the link up");

  a_ready_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
    (port_ready && !rx_ready) [* 2] |=> rx_ready || !port_ready)
  else $error("gr_ingress: rx_ready low for three cycles on a ready port");

  a_accept_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) accept |=> enable_q)
  else $error("gr_ingress: beat taken that the check stage sees as disabled");

  a_rx_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(rx_valid))
  else $error("gr_ingress: unknown rx_valid");

  a_rx_ctrl_known :
  assert property (@(posedge clk) disable iff (!rst_n) rx_valid |-> !$isunknown(
      {rx_beat.last, rx_beat.err, rx_beat.vc}
  ))
  else $error("gr_ingress: unknown rx control");

  a_restart_after_link :
  assert property (@(posedge clk) disable iff (!rst_n) !link_up |=> (beat_idx_q == '0) && !half_q)
  else $error("gr_ingress: beat count kept across a link drop");

  a_cell_phase :
  assert property (@(posedge clk) disable iff (!rst_n) ib_cell.valid |-> phase_q)
  else $error("gr_ingress: cell outside the second cycle of a slot");

  a_cell_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) ib_cell.valid |=> !ib_cell.valid)
  else $error("gr_ingress: two cells in one slot");

  a_req_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) rt_req.valid |=> !rt_req.valid)
  else $error("gr_ingress: route requests less than a slot apart");

  a_grant_enabled :
  assert property (@(posedge clk) disable iff (!rst_n)
    crd_grant.valid |-> crd_enable && (32'(crd_grant.vc) < VCS) &&
        (crd_grant.count != '0) && (32'(crd_grant.count) <= GR_CRD_MAX))
  else $error("gr_ingress: malformed credit grant");

  a_consume_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) consume |-> !consume_q)
  else $error("gr_ingress: credited cells decided in consecutive cycles");

  a_cell_has_credit :
  assert property (@(posedge clk) disable iff (!rst_n) present |-> has_credit && enable_q)
  else $error("gr_ingress: cell presented without credit");

  a_pkt_cells :
  assert property (@(posedge clk) disable iff (!rst_n)
    ib_pkt.valid |-> (ib_pkt.cells != '0) && (32'(ib_pkt.cells) <= CFG.max_pkt_cells))
  else $error("gr_ingress: packet record with a bad cell count");

  a_end_room :
  assert property (@(posedge clk) disable iff (!rst_n) end_event |-> !end_full)
  else $error("gr_ingress: packet end queue overflow");

  a_rsp_room :
  assert property (@(posedge clk) disable iff (!rst_n) rt_rsp.valid |-> !rsp_full)
  else $error("gr_ingress: route response queue overflow");

  a_release_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
    rx_rls.valid && link_up |-> (32'(rx_rls.vc) < VCS) && (rx_rls.count != '0) &&
        (32'(rx_rls.count) <= GR_CRD_MAX))
  else $error("gr_ingress: credit release with a bad VC or count");

  a_release_clipped :
  assert property (@(posedge clk) disable iff (!rst_n)
    crd_release.valid |-> (crd_release.count != '0) && $past(
      release_ok
  ) && (crd_release.count <= $past(
      rls_q.count
  )))
  else $error("gr_ingress: forwarded release larger than the one received");

  for (genvar v = 0; v < VCS; v++) begin : g_credit_checks
    a_outstanding_no_wrap :
    assert property (@(posedge clk) disable iff (!rst_n)
      (emit && (32'(emit_vc) == v)) |->
          ((CRD_W + 1)'(outstanding_q[v]) + (CRD_W + 1)'(emit_count) < (CRD_W + 1)'(1 << CRD_W)))
    else $error("gr_ingress: outstanding credit count wraps");
  end

endmodule
