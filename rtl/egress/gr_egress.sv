// Egress of one output port, from VC arbitration against link credits to the tx stream.
module gr_egress #(
    parameter gr_pkg::gr_cfg_t CFG = gr_pkg::GR_CFG_FULL,
    parameter type beat_t = logic,
    parameter type crd_t = logic,
    parameter type ob_head_t = logic,
    parameter type ob_rd_t = logic,
    parameter type cell_beat_t = logic,
    parameter type csr_cfg_t = logic,
    parameter type csr_shadow_t = logic,
    parameter type drop_t = logic,
    parameter type st_pkt_t = logic,
    parameter type fl_cmd_t = logic,
    localparam int unsigned PORT_W = gr_pkg::gr_port_w(CFG),
    localparam int unsigned VCS = gr_pkg::gr_vcs(CFG)
) (
    input  logic                          clk,
    // The assertions' disable iff reads rst_n, which lint counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                          rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic        [     PORT_W-1:0] port_index,
    /* verilator lint_off UNUSEDSIGNAL */
    // The egress reads only the port type and the strict-class mask of the shared struct.
    input  csr_cfg_t                      cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                          link_up,
    output logic                          tx_valid,
    input  logic                          tx_ready,
    output beat_t                         tx_beat,
    input  crd_t                          tx_crd,
    input  ob_head_t    [        VCS-1:0] head,
    output ob_rd_t                        rd,
    input  cell_beat_t                    rd_beat,
    /* verilator lint_off UNUSEDSIGNAL */
    input  csr_shadow_t                   profile,
    input  fl_cmd_t                       fl_cmd,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                          fl_busy,
    output crd_t                          tx_rls,
    output st_pkt_t                       tx_pkt,
    output logic        [CFG.classes-1:0] stall,
    output drop_t                         drop
);

  import gr_pkg::*;

  // SIZES
  localparam int unsigned VC_INDEX_W = gr_clog2(VCS);
  localparam int unsigned CELLS_W = gr_cells_w(CFG);
  localparam int unsigned CREDIT_W = gr_ibuf_count_w(CFG) + 1;  // partner buffer plus headroom
  localparam int unsigned BEAT_BYTES = gr_keep_w(CFG);
  localparam int unsigned LANE_W = gr_clog2(BEAT_BYTES);
  localparam int unsigned CELL_SHIFT = $clog2(gr_cell_bytes(CFG));
  // Seven beats is the least that keeps one rd per slot going, and keeps the FIFO under
  // the size that synthesis would map to a RAM macro.
  localparam int unsigned OUT_DEPTH = 7;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned OPEN_SLOTS = 4;  // packets between start and last beat
  localparam int unsigned OPEN_W = $clog2(OPEN_SLOTS);

  if (CFG.cell_beats != 2) begin : g_cell_beats_check
    $error("gr_egress: the read pipeline assumes two beats per cell");
  end

  // Read tag, carried alongside each rd to its returning beats
  typedef struct packed {
    logic              valid;
    logic              first;      // first cell of the packet
    logic              last;       // last cell of the packet
    logic              last_odd;   // the packet ends on beat 1 of its last cell
    logic [LANE_W-1:0] last_lane;  // highest kept byte lane of the last beat
    logic [OPEN_W-1:0] slot;       // open-packet entry
  } rd_tag_t;

  // SLOT PHASE
  logic slot_phase_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_phase_q <= 1'b0;
    end else begin
      slot_phase_q <= ~slot_phase_q;
    end
  end

  // PORT TYPE
  logic [1:0] port_type_q;
  logic       global_port;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_type_q <= 2'(GR_PORT_ENDPOINT);
    end else begin
      port_type_q <= cfg.port_type[port_index];
    end
  end

  assign global_port = (port_type_q == 2'(GR_PORT_GLOBAL));

  // ELIGIBILITY
  logic [VCS-1:0][CREDIT_W-1:0] credit_q;
  logic [VCS-1:0]               eligible;
  logic                         pace_ok;

  // Pacing is not built yet, so every slot may start a packet.
  assign pace_ok = 1'b1;

  for (genvar vc = 0; vc < VCS; vc++) begin : g_eligible
    assign eligible[vc] = head[vc].valid && pace_ok && (credit_q[vc] >= CREDIT_W'(head[vc].cells));
  end

  // CLASS SELECT
  // The lowest-numbered strict class with an eligible VC wins outright. Otherwise the
  // eligible VCs of the remaining classes go to the round-robin arbiter.
  logic [CFG.classes-1:0] strict_hit;
  logic [        VCS-1:0] strict_request;
  logic [        VCS-1:0] shared_request;

  for (genvar cls = 0; cls < CFG.classes; cls++) begin : g_strict_hit
    assign strict_hit[cls] = cfg.class_strict[cls] &&
        (|eligible[cls*CFG.vcs_per_class+:CFG.vcs_per_class]);
  end

  always_comb begin
    logic found;
    found          = 1'b0;
    strict_request = '0;
    shared_request = '0;
    for (int cls = 0; cls < CFG.classes; cls++) begin
      if (strict_hit[cls] && !found) begin
        strict_request[cls*CFG.vcs_per_class+:CFG.vcs_per_class] =
            eligible[cls*CFG.vcs_per_class+:CFG.vcs_per_class];
        found = 1'b1;
      end
      if (!cfg.class_strict[cls]) begin
        shared_request[cls*CFG.vcs_per_class+:CFG.vcs_per_class] =
            eligible[cls*CFG.vcs_per_class+:CFG.vcs_per_class];
      end
    end
  end

  // VC ARBITERS
  logic [VC_INDEX_W-1:0] strict_pointer_q;
  logic [VC_INDEX_W-1:0] shared_pointer_q;
  logic                  strict_valid;
  logic                  shared_valid;
  logic [       VCS-1:0] strict_grant;
  logic [       VCS-1:0] shared_grant;
  logic [VC_INDEX_W-1:0] strict_index;
  logic [VC_INDEX_W-1:0] shared_index;
  logic [VC_INDEX_W-1:0] strict_next;
  logic [VC_INDEX_W-1:0] shared_next;

  gr_rr_arb #(
      .N(VCS)
  ) u_strict_arb (
      .request     (strict_request),
      .pointer     (strict_pointer_q),
      .valid       (strict_valid),
      .grant       (strict_grant),
      .index       (strict_index),
      .next_pointer(strict_next)
  );

  gr_rr_arb #(
      .N(VCS)
  ) u_shared_arb (
      .request     (shared_request),
      .pointer     (shared_pointer_q),
      .valid       (shared_valid),
      .grant       (shared_grant),
      .index       (shared_index),
      .next_pointer(shared_next)
  );

  logic                  pick_valid;
  logic [VC_INDEX_W-1:0] pick_vc;
  logic [   CELLS_W-1:0] pick_cells;
  logic [  GR_LEN_W-1:0] pick_bytes;

  logic [       VCS-1:0] pick_grant;

  assign pick_valid = strict_valid || shared_valid;
  assign pick_vc    = strict_valid ? strict_index : shared_index;
  assign pick_grant = strict_valid ? strict_grant : shared_grant;

  always_comb begin
    pick_cells = '0;
    pick_bytes = '0;
    for (int vc = 0; vc < VCS; vc++) begin
      pick_cells |= pick_grant[vc] ? head[vc].cells : '0;
      pick_bytes |= pick_grant[vc] ? head[vc].bytes : '0;
    end
  end

  // ROOM
  // Every rd reserves both of its beats in the output FIFO until they arrive.
  logic [OUT_COUNT_W-1:0] out_count;
  logic [OUT_COUNT_W-1:0] pending_q;
  logic                   room;

  assign room = ({1'b0, out_count} + {1'b0, pending_q} + (OUT_COUNT_W + 1)'(2)) <=
      (OUT_COUNT_W + 1)'(OUT_DEPTH);

  // OPEN PACKETS
  // One entry per packet from its start to its last beat entering the FIFO. It records
  // whether link_up fell in that window, including the cycles between the last rd and
  // the first returning beat.
  logic    [OPEN_SLOTS-1:0] open_q;
  logic    [OPEN_SLOTS-1:0] lost_q;
  logic    [    OPEN_W-1:0] alloc_q;

  // READ ISSUE
  // Reads go out in the second cycle of a slot, so they are decided in the first. Cells
  // reach the obuf with beat 0 in the first cycle, and a packet landing on an empty
  // queue shows on head two cycles later, again in the first cycle.
  logic                     reading_q;
  logic    [VC_INDEX_W-1:0] read_vc_q;
  logic    [   CELLS_W-1:0] cells_left_q;
  logic                     last_odd_q;
  logic    [    LANE_W-1:0] last_lane_q;
  logic    [    OPEN_W-1:0] read_slot_q;
  logic                     decide;
  logic                     start;
  logic                     next_read;
  logic                     issue;
  logic    [  GR_LEN_W-1:0] pick_final;
  ob_rd_t                   rd_q;
  rd_tag_t                  rd_tag_q;

  assign decide     = !slot_phase_q;
  assign start      = decide && !reading_q && pick_valid && room && link_up && !open_q[alloc_q];
  assign next_read  = decide && reading_q && room;
  assign issue      = start || next_read;
  assign pick_final = pick_bytes - GR_LEN_W'(1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reading_q        <= 1'b0;
      read_vc_q        <= '0;
      cells_left_q     <= '0;
      last_odd_q       <= 1'b0;
      last_lane_q      <= '0;
      read_slot_q      <= '0;
      strict_pointer_q <= '0;
      shared_pointer_q <= '0;
      rd_q             <= '0;
      rd_tag_q         <= '0;
    end else begin
      rd_q     <= '0;
      rd_tag_q <= '0;
      if (start) begin
        reading_q    <= (pick_cells > CELLS_W'(1));
        read_vc_q    <= pick_vc;
        cells_left_q <= pick_cells - CELLS_W'(1);
        last_odd_q   <= pick_final[LANE_W];
        last_lane_q  <= pick_final[LANE_W-1:0];
        read_slot_q  <= alloc_q;
        if (strict_valid) begin
          strict_pointer_q <= strict_next;
        end else begin
          shared_pointer_q <= shared_next;
        end
        rd_q.valid         <= 1'b1;
        rd_q.vc            <= GR_VC_W'(pick_vc);
        rd_tag_q.valid     <= 1'b1;
        rd_tag_q.first     <= 1'b1;
        rd_tag_q.last      <= (pick_cells == CELLS_W'(1));
        rd_tag_q.last_odd  <= pick_final[LANE_W];
        rd_tag_q.last_lane <= pick_final[LANE_W-1:0];
        rd_tag_q.slot      <= alloc_q;
      end else if (next_read) begin
        reading_q          <= (cells_left_q > CELLS_W'(1));
        cells_left_q       <= cells_left_q - CELLS_W'(1);
        rd_q.valid         <= 1'b1;
        rd_q.vc            <= GR_VC_W'(read_vc_q);
        rd_tag_q.valid     <= 1'b1;
        rd_tag_q.first     <= 1'b0;
        rd_tag_q.last      <= (cells_left_q == CELLS_W'(1));
        rd_tag_q.last_odd  <= last_odd_q;
        rd_tag_q.last_lane <= last_lane_q;
        rd_tag_q.slot      <= read_slot_q;
      end
    end
  end

  assign rd = rd_q;

  // CREDITS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q <= '0;
    end else begin
      for (int vc = 0; vc < VCS; vc++) begin
        logic [CREDIT_W-1:0] grant;
        logic [CREDIT_W-1:0] take;
        grant = (tx_crd.valid && (tx_crd.vc == GR_VC_W'(vc))) ? CREDIT_W'(tx_crd.count) : '0;
        take  = (start && pick_grant[vc]) ? CREDIT_W'(head[vc].cells) : '0;
        if (!link_up) begin
          credit_q[vc] <= '0;
        end else begin
          credit_q[vc] <= credit_q[vc] + grant - take;
        end
      end
    end
  end

  // RETURN ALIGNMENT
  rd_tag_t beat0_tag;
  rd_tag_t beat1_tag_q;
  rd_tag_t rx_tag;
  logic    rx_valid;
  logic    rx_beat_index;

  gr_delay #(
      .T     (rd_tag_t),
      .STAGES(GR_OBUF_RD_LAT)
  ) u_tag_delay (
      .clk  (clk),
      .rst_n(rst_n),
      .in   (rd_tag_q),
      .out  (beat0_tag)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat1_tag_q <= '0;
    end else begin
      beat1_tag_q <= beat0_tag;
    end
  end

  assign rx_tag        = beat0_tag.valid ? beat0_tag : beat1_tag_q;
  assign rx_valid      = rx_tag.valid;
  assign rx_beat_index = !beat0_tag.valid;

  // BEAT CLASSIFY
  logic rx_header;
  logic rx_last;
  logic rx_discard;
  logic rx_push;
  logic rx_poison_q;
  logic rx_err;

  assign rx_header = rx_valid && rx_tag.first && !rx_beat_index;
  assign rx_last = rx_valid && rx_tag.last && (rx_beat_index == rx_tag.last_odd);
  assign rx_discard = rx_valid && rx_tag.last && rx_beat_index && !rx_tag.last_odd;
  assign rx_push = rx_valid && !rx_discard;
  assign rx_err = rx_last && (rx_poison_q || rd_beat.sb.poison || lost_q[rx_tag.slot] || !link_up);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_poison_q <= 1'b0;
    end else if (rx_push) begin
      rx_poison_q <= !rx_last && ((rx_poison_q && !rx_header) || rd_beat.sb.poison);
    end
  end

  // OPEN PACKET TRACKING
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q  <= '0;
      lost_q  <= '0;
      alloc_q <= '0;
    end else begin
      for (int slot = 0; slot < OPEN_SLOTS; slot++) begin
        if (start && (alloc_q == OPEN_W'(slot))) begin
          open_q[slot] <= 1'b1;
          lost_q[slot] <= 1'b0;
        end else begin
          if (rx_last && (rx_tag.slot == OPEN_W'(slot))) begin
            open_q[slot] <= 1'b0;
          end
          if (open_q[slot] && !link_up) begin
            lost_q[slot] <= 1'b1;
          end
        end
      end
      if (start) begin
        alloc_q <= alloc_q + 1'b1;
      end
    end
  end

  // HEADER REWRITE
  gr_hdr_t                   hdr_in;
  gr_hdr_t                   hdr_out;
  logic    [GR_HDR_BITS-1:0] hdr_fields;
  logic    [GR_HDR_BITS-1:0] hdr_bytes;
  logic    [           15:0] hdr_crc;

  always_comb begin
    hdr_in              = gr_hdr_unpack(rd_beat.data[GR_HDR_BITS-1:0]);
    hdr_out             = hdr_in;
    hdr_out.vc          = rd_beat.sb.vc;
    hdr_out.nonmin      = rd_beat.sb.nonmin;
    hdr_out.inter_group = rd_beat.sb.inter_group;
    hdr_out.ce          = hdr_in.ce || (rd_beat.sb.mark && hdr_in.ect);
    if (global_port) begin
      hdr_out.hop_phase = hdr_in.hop_phase + 1'b1;
    end
    hdr_fields = gr_hdr_pack(rd_beat.data[GR_HDR_BITS-1:0], hdr_out);
  end

  gr_crc16 #(
      .BYTES(GR_CRC_BYTES)
  ) u_crc (
      .data(hdr_fields[8*GR_CRC_BYTES-1:0]),
      .crc (hdr_crc)
  );

  always_comb begin
    hdr_bytes                    = hdr_fields;
    hdr_bytes[8*GR_HB_CRC_HI+:8] = hdr_crc[15:8];
    hdr_bytes[8*GR_HB_CRC_LO+:8] = hdr_crc[7:0];
  end

  // OUTPUT BEAT
  beat_t push_beat;

  always_comb begin
    push_beat      = '0;
    push_beat.data = rd_beat.data;
    if (rx_header) begin
      push_beat.data[GR_HDR_BITS-1:0] = hdr_bytes;
    end
    for (int lane = 0; lane < BEAT_BYTES; lane++) begin
      push_beat.keep[lane] = !rx_last || (LANE_W'(lane) <= rx_tag.last_lane);
    end
    push_beat.last = rx_last;
    push_beat.err  = rx_err;
    push_beat.vc   = rd_beat.sb.vc;
  end

  // OUTPUT FIFO
  logic  out_empty;
  logic  out_full;
  logic  out_pop;
  beat_t out_beat;

  gr_fifo #(
      .T    (beat_t),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (rx_push),
      .push_data(push_beat),
      .pop      (out_pop),
      .pop_data (out_beat),
      .empty    (out_empty),
      .full     (out_full),
      .count    (out_count)
  );

  assign tx_valid = !out_empty;
  assign tx_beat  = out_beat;
  assign out_pop  = tx_valid && tx_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else begin
      pending_q <= pending_q + (issue ? OUT_COUNT_W'(2) : '0) - OUT_COUNT_W'(rx_valid);
    end
  end

  // CREDIT RELEASE, FLUSH AND STATISTICS
  // Tied off until these features land.
  assign fl_busy = 1'b0;
  assign tx_rls  = '0;
  assign tx_pkt  = '0;
  assign stall   = '0;
  assign drop    = '0;

  // ASSERTIONS
  a_tx_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    tx_valid && !tx_ready |=> tx_valid && $stable(
      tx_beat
  ))
  else $error("gr_egress: tx beat changed or dropped before tready");

  a_rd_phase :
  assert property (@(posedge clk) disable iff (!rst_n) rd.valid |-> slot_phase_q)
  else $error("gr_egress: rd outside the second cycle of a slot");

  a_rd_one_per_slot :
  assert property (@(posedge clk) disable iff (!rst_n) rd.valid |=> !rd.valid)
  else $error("gr_egress: two rd in one slot");

  a_credit_cover :
  assert property (@(posedge clk) disable iff (!rst_n)
    start |-> credit_q[pick_vc] >= CREDIT_W'(pick_cells))
  else $error("gr_egress: packet started without credits for all its cells");

  a_credit_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n)
    tx_crd.valid && link_up && (tx_crd.vc < GR_VC_W'(VCS)) |->
        ({1'b0, credit_q[tx_crd.vc[VC_INDEX_W-1:0]]} + (CREDIT_W + 1)'(tx_crd.count)) <
        (CREDIT_W + 1)'(2 ** CREDIT_W))
  else $error("gr_egress: credit counter overflow");

  a_crd_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
    tx_crd.valid |-> (tx_crd.vc < GR_VC_W'(VCS)) && (tx_crd.count != '0) &&
        (tx_crd.count <= GR_CRD_COUNT_W'(GR_CRD_MAX)))
  else $error("gr_egress: credit return with a bad VC or count");

  a_head_size :
  assert property (@(posedge clk) disable iff (!rst_n)
    start |-> (pick_cells == CELLS_W'((pick_final >> CELL_SHIFT) + 1'b1)) &&
        (pick_bytes >= GR_LEN_W'(GR_HDR_BYTES)))
  else $error("gr_egress: head cell count disagrees with its byte count");

  a_beat_expected :
  assert property (@(posedge clk) disable iff (!rst_n) rd_beat.valid == rx_valid)
  else $error("gr_egress: rd_beat out of step with the reads issued");

  a_beat_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    rx_valid |-> (rd_beat.beat == rx_beat_index) && (rd_beat.sb.first == rx_tag.first) &&
        (rd_beat.sb.last == rx_tag.last))
  else $error("gr_egress: returning beat does not match its read");

  a_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    ({1'b0, out_count} + {1'b0, pending_q}) <= (OUT_COUNT_W + 1)'(OUT_DEPTH))
  else $error("gr_egress: output FIFO overcommitted");

  a_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) rx_push |-> !out_full)
  else $error("gr_egress: beat arrived with the output FIFO full");

  a_slot_open :
  assert property (@(posedge clk) disable iff (!rst_n) rx_push |-> open_q[rx_tag.slot])
  else $error("gr_egress: beat of a packet that is not open");

  a_ctrl_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {tx_valid, rd.valid, link_up, tx_crd.valid}
  ))
  else $error("gr_egress: unknown control");

endmodule
