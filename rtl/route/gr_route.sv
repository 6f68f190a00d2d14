// Route lookup of one input port over its shadowed group, switch and endpoint tables.
module gr_route #(
    parameter gr_pkg::gr_cfg_t CFG = gr_pkg::GR_CFG_FULL,
    parameter type rt_req_t = logic,
    parameter type rt_rsp_t = logic,
    parameter type rt_wr_t = logic,
    parameter type rt_rd_t = logic,
    parameter type rt_rd_rsp_t = logic,
    parameter type csr_cfg_t = logic,
    parameter type csr_shadow_t = logic,
    localparam int unsigned PORT_W = gr_pkg::gr_port_w(CFG)
) (
    input  logic                                                clk,
    input  logic                                                rst_n,
    input  logic        [   PORT_W-1:0]                         port_index,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only identity, port types and enables of the shared configuration are used here.
    input  csr_cfg_t                                            cfg,
    // Of the shadowed registers only the route modes, UGAL biases and list lengths are used.
    input  csr_shadow_t [          1:0]                         shadow,
    /* verilator lint_on UNUSEDSIGNAL */
    input  rt_wr_t                                              rt_wr,
    input  logic                                                swap,
    output logic                                                swap_busy,
    input  rt_rd_t                                              rt_rd,
    output rt_rd_rsp_t                                          rt_rd_rsp,
    input  logic        [CFG.ports-1:0][gr_pkg::GR_DEPTH_W-1:0] depth,
    input  rt_req_t                                             req,
    output rt_rsp_t                                             rsp,
    output logic                                                init_done
);

  import gr_pkg::*;

  // SIZES
  localparam int unsigned TABLES = 4;  // group, switch, endpoint, intermediate-group list
  localparam int unsigned INDEX_W = GR_TABLE_INDEX_W;
  localparam int unsigned RAM_ADDR_W = INDEX_W + 1;  // {bank, index}
  localparam int unsigned ENTRY_W = $bits(gr_route_entry_t);
  localparam int unsigned LOOKUP_LAT = 4;
  localparam int unsigned CSR_RD_LAT = 8;
  localparam int unsigned VCS = gr_vcs(CFG);
  localparam int unsigned LAST_PHASE =
      (CFG.vcs_per_class - 1 < GR_MAX_HOP_PHASE) ? CFG.vcs_per_class - 1 : GR_MAX_HOP_PHASE;

  typedef logic [PORT_W-1:0] port_t;
  typedef logic [GR_VC_W-1:0] vc_t;
  typedef logic [INDEX_W-1:0] index_t;
  typedef logic [RAM_ADDR_W-1:0] ram_addr_t;

  function automatic int unsigned table_entries(gr_table_e table_number);
    case (table_number)
      GR_TABLE_GROUP:  return CFG.group_entries;
      GR_TABLE_SWITCH: return CFG.switch_entries;
      GR_TABLE_UGAL:   return GR_UGAL_LIST;
      default:         return CFG.endpoint_entries;
    endcase
  endfunction

  localparam int unsigned ROUTE_ENTRIES =
      (CFG.group_entries > CFG.switch_entries) ?
      ((CFG.group_entries > CFG.endpoint_entries) ? CFG.group_entries : CFG.endpoint_entries) :
      ((CFG.switch_entries > CFG.endpoint_entries) ? CFG.switch_entries : CFG.endpoint_entries);
  localparam int unsigned MAX_ENTRIES =
      (ROUTE_ENTRIES > GR_UGAL_LIST) ? ROUTE_ENTRIES : GR_UGAL_LIST;

  if (MAX_ENTRIES > (1 << INDEX_W)) begin : g_bad_entries
    $error("gr_route: a table has more entries than the register index can address");
  end

  if (VCS > (1 << GR_VC_W)) begin : g_bad_vcs
    $error("gr_route: VC count exceeds the VC field");
  end

  function automatic logic index_in_range(gr_table_e table_number, index_t index);
    return 32'(index) < table_entries(table_number);
  endfunction

  // TABLE RAMS
  // The tables are stored without check bits: only the buffer memories are protected, and the
  // encoder would sit on the write path behind rt_wr and the walk. The walk below clears the
  // tables, so the wrappers' status outputs are left unused.
  logic            [TABLES-1:0] ram_rd_en;
  ram_addr_t       [TABLES-1:0] ram_rd_addr;
  gr_route_entry_t [TABLES-1:0] ram_rd_data;
  logic            [TABLES-1:0] ram_wr_en;
  ram_addr_t       [TABLES-1:0] ram_wr_addr;
  gr_route_entry_t [TABLES-1:0] ram_wr_data;

  for (genvar t = 0; t < TABLES; t++) begin : g_table
    localparam int unsigned DEPTH = 2 * table_entries(gr_table_e'(t));
    localparam int unsigned ADDR_W = gr_clog2(DEPTH);

    logic [ENTRY_W-1:0] rd_word;
    /* verilator lint_off UNUSEDSIGNAL */
    logic [        1:0] rd_err;
    logic [        1:0] scrub_err;
    logic               scrub_hold;
    logic               ram_init_done;
    /* verilator lint_on UNUSEDSIGNAL */

    gr_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(ENTRY_W),
        .ECC  (1'b0)
    ) u_ram (
        .clk           (clk),
        .rst_n         (rst_n),
        .wr_en         (ram_wr_en[t]),
        .wr_addr       (ADDR_W'({ram_wr_addr[t][INDEX_W], ram_wr_addr[t][ADDR_W-2:0]})),
        .wr_data       (ram_wr_data[t]),
        .rd_en         (ram_rd_en[t]),
        .rd_addr       (ADDR_W'({ram_rd_addr[t][INDEX_W], ram_rd_addr[t][ADDR_W-2:0]})),
        .rd_data       (rd_word),
        .rd_err        (rd_err),
        .scrub_en      (1'b0),
        .scrub_interval('0),
        .scrub_err     (scrub_err),
        .scrub_hold    (scrub_hold),
        .init_done     (ram_init_done)
    );

    assign ram_rd_data[t] = rd_word;
  end

  // DRAW RAM
  // A second copy of the group table's valid bit and primary port, read one cycle after the
  // lookup at the drawn group. It is written with the group table and copied from its read
  // data, so its read port serves only the UGAL check.
  typedef struct packed {
    logic                       valid;
    logic [GR_TABLE_PORT_W-1:0] primary;
  } draw_entry_t;

  localparam int unsigned DRAW_DEPTH = 2 * CFG.group_entries;
  localparam int unsigned DRAW_ADDR_W = gr_clog2(DRAW_DEPTH);

  logic              draw_rd_en;
  ram_addr_t         draw_rd_addr;
  draw_entry_t       draw_rd_data;
  logic              draw_wr_en;
  ram_addr_t         draw_wr_addr;
  draw_entry_t       draw_wr_data;

  /* verilator lint_off UNUSEDSIGNAL */
  logic        [1:0] draw_rd_err;
  logic        [1:0] draw_scrub_err;
  logic              draw_scrub_hold;
  logic              draw_init_done;
  /* verilator lint_on UNUSEDSIGNAL */

  gr_ram_1r1w #(
      .DEPTH(DRAW_DEPTH),
      .WIDTH($bits(draw_entry_t)),
      .ECC  (1'b0)
  ) u_draw_ram (
      .clk           (clk),
      .rst_n         (rst_n),
      .wr_en         (draw_wr_en),
      .wr_addr       (DRAW_ADDR_W'({draw_wr_addr[INDEX_W], draw_wr_addr[DRAW_ADDR_W-2:0]})),
      .wr_data       (draw_wr_data),
      .rd_en         (draw_rd_en),
      .rd_addr       (DRAW_ADDR_W'({draw_rd_addr[INDEX_W], draw_rd_addr[DRAW_ADDR_W-2:0]})),
      .rd_data       (draw_rd_data),
      .rd_err        (draw_rd_err),
      .scrub_en      (1'b0),
      .scrub_interval('0),
      .scrub_err     (draw_scrub_err),
      .scrub_hold    (draw_scrub_hold),
      .init_done     (draw_init_done)
  );

  // BANK STATE
  logic      active_q;
  logic      init_active_q;
  ram_addr_t init_addr_q;
  logic      copy_active_q;
  index_t    copy_index_q;
  logic      copy_data_q;  // copy read data at the RAM outputs
  index_t    copy_data_index_q;
  logic      copy_wr_q;
  index_t    copy_wr_index_q;
  logic      lookup_bank;
  logic      stale_in_flight;

  assign lookup_bank = swap ? !active_q : active_q;

  // DRAW
  // A 16-bit LFSR advanced eight steps per cycle gives a fresh byte every cycle; the port
  // number is folded in so that ports draw different groups. The byte times the list length
  // of each bank is registered, so a request only picks the bank's index.
  localparam int unsigned LFSR_W = 16;
  localparam logic [LFSR_W-1:0] LFSR_SEED = 16'hACE1;

  typedef logic [GR_UGAL_COUNT_W-1:0] count_t;

  function automatic logic [LFSR_W-1:0] lfsr_advance(logic [LFSR_W-1:0] state);
    logic [LFSR_W-1:0] next;
    next = state;
    for (int step = 0; step < 8; step++) begin
      next = {next[LFSR_W-2:0], next[15] ^ next[13] ^ next[12] ^ next[10]};
    end
    return next;
  endfunction

  // A length of 0 acts as 1, and lengths above the list size are taken as the list size.
  function automatic count_t list_length(count_t count);
    if (count == '0) begin
      return count_t'(1);
    end else if (32'(count) > GR_UGAL_LIST) begin
      return count_t'(GR_UGAL_LIST);
    end
    return count;
  endfunction

  logic   [LFSR_W-1:0] lfsr_q;
  logic   [       7:0] draw_byte_q;
  index_t [       1:0] draw_index_q;

  count_t              incoming_count;

  assign incoming_count = shadow[!active_q].ugal_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lfsr_q       <= LFSR_SEED;
      draw_byte_q  <= '0;
      draw_index_q <= '0;
    end else begin
      lfsr_q      <= lfsr_advance(lfsr_q);
      draw_byte_q <= lfsr_q[7:0] ^ 8'(port_index);
      for (int b = 0; b < 2; b++) begin
        draw_index_q[b] <=
            index_t'(({9'd0, draw_byte_q} * 17'(list_length(shadow[b].ugal_count))) >> 8);
      end
    end
  end

  // STAGE 0: REQUEST AND TABLE READ
  /* verilator lint_off UNUSEDSIGNAL */
  // Length, ECN, CRC and VC fields play no part in the lookup.
  gr_hdr_t                            hdr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                               via_inter;
  logic              [GR_GROUP_W-1:0] route_group;
  logic                               leave_group;
  gr_table_e                          table_sel;
  gr_class_profile_t                  profile;
  logic                               adaptive;
  index_t            [    TABLES-1:0] lookup_index;

  assign hdr         = req.hdr;
  assign via_inter   = hdr.nonmin && (hdr.inter_group != cfg.own_group);
  assign route_group = via_inter ? hdr.inter_group : hdr.dst_group;
  assign leave_group = (route_group != cfg.own_group);

  always_comb begin
    if (leave_group) begin
      table_sel = GR_TABLE_GROUP;
    end else if (hdr.dst_switch != cfg.own_switch) begin
      table_sel = GR_TABLE_SWITCH;
    end else begin
      table_sel = GR_TABLE_ENDPOINT;
    end
  end

  // A class outside the build has no profile and routes deterministically.
  always_comb begin
    profile = '{ordered: 1'b1, mode: GR_ROUTE_DET};
    for (int c = 0; c < CFG.classes; c++) begin
      if (32'(hdr.cls) == c) begin
        profile = shadow[lookup_bank].class_profile[c];
      end
    end
  end

  // A UGAL class takes its minimal port by the adaptive choice, ahead of the UGAL check.
  assign adaptive = leave_group && !profile.ordered &&
      ((profile.mode == GR_ROUTE_ADAPTIVE) || (profile.mode == GR_ROUTE_UGAL));

  // UGAL decides only packets that enter on an endpoint port, lack the flag and leave the group.
  logic                 ugal;
  logic [GR_BIAS_W-1:0] bias;

  assign ugal = leave_group && !hdr.nonmin && !profile.ordered &&
      (profile.mode == GR_ROUTE_UGAL) && (cfg.port_type[port_index] == GR_PORT_ENDPOINT);

  always_comb begin
    bias = '0;
    for (int c = 0; c < CFG.classes; c++) begin
      if (32'(hdr.cls) == c) begin
        bias = shadow[lookup_bank].ugal_bias[c];
      end
    end
  end

  assign lookup_index[GR_TABLE_GROUP] = index_t'(route_group);
  assign lookup_index[GR_TABLE_SWITCH] = index_t'(hdr.dst_switch);
  assign lookup_index[GR_TABLE_ENDPOINT] = index_t'(hdr.dst_endpoint);
  assign lookup_index[GR_TABLE_UGAL] = draw_index_q[lookup_bank];

  logic                       s1_valid_q;
  logic                       s1_bank_q;
  gr_table_e                  s1_table_q;
  logic                       s1_index_ok_q;
  logic                       s1_adaptive_q;
  vc_t                        s1_vc_q;
  logic                       s1_phase_over_q;
  logic                       s1_phase_last_q;
  logic                       s1_nonmin_q;
  logic      [GR_GROUP_W-1:0] s1_inter_group_q;
  logic                       s1_ugal_q;
  logic      [ GR_BIAS_W-1:0] s1_bias_q;
  logic      [GR_GROUP_W-1:0] s1_dst_group_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s1_bank_q  <= 1'b0;
    end else begin
      s1_valid_q <= req.valid;
      s1_bank_q  <= lookup_bank;
    end
  end

  always_ff @(posedge clk) begin
    if (req.valid) begin
      s1_table_q       <= table_sel;
      s1_index_ok_q    <= index_in_range(table_sel, lookup_index[table_sel]);
      s1_adaptive_q    <= adaptive;
      s1_vc_q          <= vc_t'(hdr.cls) * vc_t'(CFG.vcs_per_class) + vc_t'(hdr.hop_phase);
      s1_phase_over_q  <= (32'(hdr.hop_phase) > LAST_PHASE) || (32'(hdr.cls) >= CFG.classes);
      s1_phase_last_q  <= (32'(hdr.hop_phase) == LAST_PHASE);
      s1_nonmin_q      <= via_inter;
      s1_inter_group_q <= hdr.inter_group;
      s1_ugal_q        <= ugal;
      s1_bias_q        <= bias;
      s1_dst_group_q   <= hdr.dst_group;
    end
  end

  // STAGE 1: ENTRY
  gr_route_entry_t s1_entry;
  logic            s1_primary_ok;
  logic            s1_alternate_ok;

  assign s1_entry = ram_rd_data[s1_table_q];
  assign s1_primary_ok = (32'(s1_entry.primary) < CFG.ports);
  assign s1_alternate_ok = s1_adaptive_q && (32'(s1_entry.alternate) < CFG.ports) &&
      (s1_entry.alternate != s1_entry.primary);

  // The drawn group's entry is read from the bank the packet latched.
  logic [GR_GROUP_W-1:0] s1_draw_group;

  assign s1_draw_group = ram_rd_data[GR_TABLE_UGAL].primary;
  assign draw_rd_en    = s1_valid_q && s1_ugal_q;
  assign draw_rd_addr  = {s1_bank_q, index_t'(s1_draw_group)};

  logic                   s2_valid_q;
  logic                   s2_bank_q;
  logic                   s2_hit_q;
  port_t                  s2_primary_q;
  port_t                  s2_alternate_q;
  logic                   s2_alternate_ok_q;
  vc_t                    s2_vc_q;
  logic                   s2_phase_over_q;
  logic                   s2_phase_last_q;
  logic                   s2_nonmin_q;
  logic  [GR_GROUP_W-1:0] s2_inter_group_q;
  logic                   s2_ugal_q;
  logic  [ GR_BIAS_W-1:0] s2_bias_q;
  logic  [GR_GROUP_W-1:0] s2_draw_group_q;
  logic                   s2_draw_local_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q <= 1'b0;
      s2_bank_q  <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
      s2_bank_q  <= s1_bank_q;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid_q) begin
      s2_hit_q          <= s1_index_ok_q && s1_entry.valid && s1_primary_ok;
      s2_primary_q      <= port_t'(s1_entry.primary);
      s2_alternate_q    <= port_t'(s1_entry.alternate);
      s2_alternate_ok_q <= s1_alternate_ok;
      s2_vc_q           <= s1_vc_q;
      s2_phase_over_q   <= s1_phase_over_q;
      s2_phase_last_q   <= s1_phase_last_q;
      s2_nonmin_q       <= s1_nonmin_q;
      s2_inter_group_q  <= s1_inter_group_q;
      s2_ugal_q         <= s1_ugal_q;
      s2_bias_q         <= s1_bias_q;
      s2_draw_group_q   <= s1_draw_group;
      s2_draw_local_q   <= (s1_draw_group == cfg.own_group) || (s1_draw_group == s1_dst_group_q);
    end
  end

  // STAGE 2: ADAPTIVE CHOICE
  // A disabled port reports depth 0 once its buffer is flushed, so the enables are compared
  // before the depths. The depth decides only when both candidates are enabled or both are not.
  logic [GR_DEPTH_W-1:0] primary_depth;
  logic [GR_DEPTH_W-1:0] alternate_depth;
  logic                  primary_en;
  logic                  alternate_en;
  logic                  alternate_better;
  logic                  use_alternate;

  assign primary_depth = depth[s2_primary_q];
  assign alternate_depth = depth[s2_alternate_q];
  assign primary_en = cfg.port_en[s2_primary_q];
  assign alternate_en = cfg.port_en[s2_alternate_q];
  assign alternate_better = (primary_en != alternate_en) ? alternate_en :
      (alternate_depth < primary_depth);
  assign use_alternate = s2_alternate_ok_q && alternate_better;

  // UGAL candidate: the drawn group's primary port and its depth.
  logic                   draw_ok;
  port_t                  draw_port;
  logic  [GR_DEPTH_W-1:0] draw_depth;
  logic                   draw_en;

  assign draw_ok    = draw_rd_data.valid && (32'(draw_rd_data.primary) < CFG.ports) &&
      !s2_draw_local_q;
  assign draw_port = port_t'(draw_rd_data.primary);
  assign draw_depth = depth[draw_port];
  assign draw_en = cfg.port_en[draw_port];

  logic                   s3_valid_q;
  logic                   s3_bank_q;
  logic                   s3_hit_q;
  port_t                  s3_port_q;
  vc_t                    s3_vc_q;
  logic                   s3_phase_over_q;
  logic                   s3_phase_last_q;
  logic                   s3_nonmin_q;
  logic  [GR_GROUP_W-1:0] s3_inter_group_q;
  logic  [ GR_BIAS_W-1:0] s3_bias_q;
  logic  [GR_GROUP_W-1:0] s3_draw_group_q;
  logic                   s3_draw_ok_q;
  port_t                  s3_draw_port_q;
  logic  [GR_DEPTH_W-1:0] s3_min_depth_q;
  logic  [GR_DEPTH_W-1:0] s3_draw_depth_q;
  logic                   s3_min_en_q;
  logic                   s3_draw_en_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid_q <= 1'b0;
      s3_bank_q  <= 1'b0;
    end else begin
      s3_valid_q <= s2_valid_q;
      s3_bank_q  <= s2_bank_q;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid_q) begin
      s3_hit_q         <= s2_hit_q;
      s3_port_q        <= use_alternate ? s2_alternate_q : s2_primary_q;
      s3_vc_q          <= s2_vc_q;
      s3_phase_over_q  <= s2_phase_over_q;
      s3_phase_last_q  <= s2_phase_last_q;
      s3_nonmin_q      <= s2_nonmin_q;
      s3_inter_group_q <= s2_inter_group_q;
      s3_bias_q        <= s2_bias_q;
      s3_draw_group_q  <= s2_draw_group_q;
      s3_draw_ok_q     <= s2_ugal_q && draw_ok;
      s3_draw_port_q   <= draw_port;
      s3_min_depth_q   <= use_alternate ? alternate_depth : primary_depth;
      s3_draw_depth_q  <= draw_depth;
      s3_min_en_q      <= use_alternate ? alternate_en : primary_en;
      s3_draw_en_q     <= draw_en;
    end
  end

  // STAGE 3: UGAL DECISION AND PORT CHECKS
  // A miss on the minimal entry leaves no q_min, so such a packet is dropped as a miss. As in
  // the adaptive choice, an enabled candidate wins over a disabled one before depths count.
  logic                   take_nonmin;
  logic                   nonmin_better;
  logic  [GR_DEPTH_W+1:0] nonmin_limit;
  port_t                  out_port;

  assign nonmin_limit = {1'b0, s3_draw_depth_q, 1'b0} + (GR_DEPTH_W + 2)'(s3_bias_q);
  assign nonmin_better = (s3_min_en_q != s3_draw_en_q) ? s3_draw_en_q :
      ((GR_DEPTH_W + 2)'(s3_min_depth_q) > nonmin_limit);
  assign take_nonmin = s3_draw_ok_q && s3_hit_q && nonmin_better;
  assign out_port = take_nonmin ? s3_draw_port_q : s3_port_q;

  logic     port_global;
  logic     phase_drop;
  logic     port_disabled;
  gr_drop_e cause;

  assign port_global   = (cfg.port_type[out_port] == GR_PORT_GLOBAL);
  assign phase_drop    = s3_phase_over_q || (port_global && s3_phase_last_q);
  assign port_disabled = take_nonmin ? !s3_draw_en_q : !s3_min_en_q;

  always_comb begin
    if (!s3_hit_q) begin
      cause = GR_DROP_MISS;
    end else if (phase_drop) begin
      cause = GR_DROP_PHASE;
    end else begin
      cause = GR_DROP_DISABLED;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp <= '0;
    end else begin
      rsp.valid <= s3_valid_q;
      if (s3_valid_q) begin
        rsp.drop        <= !s3_hit_q || phase_drop || port_disabled;
        rsp.cause       <= cause;
        rsp.port        <= s3_hit_q ? out_port : '0;
        rsp.vc          <= s3_vc_q;
        rsp.nonmin      <= s3_nonmin_q || take_nonmin;
        rsp.inter_group <= take_nonmin ? s3_draw_group_q : s3_inter_group_q;
      end
    end
  end

  logic rsp_bank_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_bank_q <= 1'b0;
    end else begin
      rsp_bank_q <= s3_bank_q;
    end
  end

  // SWAP AND COPY
  // The copy reads the new active bank only in cycles the lookup and the CSR read leave free,
  // and writes the same index of the new shadow bank two cycles later. The read data is
  // registered first, so the wrappers' decoder and encoder are not on one path.
  logic csr_rd_pending_q;
  logic copy_rd;
  logic csr_rd;
  logic copy_last;

  assign csr_rd    = !req.valid && csr_rd_pending_q;
  assign copy_rd   = !req.valid && !csr_rd_pending_q && copy_active_q;
  assign copy_last = (32'(copy_index_q) == MAX_ENTRIES - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q          <= 1'b0;
      copy_active_q     <= 1'b0;
      copy_index_q      <= '0;
      copy_data_q       <= 1'b0;
      copy_data_index_q <= '0;
      copy_wr_q         <= 1'b0;
      copy_wr_index_q   <= '0;
    end else begin
      copy_data_q <= copy_rd;
      copy_wr_q   <= copy_data_q;
      if (copy_rd) begin
        copy_data_index_q <= copy_index_q;
      end
      if (copy_data_q) begin
        copy_wr_index_q <= copy_data_index_q;
      end
      if (swap) begin
        active_q      <= !active_q;
        copy_active_q <= 1'b1;
        copy_index_q  <= '0;
      end else if (copy_rd) begin
        copy_active_q <= !copy_last;
        copy_index_q  <= copy_index_q + 1'b1;
      end
    end
  end

  assign stale_in_flight = (s1_valid_q && (s1_bank_q != active_q)) ||
      (s2_valid_q && (s2_bank_q != active_q)) || (s3_valid_q && (s3_bank_q != active_q)) ||
      (rsp.valid && (rsp_bank_q != active_q));

  assign swap_busy = copy_active_q || copy_data_q || copy_wr_q || stale_in_flight;

  gr_route_entry_t [TABLES-1:0] copy_entry_q;

  always_ff @(posedge clk) begin
    if (copy_data_q) begin
      copy_entry_q <= ram_rd_data;
    end
  end

  // INITIALIZATION WALK
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_active_q <= 1'b1;
      init_addr_q   <= '0;
    end else if (init_active_q) begin
      init_addr_q   <= init_addr_q + 1'b1;
      init_active_q <= (32'(init_addr_q) != 2 * MAX_ENTRIES - 1);
    end
  end

  assign init_done = !init_active_q;

  // CSR READ
  gr_table_e csr_rd_table_q;
  index_t    csr_rd_index_q;
  logic      csr_rd_data_q;
  gr_table_e csr_rd_data_table_q;
  logic      csr_rd_data_ok_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_rd_pending_q <= 1'b0;
      csr_rd_data_q    <= 1'b0;
    end else begin
      csr_rd_data_q <= csr_rd;
      if (rt_rd.valid) begin
        csr_rd_pending_q <= 1'b1;
      end else if (csr_rd) begin
        csr_rd_pending_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rt_rd.valid) begin
      csr_rd_table_q <= rt_rd.table_sel;
      csr_rd_index_q <= rt_rd.index;
    end
    // A read that lands during the walk answers an invalid entry, which is what the walk
    // is about to write there.
    if (csr_rd) begin
      csr_rd_data_table_q <= csr_rd_table_q;
      csr_rd_data_ok_q    <= index_in_range(csr_rd_table_q, csr_rd_index_q) && !init_active_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rt_rd_rsp <= '0;
    end else begin
      rt_rd_rsp.valid <= csr_rd_data_q;
      if (csr_rd_data_q) begin
        rt_rd_rsp.entry <= csr_rd_data_ok_q ? ram_rd_data[csr_rd_data_table_q] : '0;
      end
    end
  end

  // While the copy runs the shadow bank is only partly written, so reads are taken from the
  // active bank, which is what the shadow will hold once the copy ends.
  logic csr_rd_bank;

  assign csr_rd_bank = copy_active_q ? active_q : !active_q;

  // RAM READ PORTS
  always_comb begin
    for (int t = 0; t < TABLES; t++) begin
      ram_rd_en[t]   = 1'b0;
      ram_rd_addr[t] = '0;
      if (req.valid) begin
        ram_rd_en[t]   = 1'b1;
        ram_rd_addr[t] = {lookup_bank, lookup_index[t]};
      end else if (csr_rd) begin
        ram_rd_en[t] = (csr_rd_table_q == gr_table_e'(t)) &&
            index_in_range(gr_table_e'(t), csr_rd_index_q);
        ram_rd_addr[t] = {csr_rd_bank, csr_rd_index_q};
      end else if (copy_rd) begin
        ram_rd_en[t]   = index_in_range(gr_table_e'(t), copy_index_q);
        ram_rd_addr[t] = {active_q, copy_index_q};
      end
      if (!index_in_range(gr_table_e'(t), ram_rd_addr[t][INDEX_W-1:0])) begin
        ram_rd_en[t] = 1'b0;
      end
    end
  end

  // RAM WRITE PORTS
  always_comb begin
    for (int t = 0; t < TABLES; t++) begin
      ram_wr_en[t]   = 1'b0;
      ram_wr_addr[t] = '0;
      ram_wr_data[t] = '0;
      if (init_active_q) begin
        ram_wr_en[t]   = index_in_range(gr_table_e'(t), init_addr_q[INDEX_W-1:0]);
        ram_wr_addr[t] = init_addr_q;
      end else if (copy_wr_q) begin
        ram_wr_en[t]   = index_in_range(gr_table_e'(t), copy_wr_index_q);
        ram_wr_addr[t] = {!active_q, copy_wr_index_q};
        ram_wr_data[t] = copy_entry_q[t];
      end else if (rt_wr.valid && (rt_wr.table_sel == gr_table_e'(t))) begin
        ram_wr_en[t]   = index_in_range(gr_table_e'(t), rt_wr.index);
        ram_wr_addr[t] = {!active_q, rt_wr.index};
        ram_wr_data[t] = rt_wr.entry;
      end
    end
  end

  // DRAW RAM WRITE PORT
  // Written with every group table write, including the walk and the copy.
  always_comb begin
    draw_wr_en = ram_wr_en[GR_TABLE_GROUP];
    draw_wr_addr = ram_wr_addr[GR_TABLE_GROUP];
    draw_wr_data = '{
        valid: ram_wr_data[GR_TABLE_GROUP].valid,
        primary: ram_wr_data[GR_TABLE_GROUP].primary
    };
  end

  // ASSERTIONS
  a_req_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) req.valid |=> !req.valid)
  else $error("gr_route: requests less than a slot apart");

  a_req_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) req.valid |-> init_done)
  else $error("gr_route: request during the initialization walk");

  a_rsp_latency :
  assert property (@(posedge clk) disable iff (!rst_n) req.valid |-> ##LOOKUP_LAT rsp.valid)
  else $error("gr_route: response not at the fixed latency");

  a_rsp_has_req :
  assert property (@(posedge clk) disable iff (!rst_n) rsp.valid |-> $past(req.valid, LOOKUP_LAT))
  else $error("gr_route: response without a request");

  a_wr_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    rt_wr.valid |-> init_done && !swap_busy && !swap)
  else $error("gr_route: table write while initializing or swapping");

  a_swap_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) swap |-> init_done && !swap_busy)
  else $error("gr_route: swap while the previous one is busy");

  a_rd_single :
  assert property (@(posedge clk) disable iff (!rst_n)
    rt_rd.valid |-> !csr_rd_pending_q && !csr_rd_data_q)
  else $error("gr_route: table read while one is outstanding");

  a_rd_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
    rt_rd.valid |-> ##[1:CSR_RD_LAT] rt_rd_rsp.valid)
  else $error("gr_route: table read not answered in time");

  a_rd_port_single_user :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({req.valid, csr_rd, copy_rd}))
  else $error("gr_route: two users on the table read port");

  a_draw_read_lookup :
  assert property (@(posedge clk) disable iff (!rst_n) draw_rd_en |-> s1_valid_q)
  else $error("gr_route: draw RAM read without a lookup");

  // The list length of the bank a swap activates must have settled a cycle earlier, because
  // the draw index of each bank is registered.
  a_count_settled :
  assert property (@(posedge clk) disable iff (!rst_n) swap |-> $stable(incoming_count))
  else $error("gr_route: list length changed in the cycle before a swap");

  a_copy_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) copy_active_q |-> init_done)
  else $error("gr_route: copy during the initialization walk");

  a_rsp_known :
  assert property (@(posedge clk) disable iff (!rst_n) rsp.valid |-> !$isunknown(
      {rsp.drop, rsp.cause, rsp.port, rsp.vc}
  ))
  else $error("gr_route: unknown response");

  a_vc_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    (rsp.valid && !rsp.drop) |-> (32'(rsp.vc) < VCS))
  else $error("gr_route: output VC out of range");

endmodule
