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
  localparam int unsigned INDEX_W = GR_TABLE_INDEX_W;
  localparam int unsigned LOOKUP_LAT = 4;
  localparam int unsigned VCS = gr_vcs(CFG);
  localparam int unsigned LAST_PHASE =
      (CFG.vcs_per_class - 1 < GR_MAX_HOP_PHASE) ? CFG.vcs_per_class - 1 : GR_MAX_HOP_PHASE;

  typedef logic [PORT_W-1:0] port_t;
  typedef logic [GR_VC_W-1:0] vc_t;
  typedef logic [INDEX_W-1:0] index_t;

  if (VCS > (1 << GR_VC_W)) begin : g_bad_vcs
    $error("gr_route: VC count exceeds the VC field");
  end

  function automatic logic index_in_range(gr_table_e table_number, index_t index);
    case (table_number)
      GR_TABLE_GROUP:  return 32'(index) < CFG.group_entries;
      GR_TABLE_SWITCH: return 32'(index) < CFG.switch_entries;
      default:         return 32'(index) < CFG.endpoint_entries;
    endcase
  endfunction

  // BANK STATE
  logic                                  active;
  logic                                  copy_busy;
  logic                                  lookup_bank;
  logic                                  stale_in_flight;

  gr_route_entry_t                       group_entry;
  gr_route_entry_t                       local_entry;
  logic            [GR_TABLE_PORT_W-1:0] list_group;
  logic                                  draw_valid;
  logic            [GR_TABLE_PORT_W-1:0] draw_primary;

  assign lookup_bank = swap ? !active : active;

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

  assign incoming_count = shadow[!active].ugal_count;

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
  logic                               at_own_switch;
  index_t                             lookup_group;
  index_t                             lookup_local;

  assign hdr           = req.hdr;
  assign via_inter     = hdr.nonmin && (hdr.inter_group != cfg.own_group);
  assign route_group   = via_inter ? hdr.inter_group : hdr.dst_group;
  assign leave_group   = (route_group != cfg.own_group);

  assign at_own_switch = (hdr.dst_switch == cfg.own_switch);

  always_comb begin
    if (leave_group) begin
      table_sel = GR_TABLE_GROUP;
    end else if (!at_own_switch) begin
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

  // The switch and endpoint tables share one RAM, so its address depends on the switch compare.
  assign lookup_group = index_t'(route_group);
  assign lookup_local = at_own_switch ? index_t'(hdr.dst_endpoint) : index_t'(hdr.dst_switch);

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
      s1_index_ok_q    <= index_in_range(table_sel, leave_group ? lookup_group : lookup_local);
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

  assign s1_entry = (s1_table_q == GR_TABLE_GROUP) ? group_entry : local_entry;
  assign s1_primary_ok = (32'(s1_entry.primary) < CFG.ports);
  assign s1_alternate_ok = s1_adaptive_q && (32'(s1_entry.alternate) < CFG.ports) &&
      (s1_entry.alternate != s1_entry.primary);

  // The drawn group's entry is read from the bank the packet latched.
  logic [GR_GROUP_W-1:0] s1_draw_group;
  logic                  draw_rd_en;

  assign s1_draw_group = list_group;
  assign draw_rd_en    = s1_valid_q && s1_ugal_q;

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

  assign draw_ok    = draw_valid && (32'(draw_primary) < CFG.ports) &&
      !s2_draw_local_q;
  assign draw_port = port_t'(draw_primary);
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

  // TABLES
  gr_route_tables #(
      .CFG        (CFG),
      .rt_wr_t    (rt_wr_t),
      .rt_rd_t    (rt_rd_t),
      .rt_rd_rsp_t(rt_rd_rsp_t)
  ) u_tables (
      .clk            (clk),
      .rst_n          (rst_n),
      .rt_wr          (rt_wr),
      .swap           (swap),
      .active         (active),
      .copy_busy      (copy_busy),
      .rt_rd          (rt_rd),
      .rt_rd_rsp      (rt_rd_rsp),
      .lookup_valid   (req.valid),
      .lookup_bank    (lookup_bank),
      .lookup_group   (lookup_group),
      .lookup_endpoint(at_own_switch),
      .lookup_local   (lookup_local),
      .lookup_draw    (draw_index_q[lookup_bank]),
      .group_entry    (group_entry),
      .local_entry    (local_entry),
      .list_group     (list_group),
      .draw_rd_en     (draw_rd_en),
      .draw_bank      (s1_bank_q),
      .draw_group     (index_t'(s1_draw_group)),
      .draw_valid     (draw_valid),
      .draw_primary   (draw_primary),
      .init_done      (init_done)
  );

  // SWAP BUSY
  // Shadow writes wait after a swap until the copy has ended and no packet of the old bank is
  // left in the pipeline.
  assign stale_in_flight = (s1_valid_q && (s1_bank_q != active)) ||
      (s2_valid_q && (s2_bank_q != active)) || (s3_valid_q && (s3_bank_q != active)) ||
      (rsp.valid && (rsp_bank_q != active));

  assign swap_busy = copy_busy || stale_in_flight;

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

  a_draw_read_lookup :
  assert property (@(posedge clk) disable iff (!rst_n) draw_rd_en |-> s1_valid_q)
  else $error("gr_route: draw RAM read without a lookup");

  // The list length of the bank a swap activates must have settled a cycle earlier, because
  // the draw index of each bank is registered.
  a_count_settled :
  assert property (@(posedge clk) disable iff (!rst_n) swap |-> $stable(incoming_count))
  else $error("gr_route: list length changed in the cycle before a swap");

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
