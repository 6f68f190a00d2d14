// Egress of one output port, from class arbitration against link credits to the tx stream.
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
    // The egress reads its own port's fields, the strict mask and the release settings.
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
    // Only the egress quanta of the profile are read, and a flush needs nothing here.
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
  localparam int unsigned CLASSES = CFG.classes;
  localparam int unsigned VPC = CFG.vcs_per_class;
  localparam int unsigned VC_INDEX_W = gr_clog2(VCS);
  localparam int unsigned CLASS_INDEX_W = gr_clog2(CLASSES);
  localparam int unsigned VPC_INDEX_W = gr_clog2(VPC);
  localparam int unsigned MAX_CELLS = CFG.max_pkt_cells;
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
  localparam int unsigned DEFICIT_W = GR_EGRESS_QUANTUM_W + 3;  // signed bytes, two quanta
  localparam int unsigned BUCKET_W = 22;  // signed, 1/256 byte
  localparam int unsigned BUCKET_CAP = 4096 * 256;
  localparam int unsigned FILL_100G = 6667;
  localparam int unsigned FILL_50G = 3333;
  localparam int unsigned FILL_25G = 1667;

  if (CFG.cell_beats != 2) begin : g_cell_beats_check
    $error("gr_egress: the read pipeline assumes two beats per cell");
  end

  typedef logic signed [DEFICIT_W-1:0] deficit_t;
  typedef logic signed [BUCKET_W-1:0] bucket_t;

  // Read tag, carried alongside each rd to its returning beats
  typedef struct packed {
    logic              valid;
    logic              first;      // first cell of the packet
    logic              last;       // last cell of the packet
    logic              last_odd;   // the packet ends on beat 1 of its last cell
    logic [LANE_W-1:0] last_lane;  // highest kept byte lane of the last beat
    logic [OPEN_W-1:0] slot;       // open-packet entry
  } rd_tag_t;

  // Output FIFO entry
  typedef struct packed {
    beat_t beat;
    logic  poison;  // last beat of a packet that met a poisoned cell
  } out_entry_t;

  function automatic logic [GR_CLASS_W-1:0] class_of(logic [GR_VC_W-1:0] vc);
    logic [GR_CLASS_W-1:0] result;
    result = '0;
    for (int cls = 1; cls < CLASSES; cls++) begin
      if (32'(vc) >= cls * VPC) begin
        result = GR_CLASS_W'(cls);
      end
    end
    return result;
  endfunction

  // SLOT PHASE
  logic slot_phase_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_phase_q <= 1'b0;
    end else begin
      slot_phase_q <= ~slot_phase_q;
    end
  end

  // PORT SETTINGS
  // Keep values below a largest packet are raised to one, because a VC released below it
  // could never start such a packet and nothing would arrive to earn credits back.
  localparam logic [GR_CRD_COUNT_W-1:0] KEEP_MIN = GR_CRD_COUNT_W'(CFG.max_pkt_cells);

  // The settings are registered here because they feed the counter updates, which would
  // otherwise start at the unit's ports.
  logic [               1:0] port_type_q;
  logic                      enabled_q;
  logic [     GR_IDLE_W-1:0] release_idle_q;
  logic [GR_CRD_COUNT_W-1:0] release_keep_q;
  logic                      global_port;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_type_q    <= 2'(GR_PORT_ENDPOINT);
      enabled_q      <= 1'b0;
      release_idle_q <= '0;
      release_keep_q <= KEEP_MIN;
    end else begin
      port_type_q    <= cfg.port_type[port_index];
      enabled_q      <= cfg.port_en[port_index];
      release_idle_q <= cfg.release_idle;
      release_keep_q <= (cfg.release_keep < KEEP_MIN) ? KEEP_MIN : cfg.release_keep;
    end
  end

  assign global_port = (port_type_q == 2'(GR_PORT_GLOBAL));

  // ELIGIBILITY
  // cover_q[v][k] says that VC v holds at least k credits. It is registered with the
  // counters, so a head is checked by a mux on its cell count instead of a compare.
  logic [VCS-1:0][CREDIT_W-1:0] credit_q;
  logic [VCS-1:0][ MAX_CELLS:0] cover_q;
  logic [VCS-1:0]               covered;
  logic [VCS-1:0]               eligible;

  for (genvar vc = 0; vc < VCS; vc++) begin : g_eligible
    assign covered[vc]  = cover_q[vc][head[vc].cells];
    assign eligible[vc] = head[vc].valid && covered[vc];
  end

  // CLASS REQUESTS
  logic [CLASSES-1:0] class_eligible;
  logic [CLASSES-1:0] strict_hit;
  logic [CLASSES-1:0] drr_eligible;
  logic [CLASSES-1:0] deficit_ok_q;  // deficit not negative
  logic [CLASSES-1:0] refill_ok_q;  // not negative after one more quantum
  logic [CLASSES-1:0] drr_request;
  logic [CLASSES-1:0] refill_request;
  logic               strict_any;

  for (genvar cls = 0; cls < CLASSES; cls++) begin : g_class_request
    assign class_eligible[cls] = |eligible[cls*VPC+:VPC];
    assign strict_hit[cls]     = cfg.class_strict[cls] && class_eligible[cls];
    assign drr_eligible[cls]   = !cfg.class_strict[cls] && class_eligible[cls];
  end

  assign strict_any     = |strict_hit;
  assign drr_request    = drr_eligible & deficit_ok_q;
  assign refill_request = drr_eligible & refill_ok_q;

  // CLASS ARBITERS
  // The pointer rests on the class last served, so a class keeps the port while its
  // deficit lasts, as deficit round robin serves a queue until its deficit runs out.
  logic [CLASS_INDEX_W-1:0] class_pointer_q;
  logic                     drr_valid;
  logic [CLASS_INDEX_W-1:0] drr_index;
  logic                     refill_valid;
  logic [CLASS_INDEX_W-1:0] refill_index;
  /* verilator lint_off UNUSEDSIGNAL */
  // The class pointer stays on its grant, and the grant is used by index.
  logic [      CLASSES-1:0] drr_grant;
  logic [      CLASSES-1:0] refill_grant;
  logic [CLASS_INDEX_W-1:0] drr_next;
  logic [CLASS_INDEX_W-1:0] refill_next;
  /* verilator lint_on UNUSEDSIGNAL */

  gr_rr_arb #(
      .N(CLASSES)
  ) u_drr_arb (
      .request     (drr_request),
      .pointer     (class_pointer_q),
      .valid       (drr_valid),
      .grant       (drr_grant),
      .index       (drr_index),
      .next_pointer(drr_next)
  );

  gr_rr_arb #(
      .N(CLASSES)
  ) u_refill_arb (
      .request     (refill_request),
      .pointer     (class_pointer_q),
      .valid       (refill_valid),
      .grant       (refill_grant),
      .index       (refill_index),
      .next_pointer(refill_next)
  );

  // VC ARBITERS
  logic [CLASSES-1:0][VPC_INDEX_W-1:0] vc_pointer_q;
  logic [CLASSES-1:0][VPC_INDEX_W-1:0] vc_index;
  logic [CLASSES-1:0][VPC_INDEX_W-1:0] vc_next;

  for (genvar cls = 0; cls < CLASSES; cls++) begin : g_vc_arb
    /* verilator lint_off UNUSEDSIGNAL */
    // The class request already says whether the arbiter has a grant.
    logic           any;
    logic [VPC-1:0] grant;
    /* verilator lint_on UNUSEDSIGNAL */

    gr_rr_arb #(
        .N(VPC)
    ) u_vc_arb (
        .request     (eligible[cls*VPC+:VPC]),
        .pointer     (vc_pointer_q[cls]),
        .valid       (any),
        .grant       (grant),
        .index       (vc_index[cls]),
        .next_pointer(vc_next[cls])
    );
  end

  // PICK
  logic [CLASS_INDEX_W-1:0] strict_index;
  logic [CLASS_INDEX_W-1:0] pick_class;
  logic [   VC_INDEX_W-1:0] pick_vc;
  logic                     pick_valid;
  logic                     pick_drr;

  always_comb begin
    strict_index = '0;
    for (int cls = CLASSES - 1; cls >= 0; cls--) begin
      if (strict_hit[cls]) begin
        strict_index = CLASS_INDEX_W'(cls);
      end
    end
    if (strict_any) begin
      pick_class = strict_index;
    end else if (|drr_request) begin
      pick_class = drr_index;
    end else begin
      pick_class = refill_index;
    end
  end

  assign pick_valid = strict_any || drr_valid || refill_valid;
  assign pick_drr = !strict_any;
  assign pick_vc = VC_INDEX_W'(pick_class) * VC_INDEX_W'(VPC) + VC_INDEX_W'(vc_index[pick_class]);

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
  logic [OPEN_SLOTS-1:0] open_q;
  logic [OPEN_SLOTS-1:0] lost_q;
  logic [    OPEN_W-1:0] alloc_q;

  // DECISION
  // The pick is made in the first cycle of a slot and registered. Everything that needs
  // the picked head's size (credits, deficit, bucket, read context) is updated in the
  // second cycle, which keeps the credit counters off the arbitration path. Cells reach
  // the obuf with beat 0 in the first cycle, and a packet landing on an empty queue shows
  // on head two cycles later, again in the first cycle.
  logic                  reading_q;
  logic                  cut_q;
  logic                  bucket_ok;
  logic                  decide;
  logic                  can_start;
  logic                  start;
  logic                  refill;
  logic                  next_read;
  logic                  issue;

  assign decide = !slot_phase_q;
  assign can_start = decide && !reading_q && room && link_up && enabled_q && !cut_q &&
      bucket_ok && !open_q[alloc_q];
  assign start = can_start && pick_valid;
  assign refill = can_start && !strict_any && !(|drr_request) && (|drr_eligible);
  assign next_read = decide && reading_q && room;
  assign issue = start || next_read;

  logic                       start_q;
  logic                       next_read_q;
  logic   [      CLASSES-1:0] refill_mask_q;
  logic                       pick_drr_q;
  logic   [CLASS_INDEX_W-1:0] pick_class_q;
  logic   [   VC_INDEX_W-1:0] pick_vc_q;
  logic   [       OPEN_W-1:0] start_slot_q;
  logic   [   VC_INDEX_W-1:0] read_vc_q;
  ob_rd_t                     rd_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_q         <= 1'b0;
      next_read_q     <= 1'b0;
      refill_mask_q   <= '0;
      pick_drr_q      <= 1'b0;
      pick_class_q    <= '0;
      pick_vc_q       <= '0;
      start_slot_q    <= '0;
      read_vc_q       <= '0;
      class_pointer_q <= '0;
      vc_pointer_q    <= '0;
      rd_q            <= '0;
    end else begin
      start_q       <= start;
      next_read_q   <= next_read;
      refill_mask_q <= refill ? ~cfg.class_strict : '0;
      rd_q          <= '0;
      if (start) begin
        pick_drr_q               <= pick_drr;
        pick_class_q             <= pick_class;
        pick_vc_q                <= pick_vc;
        start_slot_q             <= alloc_q;
        read_vc_q                <= pick_vc;
        vc_pointer_q[pick_class] <= vc_next[pick_class];
        if (pick_drr) begin
          class_pointer_q <= pick_class;
        end
        rd_q.valid <= 1'b1;
        rd_q.vc    <= GR_VC_W'(pick_vc);
      end else if (next_read) begin
        rd_q.valid <= 1'b1;
        rd_q.vc    <= GR_VC_W'(read_vc_q);
      end
    end
  end

  assign rd = rd_q;

  // PICKED HEAD
  // head of the picked VC still shows the started packet in the second cycle, because
  // the obuf moves it only in the cycle after the first rd.
  logic [ CELLS_W-1:0] start_cells;
  logic [GR_LEN_W-1:0] start_bytes;
  logic [GR_LEN_W-1:0] start_final;

  assign start_cells = head[pick_vc_q].cells;
  assign start_bytes = head[pick_vc_q].bytes;
  assign start_final = start_bytes - GR_LEN_W'(1);

  // READ CONTEXT
  logic    [CELLS_W-1:0] cells_left_q;
  logic                  last_odd_q;
  logic    [ LANE_W-1:0] last_lane_q;
  logic    [ OPEN_W-1:0] read_slot_q;
  rd_tag_t               rd_tag;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reading_q    <= 1'b0;
      cells_left_q <= '0;
      last_odd_q   <= 1'b0;
      last_lane_q  <= '0;
      read_slot_q  <= '0;
    end else if (start_q) begin
      reading_q    <= (start_cells > CELLS_W'(1));
      cells_left_q <= start_cells - CELLS_W'(1);
      last_odd_q   <= start_final[LANE_W];
      last_lane_q  <= start_final[LANE_W-1:0];
      read_slot_q  <= start_slot_q;
    end else if (next_read_q) begin
      reading_q    <= (cells_left_q > CELLS_W'(1));
      cells_left_q <= cells_left_q - CELLS_W'(1);
    end
  end

  always_comb begin
    rd_tag = '0;
    if (start_q) begin
      rd_tag.valid     = 1'b1;
      rd_tag.first     = 1'b1;
      rd_tag.last      = (start_cells == CELLS_W'(1));
      rd_tag.last_odd  = start_final[LANE_W];
      rd_tag.last_lane = start_final[LANE_W-1:0];
      rd_tag.slot      = start_slot_q;
    end else if (next_read_q) begin
      rd_tag.valid     = 1'b1;
      rd_tag.last      = (cells_left_q == CELLS_W'(1));
      rd_tag.last_odd  = last_odd_q;
      rd_tag.last_lane = last_lane_q;
      rd_tag.slot      = read_slot_q;
    end
  end

  // CREDIT RELEASE
  // The VC and count are picked in the first cycle of a slot and the release goes out in
  // the second, if the VC's head was still empty in the first cycle. Such a VC cannot have
  // been picked for a start, so a release never meets a take. Only returns can change its
  // count in between, so the picked count is still covered.
  logic [           VCS-1:0][GR_IDLE_W-1:0] idle_q;
  logic [           VCS-1:0]                release_ready;
  logic                                     release_go;
  logic [    VC_INDEX_W-1:0]                release_vc;
  logic [GR_CRD_COUNT_W-1:0]                release_count;
  logic [      CREDIT_W-1:0]                release_excess;
  logic                                     release_pick_q;
  logic [    VC_INDEX_W-1:0]                release_vc_q;
  logic [GR_CRD_COUNT_W-1:0]                release_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_q <= '0;
    end else begin
      for (int vc = 0; vc < VCS; vc++) begin
        if (head[vc].valid) begin
          idle_q[vc] <= '0;
        end else if (idle_q[vc] != '1) begin
          idle_q[vc] <= idle_q[vc] + 1'b1;
        end
      end
    end
  end

  for (genvar vc = 0; vc < VCS; vc++) begin : g_release_ready
    assign release_ready[vc] = (release_idle_q != '0) && (idle_q[vc] >= release_idle_q) &&
        (credit_q[vc] > CREDIT_W'(release_keep_q));
  end

  always_comb begin
    release_vc = '0;
    for (int vc = VCS - 1; vc >= 0; vc--) begin
      if (release_ready[vc]) begin
        release_vc = VC_INDEX_W'(vc);
      end
    end
    release_excess = credit_q[release_vc] - CREDIT_W'(release_keep_q);
    release_count  = (release_excess > CREDIT_W'(GR_CRD_MAX)) ? GR_CRD_COUNT_W'(GR_CRD_MAX) :
        GR_CRD_COUNT_W'(release_excess);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_pick_q  <= 1'b0;
      release_vc_q    <= '0;
      release_count_q <= '0;
    end else begin
      release_pick_q  <= !slot_phase_q && link_up && (|release_ready);
      release_vc_q    <= release_vc;
      release_count_q <= release_count;
    end
  end

  assign release_go = slot_phase_q && link_up && release_pick_q && (idle_q[release_vc_q] != '0);

  // The record is dropped at the port if link_up has fallen since it was decided, because
  // the partner voids the counts on the same edge.
  crd_t rls_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rls_q <= '0;
    end else begin
      rls_q.valid <= release_go;
      rls_q.vc    <= release_go ? GR_VC_W'(release_vc_q) : '0;
      rls_q.count <= release_go ? release_count_q : '0;
    end
  end

  assign tx_rls = link_up ? rls_q : '0;


  // CREDITS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q <= '0;
      cover_q  <= '0;
    end else begin
      for (int vc = 0; vc < VCS; vc++) begin
        logic [CREDIT_W-1:0] grant;
        logic [CREDIT_W-1:0] take;
        logic [CREDIT_W-1:0] give_back;
        logic [CREDIT_W-1:0] next;
        grant = (tx_crd.valid && (tx_crd.vc == GR_VC_W'(vc))) ? CREDIT_W'(tx_crd.count) : '0;
        take = (start_q && (pick_vc_q == VC_INDEX_W'(vc))) ? CREDIT_W'(start_cells) : '0;
        give_back = (release_go && (release_vc_q == VC_INDEX_W'(vc))) ?
            CREDIT_W'(release_count_q) : '0;
        if (!link_up) begin
          next = '0;
        end else begin
          next = credit_q[vc] + grant - take - give_back;
        end
        credit_q[vc] <= next;
        for (int cells = 0; cells <= MAX_CELLS; cells++) begin
          cover_q[vc][cells] <= (next >= CREDIT_W'(cells));
        end
      end
    end
  end

  // DEFICITS
  // A class may be picked while its deficit is not negative and pays the packet's bytes
  // at its start, so the deficit can go below zero by up to one packet. When no eligible
  // class is left with a deficit, every class gets its quantum, capped at one quantum so
  // a class that cannot send does not bank rounds.
  deficit_t [CLASSES-1:0] deficit_q;
  deficit_t [CLASSES-1:0] quantum;
  deficit_t [CLASSES-1:0] double_quantum;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quantum        <= '0;
      double_quantum <= '0;
    end else begin
      for (int cls = 0; cls < CLASSES; cls++) begin
        quantum[cls] <= (profile.egress_quantum[cls] == '0) ? deficit_t'(1) :
            deficit_t'({1'b0, profile.egress_quantum[cls]});
        double_quantum[cls] <= (profile.egress_quantum[cls] == '0) ? deficit_t'(2) :
            deficit_t'({1'b0, profile.egress_quantum[cls], 1'b0});
      end
    end
  end

  // The refilled deficit and both deficits plus a quantum are registered in the first
  // cycle of a slot, while the deficits hold still, so the second cycle only subtracts the
  // packet and compares.
  deficit_t [CLASSES-1:0] topped_q;
  deficit_t [CLASSES-1:0] topped_plus_q;
  deficit_t [CLASSES-1:0] deficit_plus_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      topped_q       <= '0;
      topped_plus_q  <= '0;
      deficit_plus_q <= '0;
    end else begin
      for (int cls = 0; cls < CLASSES; cls++) begin
        topped_q[cls] <= (deficit_q[cls] > 0) ? quantum[cls] : deficit_q[cls] + quantum[cls];
        topped_plus_q[cls] <= (deficit_q[cls] > 0) ? double_quantum[cls] :
            deficit_q[cls] + double_quantum[cls];
        deficit_plus_q[cls] <= deficit_q[cls] + quantum[cls];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      deficit_q    <= '0;
      deficit_ok_q <= '1;
      refill_ok_q  <= '1;
    end else if (slot_phase_q) begin
      for (int cls = 0; cls < CLASSES; cls++) begin
        deficit_t base;
        deficit_t base_plus;
        deficit_t charge;
        base = refill_mask_q[cls] ? topped_q[cls] : deficit_q[cls];
        base_plus = refill_mask_q[cls] ? topped_plus_q[cls] : deficit_plus_q[cls];
        charge    = (start_q && pick_drr_q && (pick_class_q == CLASS_INDEX_W'(cls))) ?
            deficit_t'({1'b0, start_bytes}) : '0;
        deficit_q[cls]    <= base - charge;
        deficit_ok_q[cls] <= (base >= charge);
        refill_ok_q[cls]  <= (base_plus >= charge);
      end
    end
  end

  // PACING
  // The fill and the level above which a fill would pass the cap are registered, so the
  // cap compare runs beside the add.
  bucket_t bucket_q;
  bucket_t fill_q;
  bucket_t fill_limit_q;
  bucket_t charge;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q       <= bucket_t'(FILL_100G);
      fill_limit_q <= bucket_t'(BUCKET_CAP - FILL_100G);
    end else begin
      case (cfg.port_pace[port_index])
        GR_PACE_100G: begin
          fill_q       <= bucket_t'(FILL_100G);
          fill_limit_q <= bucket_t'(BUCKET_CAP - FILL_100G);
        end
        GR_PACE_50G: begin
          fill_q       <= bucket_t'(FILL_50G);
          fill_limit_q <= bucket_t'(BUCKET_CAP - FILL_50G);
        end
        default: begin
          fill_q       <= bucket_t'(FILL_25G);
          fill_limit_q <= bucket_t'(BUCKET_CAP - FILL_25G);
        end
      endcase
    end
  end

  assign charge = start_q ?
      bucket_t'({{1'b0, start_bytes} + (GR_LEN_W + 1)'(GR_LINE_OVERHEAD), 8'd0}) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bucket_q <= bucket_t'(BUCKET_CAP);
    end else begin
      bucket_q <= ((bucket_q > fill_limit_q) ? bucket_t'(BUCKET_CAP) : bucket_q + fill_q) - charge;
    end
  end

  assign bucket_ok = !bucket_q[BUCKET_W-1];

  // STALLS
  logic [VCS-1:0] head_present;

  for (genvar vc = 0; vc < VCS; vc++) begin : g_head_present
    assign head_present[vc] = head[vc].valid;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stall <= '0;
    end else begin
      for (int cls = 0; cls < CLASSES; cls++) begin
        stall[cls] <= |(head_present[cls*VPC+:VPC] & ~covered[cls*VPC+:VPC]);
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
      .in   (rd_tag),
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
  logic rx_poison;
  logic rx_err;

  assign rx_header = rx_valid && rx_tag.first && !rx_beat_index;
  assign rx_last = rx_valid && rx_tag.last && (rx_beat_index == rx_tag.last_odd);
  assign rx_discard = rx_valid && rx_tag.last && rx_beat_index && !rx_tag.last_odd;
  assign rx_push = rx_valid && !rx_discard;
  assign rx_poison = rx_last && (rx_poison_q || rd_beat.sb.poison);
  assign rx_err = rx_last && (rx_poison || lost_q[rx_tag.slot] || !link_up);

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
  out_entry_t push_entry;

  always_comb begin
    push_entry           = '0;
    push_entry.beat.data = rd_beat.data;
    if (rx_header) begin
      push_entry.beat.data[GR_HDR_BITS-1:0] = hdr_bytes;
    end
    for (int lane = 0; lane < BEAT_BYTES; lane++) begin
      push_entry.beat.keep[lane] = !rx_last || (LANE_W'(lane) <= rx_tag.last_lane);
    end
    push_entry.beat.last = rx_last;
    push_entry.beat.err  = rx_err;
    push_entry.beat.vc   = rd_beat.sb.vc;
    push_entry.poison    = rx_poison;
  end

  // OUTPUT FIFO
  logic       out_empty;
  logic       out_full;
  logic       out_pop;
  out_entry_t out_entry;

  gr_fifo #(
      .T    (out_entry_t),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (rx_push),
      .push_data(push_entry),
      .pop      (out_pop),
      .pop_data (out_entry),
      .empty    (out_empty),
      .full     (out_full),
      .count    (out_count)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else begin
      pending_q <= pending_q + (issue ? OUT_COUNT_W'(2) : '0) - OUT_COUNT_W'(rx_valid);
    end
  end

  // PORT DISABLE
  // While cut_q is set the FIFO is drained without being offered, and the packet open on
  // tx is closed by a filler beat with tlast and err. A beat already offered when the
  // port is disabled stays offered until it is taken, as AXI4-Stream requires. Reads of
  // started packets run to their end so the obuf frees every cell.
  logic tx_open_q;
  logic [GR_VC_W-1:0] tx_open_vc_q;
  logic hold_fifo_q;
  logic offer_fifo;
  logic offer_end;
  logic discard;
  logic drained;
  beat_t end_beat;

  assign offer_fifo = !out_empty && (!cut_q || hold_fifo_q);
  assign offer_end  = cut_q && !hold_fifo_q && tx_open_q;
  assign discard    = cut_q && !hold_fifo_q && !out_empty;
  assign out_pop    = (offer_fifo && tx_ready) || discard;
  assign drained    = out_empty && (pending_q == '0) && !reading_q && !start_q && (open_q == '0);

  always_comb begin
    end_beat         = '0;
    end_beat.keep[0] = 1'b1;
    end_beat.last    = 1'b1;
    end_beat.err     = 1'b1;
    end_beat.vc      = tx_open_vc_q;
  end

  assign tx_valid = offer_fifo || offer_end;
  assign tx_beat  = offer_fifo ? out_entry.beat : end_beat;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cut_q        <= 1'b0;
      hold_fifo_q  <= 1'b0;
      tx_open_q    <= 1'b0;
      tx_open_vc_q <= '0;
    end else begin
      if (!enabled_q) begin
        cut_q <= 1'b1;
      end else if (drained && !tx_open_q) begin
        cut_q <= 1'b0;
      end
      hold_fifo_q <= offer_fifo && !tx_ready;
      if (tx_valid && tx_ready) begin
        tx_open_q    <= !tx_beat.last;
        tx_open_vc_q <= tx_beat.vc;
      end
    end
  end

  // PACKET RECORDS
  // Every packet is reported once, when its last beat leaves the FIFO, whether it was sent
  // or drained by a disable. A packet sent with err because the link fell is dropped at
  // this port as LINK.
  logic                  pop_first_q;
  logic [  GR_LEN_W-1:0] pop_bytes_q;
  logic [  GR_LEN_W-1:0] pop_length;
  logic [GR_CLASS_W-1:0] pop_class;
  logic                  pop_sent;
  logic [  GR_LEN_W-1:0] pop_header_length;

  assign pop_header_length = {
    out_entry.beat.data[8*GR_HB_LEN_HI+:4], out_entry.beat.data[8*GR_HB_LEN_LO+:8]
  };
  assign pop_length = pop_first_q ? pop_header_length : pop_bytes_q;
  assign pop_class = class_of(out_entry.beat.vc);
  assign pop_sent = offer_fifo && tx_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pop_first_q <= 1'b1;
      pop_bytes_q <= '0;
      tx_pkt      <= '0;
      drop        <= '0;
    end else begin
      tx_pkt <= '0;
      drop   <= '0;
      if (out_pop) begin
        pop_first_q <= out_entry.beat.last;
        if (pop_first_q) begin
          pop_bytes_q <= pop_header_length;
        end
        if (out_entry.beat.last) begin
          if (pop_sent && !out_entry.beat.err) begin
            tx_pkt.valid <= 1'b1;
            tx_pkt.cls   <= pop_class;
            tx_pkt.bytes <= pop_length;
          end
          if (out_entry.poison || !pop_sent || out_entry.beat.err) begin
            drop.valid <= 1'b1;
            drop.cause <= out_entry.poison ? GR_DROP_POISON :
                (pop_sent ? GR_DROP_LINK : GR_DROP_FLUSH);
            drop.cls <= pop_class;
          end
        end
      end
    end
  end

  assign fl_busy = 1'b0;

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
    start_q |-> credit_q[pick_vc_q] >= CREDIT_W'(start_cells))
  else $error("gr_egress: packet started without credits for all its cells");

  for (genvar vc = 0; vc < VCS; vc++) begin : g_head_checks
    a_head_held :
    assert property (@(posedge clk) disable iff (!rst_n)
      start_q && (pick_vc_q == VC_INDEX_W'(vc)) |-> head[vc].valid && $stable(
        head[vc]
    ))
    else $error("gr_egress: head of VC %0d moved before its start was taken", vc);

    for (genvar cells = 1; cells <= MAX_CELLS; cells++) begin : g_cover
      a_cover_matches :
      assert property (@(posedge clk) disable iff (!rst_n)
        cover_q[vc][cells] == (credit_q[vc] >= CREDIT_W'(cells)))
      else $error("gr_egress: credit cover bit disagrees with the counter of VC %0d", vc);
    end
  end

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

  a_release_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
    tx_rls.valid |-> (tx_rls.count != '0) && (tx_rls.count <= GR_CRD_COUNT_W'(GR_CRD_MAX)))
  else $error("gr_egress: credit release with a bad count");

  a_release_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    release_go |-> (credit_q[release_vc_q] >= CREDIT_W'(release_count_q)) &&
        !(start_q && (pick_vc_q == release_vc_q)))
  else $error("gr_egress: credits released from a VC with a packet waiting");

  a_head_size :
  assert property (@(posedge clk) disable iff (!rst_n)
    start_q |-> (start_cells == CELLS_W'((start_final >> CELL_SHIFT) + 1'b1)) &&
        (start_bytes >= GR_LEN_W'(GR_HDR_BYTES)))
  else $error("gr_egress: head cell count disagrees with its byte count");

  a_start_paced :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !bucket_q[BUCKET_W-1])
  else $error("gr_egress: packet started with a negative pacing bucket");

  a_start_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> enabled_q && !cut_q)
  else $error("gr_egress: packet started on a disabled port");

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
      {tx_valid, rd.valid, link_up, tx_crd.valid, tx_rls.valid, tx_pkt.valid, drop.valid}
  ))
  else $error("gr_egress: unknown control");

endmodule
