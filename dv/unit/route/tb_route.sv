// Unit testbench for gr_route against a table model written from the routing rules.
`include "gr_typedef.svh"

`ifndef TB_CFG
`define TB_CFG GR_CFG_FULL
`endif

module tb;

  import gr_pkg::*;

  localparam gr_cfg_t CFG = gr_pkg::`TB_CFG;
  localparam int unsigned PORTS = CFG.ports;
  localparam int unsigned PORT_W = gr_port_w(CFG);
  localparam int unsigned MAX_LAT = 4;
  localparam int unsigned RD_LAT = 8;
  localparam int unsigned INIT_LIMIT = 1024;
  localparam int unsigned BUSY_LIMIT = 1100;
  localparam int unsigned LAST_PHASE =
      (CFG.vcs_per_class - 1 < GR_MAX_HOP_PHASE) ? CFG.vcs_per_class - 1 : GR_MAX_HOP_PHASE;

  `GR_TYPEDEF_ALL(CFG)

  // DUT
  logic                                    clk;
  logic                                    rst_n;
  csr_cfg_t                                cfg;
  csr_shadow_t [      1:0]                 shadow;
  rt_wr_t                                  rt_wr;
  logic                                    swap;
  logic                                    swap_busy;
  rt_rd_t                                  rt_rd;
  rt_rd_rsp_t                              rt_rd_rsp;
  logic        [PORTS-1:0][GR_DEPTH_W-1:0] depth;
  rt_req_t                                 req;
  rt_rsp_t                                 rsp;
  logic                                    init_done;

  gr_route #(
      .CFG         (CFG),
      .rt_req_t    (rt_req_t),
      .rt_rsp_t    (rt_rsp_t),
      .rt_wr_t     (rt_wr_t),
      .rt_rd_t     (rt_rd_t),
      .rt_rd_rsp_t (rt_rd_rsp_t),
      .csr_cfg_t   (csr_cfg_t),
      .csr_shadow_t(csr_shadow_t)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .port_index(PORT_W'(1)),
      .cfg       (cfg),
      .shadow    (shadow),
      .rt_wr     (rt_wr),
      .swap      (swap),
      .swap_busy (swap_busy),
      .rt_rd     (rt_rd),
      .rt_rd_rsp (rt_rd_rsp),
      .depth     (depth),
      .req       (req),
      .rsp       (rsp),
      .init_done (init_done)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // SCORE
  int unsigned passed;
  int unsigned failed;
  longint unsigned cycle;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void check(logic ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL at cycle %0d: %s", cycle, what);
    end
  endfunction

  // MODEL STATE
  localparam int TABLES = 4;  // group, switch, endpoint, intermediate-group list
  localparam int LIST = 3;

  gr_route_entry_t   model_table  [2] [TABLES] [256];
  logic              model_written[2] [TABLES] [256];
  gr_class_profile_t model_profile[2] [     4];
  int                model_bias   [2] [     4];
  int                model_count  [2];
  logic              model_active;

  function automatic int unsigned entries_of(int table_number);
    case (table_number)
      0: return CFG.group_entries;
      1: return CFG.switch_entries;
      2: return CFG.endpoint_entries;
      default: return GR_UGAL_LIST;
    endcase
  endfunction

  // Expected response, from the routing rules alone. A UGAL packet may take the minimal
  // route when some listed group routes it minimally (allow_min), or the non-minimal route
  // through any listed group g with allow_nonmin[g], whose outcome is given per group.
  typedef struct {
    logic     drop;
    gr_drop_e cause;
    int       port;
    int       vc;
    logic     nonmin;
    int       inter_group;
    logic     ugal;
    logic     allow_min;
    bit       allow_nonmin[256];
    int       nonmin_port[256];
    logic     nonmin_drop[256];
    gr_drop_e nonmin_cause[256];
  } expect_t;

  // The port whose type decides whether a packet enters from an endpoint.
  localparam int IN_PORT = 1;

  function automatic expect_t model_route(gr_hdr_t hdr, logic bank,
                                          logic [PORTS-1:0][GR_DEPTH_W-1:0] depth_now);
    expect_t           result;
    int                target;
    logic              nonmin;
    gr_route_entry_t   entry;
    int                port;
    int                alt;
    gr_class_profile_t profile;
    logic              adaptive;

    nonmin = hdr.nonmin;
    target = nonmin ? hdr.inter_group : hdr.dst_group;
    if (nonmin && target == cfg.own_group) begin
      nonmin = 1'b0;
      target = hdr.dst_group;
    end
    result.nonmin      = nonmin;
    result.inter_group = hdr.inter_group;
    result.vc          = hdr.cls * CFG.vcs_per_class + hdr.hop_phase;
    result.drop        = 1'b0;
    result.cause       = GR_DROP_ERR;
    result.port        = 0;

    if (hdr.cls < CFG.classes) begin
      profile = model_profile[bank][hdr.cls];
    end else begin
      profile = '{ordered: 1'b1, mode: GR_ROUTE_DET};
    end

    adaptive = 1'b0;
    if (target != cfg.own_group) begin
      entry = model_table[bank][0][target];
      adaptive = !profile.ordered &&
          (profile.mode == GR_ROUTE_ADAPTIVE || profile.mode == GR_ROUTE_UGAL);
    end else if (hdr.dst_switch != cfg.own_switch) begin
      entry = model_table[bank][1][hdr.dst_switch];
    end else begin
      entry = model_table[bank][2][hdr.dst_endpoint];
    end

    result.ugal = !hdr.nonmin && hdr.dst_group != cfg.own_group && hdr.cls < CFG.classes &&
        !profile.ordered && profile.mode == GR_ROUTE_UGAL &&
        cfg.port_type[IN_PORT] == GR_PORT_ENDPOINT;
    result.allow_min = 1'b1;
    foreach (result.allow_nonmin[g]) result.allow_nonmin[g] = 1'b0;

    port = entry.primary;
    alt  = entry.alternate;
    if (!entry.valid || port >= PORTS) begin
      result.drop  = 1'b1;
      result.cause = GR_DROP_MISS;
      return result;
    end
    // An enabled candidate is taken over a disabled one, whatever the depths.
    if (adaptive && alt != port && alt < PORTS) begin
      if (cfg.port_en[alt] && !cfg.port_en[port]) begin
        port = alt;
      end else if (cfg.port_en[alt] == cfg.port_en[port] && depth_now[alt] < depth_now[port]) begin
        port = alt;
      end
    end
    result.port = port;
    result.drop = port_drop(hdr, port, result.cause);

    // UGAL: every listed group either routes the packet minimally or offers its own route.
    if (result.ugal) begin
      int count;
      count = (model_count[bank] == 0) ? 1 : (model_count[bank] > 256) ? 256 : model_count[bank];
      result.allow_min = 1'b0;
      for (int i = 0; i < count; i++) begin
        int              group;
        gr_route_entry_t via;
        logic            usable;
        logic            deeper;
        logic            via_wins;
        group = model_table[bank][LIST][i].primary;
        via = model_table[bank][0][group];
        usable = group != cfg.own_group && group != hdr.dst_group && via.valid && via.primary < PORTS;
        if (usable) begin
          deeper = depth_now[port] > 2 * depth_now[via.primary] + model_bias[bank][hdr.cls];
          via_wins = (cfg.port_en[port] == cfg.port_en[via.primary]) ? deeper :
              cfg.port_en[via.primary];
        end else begin
          via_wins = 1'b0;
        end
        if (via_wins) begin
          result.allow_nonmin[group] = 1'b1;
          result.nonmin_port[group]  = via.primary;
          result.nonmin_drop[group]  = port_drop(hdr, via.primary, result.nonmin_cause[group]);
        end else begin
          result.allow_min = 1'b1;
        end
      end
    end
    return result;
  endfunction

  function automatic logic port_drop(gr_hdr_t hdr, int port, output gr_drop_e cause);
    cause = GR_DROP_ERR;
    if (hdr.cls >= CFG.classes || hdr.hop_phase > LAST_PHASE ||
        (cfg.port_type[port] == GR_PORT_GLOBAL && hdr.hop_phase == LAST_PHASE)) begin
      cause = GR_DROP_PHASE;
      return 1'b1;
    end else if (!cfg.port_en[port]) begin
      cause = GR_DROP_DISABLED;
      return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic logic any_nonmin(expect_t want);
    foreach (want.allow_nonmin[g]) if (want.allow_nonmin[g]) return 1'b1;
    return 1'b0;
  endfunction

  // RESPONSE SCOREBOARD
  expect_t pending_expect[$];
  longint unsigned pending_cycle[$];
  int observed_latency;
  int drawn[256];  // non-minimal decisions per intermediate group
  int ugal_minimal;  // UGAL packets routed minimally
  int ugal_nonmin;

  always @(posedge clk) begin
    if (rst_n && rsp.valid) begin
      if (pending_expect.size() == 0) begin
        check(1'b0, "response without a request");
      end else begin
        expect_t         want;
        longint unsigned issued;
        int              latency;
        want    = pending_expect.pop_front();
        issued  = pending_cycle.pop_front();
        latency = int'(cycle - issued);
        check(latency <= MAX_LAT, $sformatf("latency %0d above %0d", latency, MAX_LAT));
        if (observed_latency < 0) begin
          observed_latency = latency;
        end
        check(latency == observed_latency, $sformatf("latency %0d changed", latency));
        if (want.ugal && rsp.nonmin) begin
          int group;
          group = int'(rsp.inter_group);
          ugal_nonmin++;
          drawn[group]++;
          check(want.allow_nonmin[group], $sformatf(
                "non-minimal through group %0d, which may not be taken", group));
          want.drop = want.nonmin_drop[group];
          want.cause = want.nonmin_cause[group];
          want.port = want.nonmin_port[group];
          want.nonmin = 1'b1;
          want.inter_group = group;
        end else if (want.ugal) begin
          ugal_minimal++;
          check(want.allow_min, "minimal route although every listed group takes the packet");
        end
        check(rsp.drop == want.drop, $sformatf("drop %0b want %0b", rsp.drop, want.drop));
        if (want.drop) begin
          check(rsp.cause == want.cause, $sformatf(
                "cause %s want %s", rsp.cause.name(), want.cause.name()));
        end else begin
          check(int'(rsp.port) == want.port, $sformatf("port %0d want %0d", rsp.port, want.port));
          check(int'(rsp.vc) == want.vc, $sformatf("vc %0d want %0d", rsp.vc, want.vc));
          check(rsp.nonmin == want.nonmin, "nonmin flag");
          check(int'(rsp.inter_group) == want.inter_group, "intermediate group");
        end
      end
    end
  end

  // DRIVERS
  task automatic idle_cycle();
    @(negedge clk);
    req   = '0;
    rt_wr = '0;
    rt_rd = '0;
    swap  = 1'b0;
  endtask

  task automatic drain();
    int waited;
    waited = 0;
    while (pending_expect.size() != 0 && waited < 4 * MAX_LAT) begin
      idle_cycle();
      waited++;
    end
    check(pending_expect.size() == 0, "requests left without a response");
    pending_expect.delete();
    pending_cycle.delete();
    idle_cycle();
  endtask

  // Issue one request in the current negedge slot and record the expected answer.
  task automatic send(gr_hdr_t hdr, logic with_swap = 1'b0);
    logic bank;
    @(negedge clk);
    rt_wr = '0;
    rt_rd = '0;
    swap  = with_swap;
    if (with_swap) begin
      model_swap();
    end
    bank      = model_active;
    req.valid = 1'b1;
    req.hdr   = hdr;
    pending_expect.push_back(model_route(hdr, bank, depth));
    pending_cycle.push_back(cycle);
    @(negedge clk);
    req  = '0;
    swap = 1'b0;
  endtask

  // Flip the banks; the new shadow starts as a copy of the new active bank.
  function automatic void model_swap();
    model_active = !model_active;
    for (int t = 0; t < TABLES; t++) begin
      for (int i = 0; i < 256; i++) begin
        model_table[!model_active][t][i]   = model_table[model_active][t][i];
        model_written[!model_active][t][i] = model_written[model_active][t][i];
      end
    end
    for (int c = 0; c < 4; c++) begin
      model_profile[!model_active][c] = model_profile[model_active][c];
      model_bias[!model_active][c]    = model_bias[model_active][c];
    end
    model_count[!model_active] = model_count[model_active];
  endfunction

  task automatic drive_profiles();
    for (int b = 0; b < 2; b++) begin
      for (int c = 0; c < CFG.classes; c++) begin
        shadow[b].class_profile[c] = model_profile[b][c];
        shadow[b].ugal_bias[c]     = GR_BIAS_W'(model_bias[b][c]);
      end
      shadow[b].ugal_count = GR_UGAL_COUNT_W'(model_count[b]);
    end
  endtask

  task automatic wait_not_busy();
    int waited;
    waited = 0;
    while (swap_busy && waited < BUSY_LIMIT) begin
      idle_cycle();
      waited++;
    end
    check(!swap_busy, "swap_busy did not fall");
  endtask

  task automatic table_write(int table_number, int index, gr_route_entry_t entry);
    wait_not_busy();
    @(negedge clk);
    req                                               = '0;
    rt_wr.valid                                       = 1'b1;
    rt_wr.table_sel                                   = gr_table_e'(table_number);
    rt_wr.index                                       = 8'(index);
    rt_wr.entry                                       = entry;
    model_table[!model_active][table_number][index]   = entry;
    model_written[!model_active][table_number][index] = 1'b1;
    @(negedge clk);
    rt_wr = '0;
  endtask

  task automatic table_read_check(int table_number, int index);
    gr_route_entry_t want;
    int              waited;
    @(negedge clk);
    req             = '0;
    rt_rd.valid     = 1'b1;
    rt_rd.table_sel = gr_table_e'(table_number);
    rt_rd.index     = 8'(index);
    want            = model_table[!model_active][table_number][index];
    @(negedge clk);
    rt_rd  = '0;
    waited = 1;
    while (!rt_rd_rsp.valid && waited < RD_LAT) begin
      @(negedge clk);
      waited++;
    end
    check(rt_rd_rsp.valid, "table read not answered within 8 cycles");
    check(rt_rd_rsp.entry.valid == want.valid, $sformatf(
          "read table %0d index %0d valid %0b want %0b",
          table_number,
          index,
          rt_rd_rsp.entry.valid,
          want.valid
          ));
    if (model_written[!model_active][table_number][index]) begin
      check(rt_rd_rsp.entry == want, $sformatf(
            "read table %0d index %0d entry %h want %h", table_number, index, rt_rd_rsp.entry, want
            ));
    end
  endtask

  // A table write in the cycle after a read of the same entry. The read is served after the
  // write and returns the written entry.
  task automatic table_read_then_write(int table_number, int index, gr_route_entry_t entry);
    gr_route_entry_t want;
    int              waited;
    wait_not_busy();
    @(negedge clk);
    req             = '0;
    rt_rd.valid     = 1'b1;
    rt_rd.table_sel = gr_table_e'(table_number);
    rt_rd.index     = 8'(index);
    @(negedge clk);
    rt_rd                                             = '0;
    rt_wr.valid                                       = 1'b1;
    rt_wr.table_sel                                   = gr_table_e'(table_number);
    rt_wr.index                                       = 8'(index);
    rt_wr.entry                                       = entry;
    model_table[!model_active][table_number][index]   = entry;
    model_written[!model_active][table_number][index] = 1'b1;
    want                                              = entry;
    @(negedge clk);
    rt_wr  = '0;
    waited = 2;
    while (!rt_rd_rsp.valid && waited < RD_LAT) begin
      @(negedge clk);
      waited++;
    end
    check(rt_rd_rsp.valid, "table read beside a write not answered within 8 cycles");
    check(rt_rd_rsp.entry == want, $sformatf(
          "read beside a write, table %0d index %0d entry %h want %h",
          table_number,
          index,
          rt_rd_rsp.entry,
          want
          ));
  endtask

  task automatic do_swap();
    wait_not_busy();
    // Swaps land on the first cycle of a slot.
    while (cycle % 2 != 0) idle_cycle();
    @(negedge clk);
    swap = 1'b1;
    model_swap();
    @(negedge clk);
    swap = 1'b0;
    check(swap_busy, "swap_busy not raised after a swap");
    drive_profiles();
  endtask

  // RANDOM STIMULUS
  function automatic gr_route_entry_t random_entry(int table_number);
    gr_route_entry_t entry;
    if (table_number == LIST) begin
      entry = '0;
      entry.primary = 8'($urandom_range(0, 15));
      return entry;
    end
    entry.valid = ($urandom_range(0, 9) != 0);
    entry.primary = ($urandom_range(0, 19) == 0) ? 8'($urandom_range(PORTS, 255)) :
        8'($urandom_range(0, PORTS - 1));
    entry.alternate = (table_number != 0) ?
        8'd0 : ($urandom_range(0, 9) == 0) ? entry.primary : ($urandom_range(0, 19) == 0) ?
        8'($urandom_range(PORTS, 255)) : 8'($urandom_range(0, PORTS - 1));
    return entry;
  endfunction

  function automatic gr_hdr_t random_hdr();
    gr_hdr_t hdr;
    hdr = gr_hdr_t'({$urandom, $urandom, $urandom});
    case ($urandom_range(
        0, 3
    ))
      0: hdr.dst_group = cfg.own_group;
      1: hdr.dst_group = 8'($urandom_range(0, 7));
      2: hdr.dst_switch = 6'($urandom_range(0, 3));
      default: ;
    endcase
    if ($urandom_range(0, 1) == 0) hdr.dst_switch = cfg.own_switch;
    if ($urandom_range(0, 2) == 0) hdr.inter_group = cfg.own_group;
    hdr.cls       = 2'($urandom_range(0, CFG.classes - 1));
    hdr.hop_phase = ($urandom_range(0, 19) == 0) ? 2'd3 : 2'($urandom_range(0, LAST_PHASE));
    return hdr;
  endfunction

  task automatic randomize_depth();
    for (int p = 0; p < PORTS; p++) depth[p] = GR_DEPTH_W'($urandom);
  endtask

  task automatic randomize_cfg();
    cfg.own_group  = 8'($urandom_range(0, 7));
    cfg.own_switch = 6'($urandom_range(0, 3));
    for (int p = 0; p < PORTS; p++) begin
      cfg.port_en[p]   = ($urandom_range(0, 7) != 0);
      cfg.port_type[p] = 2'($urandom_range(0, 2));
    end
  endtask

  task automatic randomize_shadow_profiles();
    for (int c = 0; c < CFG.classes; c++) begin
      model_profile[!model_active][c].ordered = ($urandom_range(0, 3) == 0);
      model_profile[!model_active][c].mode    = gr_route_mode_e'($urandom_range(0, 2));
      model_bias[!model_active][c]            = $urandom_range(0, 15);
    end
    model_count[!model_active] = ($urandom_range(0, 3) == 0) ? $urandom_range(0, 300) :
        $urandom_range(0, 4);
    drive_profiles();
  endtask

  // DIRECTED CASES
  gr_hdr_t base_hdr;

  task automatic expect_case(gr_hdr_t hdr, logic want_drop, gr_drop_e want_cause, int want_port,
                             string name);
    expect_t predicted;
    predicted = model_route(hdr, model_active, depth);
    // The case must exercise what its name says before the DUT is compared with the model.
    check(
        predicted.drop == want_drop && (want_drop ? predicted.cause == want_cause :
                                          predicted.port == want_port),
        $sformatf("directed case setup: %s", name));
    send(hdr);
    drain();
  endtask

  task automatic directed_cases();
    gr_hdr_t         hdr;
    gr_route_entry_t entry;

    cfg.own_group  = 8'd5;
    cfg.own_switch = 6'd3;
    for (int p = 0; p < PORTS; p++) begin
      cfg.port_en[p]   = 1'b1;
      cfg.port_type[p] = GR_PORT_LOCAL;
    end
    cfg.port_type[2] = GR_PORT_GLOBAL;
    cfg.port_en[3]   = 1'b0;
    for (int c = 0; c < 4; c++) begin
      model_profile[!model_active][c] = '{ordered: 1'b0, mode: GR_ROUTE_DET};
    end
    model_profile[!model_active][1] = '{ordered: 1'b0, mode: GR_ROUTE_ADAPTIVE};
    if (CFG.classes > 2) begin
      model_profile[!model_active][2] = '{ordered: 1'b1, mode: GR_ROUTE_ADAPTIVE};
      model_profile[!model_active][3] = '{ordered: 1'b0, mode: GR_ROUTE_UGAL};
    end
    drive_profiles();

    // Group 9 to ports 1 and 4, group 10 to the global port 2, group 11 to disabled port 3,
    // group 12 has alternate equal to primary, group 13 is left invalid.
    table_write(0, 9, '{valid: 1'b1, alternate: 8'd4, primary: 8'd1});
    table_write(0, 10, '{valid: 1'b1, alternate: 8'd2, primary: 8'd2});
    table_write(0, 11, '{valid: 1'b1, alternate: 8'd3, primary: 8'd3});
    table_write(0, 12, '{valid: 1'b1, alternate: 8'd1, primary: 8'd1});
    table_write(0, 14, '{valid: 1'b1, alternate: 8'd1, primary: 8'(PORTS)});
    table_write(1, 7, '{valid: 1'b1, alternate: 8'd0, primary: 8'd5});
    table_write(2, 6, '{valid: 1'b1, alternate: 8'd0, primary: 8'd6});
    do_swap();
    // Reads during the copy already see the new shadow contents.
    for (int i = 9; i <= 14; i++) table_read_check(0, i);
    check(swap_busy, "busy while the copy runs");
    wait_not_busy();

    for (int p = 0; p < PORTS; p++) depth[p] = 4'd8;
    base_hdr           = '0;
    base_hdr.dst_group = 8'd9;
    base_hdr.cls       = 2'd0;

    hdr                = base_hdr;
    expect_case(hdr, 1'b0, GR_DROP_ERR, 1, "group table, deterministic");

    hdr = base_hdr;
    hdr.dst_group = 8'd13;
    expect_case(hdr, 1'b1, GR_DROP_MISS, 0, "group table miss");

    hdr = base_hdr;
    hdr.dst_group = 8'd14;
    expect_case(hdr, 1'b1, GR_DROP_MISS, 0, "primary port out of range");

    hdr = base_hdr;
    hdr.dst_group = 8'd5;
    hdr.dst_switch = 6'd7;
    expect_case(hdr, 1'b0, GR_DROP_ERR, 5, "switch table");

    hdr = base_hdr;
    hdr.dst_group = 8'd5;
    hdr.dst_switch = 6'd8;
    expect_case(hdr, 1'b1, GR_DROP_MISS, 0, "switch table miss");

    hdr = base_hdr;
    hdr.dst_group    = 8'd5;
    hdr.dst_switch   = 6'd3;
    hdr.dst_endpoint = 6'd6;
    expect_case(hdr, 1'b0, GR_DROP_ERR, 6, "endpoint table");

    hdr.dst_endpoint = 6'd9;
    expect_case(hdr, 1'b1, GR_DROP_MISS, 0, "endpoint table miss");

    if (LAST_PHASE > 0) begin
      hdr = base_hdr;
      hdr.dst_group = 8'd10;
      hdr.hop_phase = 2'(LAST_PHASE);
      expect_case(hdr, 1'b1, GR_DROP_PHASE, 0, "global hop at the last phase");

      hdr.hop_phase = 2'(LAST_PHASE - 1);
      expect_case(hdr, 1'b0, GR_DROP_ERR, 2, "global hop before the last phase");

      hdr = base_hdr;
      hdr.hop_phase = 2'(LAST_PHASE);
      expect_case(hdr, 1'b0, GR_DROP_ERR, 1, "local hop at the last phase");
    end

    // Hop phase 3 is dropped in every class, on local and global ports, and a miss still wins.
    for (int c = 0; c < CFG.classes; c++) begin
      hdr = base_hdr;
      hdr.cls = 2'(c);
      hdr.hop_phase = 2'd3;
      expect_case(hdr, 1'b1, GR_DROP_PHASE, 0, $sformatf("hop phase 3, class %0d", c));
      hdr.dst_group = 8'd10;
      expect_case(hdr, 1'b1, GR_DROP_PHASE, 0, $sformatf(
                  "hop phase 3 to a global port, class %0d", c));
      hdr.dst_group = 8'd13;
      expect_case(hdr, 1'b1, GR_DROP_MISS, 0, $sformatf("hop phase 3 with a miss, class %0d", c));
    end

    hdr = base_hdr;
    hdr.dst_group = 8'd11;
    expect_case(hdr, 1'b1, GR_DROP_DISABLED, 0, "disabled output port");

    hdr             = base_hdr;
    hdr.nonmin      = 1'b1;
    hdr.inter_group = 8'd5;
    expect_case(hdr, 1'b0, GR_DROP_ERR, 1, "nonmin cleared at the intermediate group");
    check(!model_route(hdr, model_active, depth).nonmin, "model clears nonmin");

    hdr             = base_hdr;
    hdr.dst_group   = 8'd13;
    hdr.nonmin      = 1'b1;
    hdr.inter_group = 8'd9;
    expect_case(hdr, 1'b0, GR_DROP_ERR, 1, "nonmin routes on the intermediate group");

    hdr              = base_hdr;
    hdr.nonmin       = 1'b1;
    hdr.inter_group  = 8'd5;
    hdr.dst_group    = 8'd5;
    hdr.dst_switch   = 6'd3;
    hdr.dst_endpoint = 6'd6;
    expect_case(hdr, 1'b0, GR_DROP_ERR, 6, "nonmin to own group ends at the endpoint table");

    // Adaptive class 1: alternate port 4 wins only when strictly shallower.
    hdr = base_hdr;
    hdr.cls = 2'd1;
    hdr.vc = 4'(CFG.vcs_per_class);
    depth[4] = 4'd3;
    expect_case(hdr, 1'b0, GR_DROP_ERR, 4, "adaptive takes the shallower alternate");
    depth[4] = 4'd8;
    expect_case(hdr, 1'b0, GR_DROP_ERR, 1, "adaptive tie goes to the primary");
    depth[4] = 4'd12;
    expect_case(hdr, 1'b0, GR_DROP_ERR, 1, "adaptive keeps the shallower primary");
    depth[4] = 4'd3;
    hdr.dst_group = 8'd12;
    expect_case(hdr, 1'b0, GR_DROP_ERR, 1, "alternate equal to primary");

    // A disabled candidate is never chosen over an enabled one. A flushed output buffer
    // reports depth 0, which is what makes the disabled port look best here.
    hdr = base_hdr;
    hdr.cls = 2'd1;
    cfg.port_en[4] = 1'b0;
    depth[4] = 4'd0;
    expect_case(hdr, 1'b0, GR_DROP_ERR, 1, "adaptive skips a disabled alternate");
    cfg.port_en[4] = 1'b1;
    cfg.port_en[1] = 1'b0;
    depth[1] = 4'd0;
    depth[4] = 4'd12;
    expect_case(hdr, 1'b0, GR_DROP_ERR, 4, "adaptive skips a disabled primary");
    cfg.port_en[4] = 1'b0;
    expect_case(hdr, 1'b1, GR_DROP_DISABLED, 0, "adaptive with both candidates disabled");
    cfg.port_en[4] = 1'b1;
    hdr.cls = 2'd0;
    expect_case(hdr, 1'b1, GR_DROP_DISABLED, 0, "deterministic class keeps a disabled primary");
    if (CFG.classes > 2) begin
      hdr.cls = 2'd2;
      expect_case(hdr, 1'b1, GR_DROP_DISABLED, 0, "ordered class keeps a disabled primary");
    end
    cfg.port_en[1] = 1'b1;
    depth[1] = 4'd8;
    depth[4] = 4'd3;

    if (CFG.classes > 2) begin
      hdr = base_hdr;
      hdr.cls = 2'd2;
      expect_case(hdr, 1'b0, GR_DROP_ERR, 1, "ordered class stays deterministic");
      hdr.cls = 2'd3;
      expect_case(hdr, 1'b0, GR_DROP_ERR, 4, "UGAL class routes as adaptive minimal");
    end

    hdr = base_hdr;
    hdr.cls = 2'd0;
    expect_case(hdr, 1'b0, GR_DROP_ERR, 1, "deterministic class ignores depth");
    depth[4] = 4'd8;
  endtask

  // SWAP UNDER TRAFFIC
  // Every group entry differs between the banks, so a lookup that mixed banks or used the
  // wrong one would answer with the other bank's port.
  task automatic swap_under_traffic();
    for (int i = 0; i < CFG.group_entries; i++) begin
      table_write(0, i, '{valid: 1'b1, alternate: 8'(i % PORTS), primary: 8'((i + 1) % PORTS)});
    end
    for (int c = 0; c < 4; c++) begin
      model_profile[!model_active][c] = '{ordered: 1'b1, mode: GR_ROUTE_DET};
    end
    drive_profiles();
    do_swap();
    wait_not_busy();
    for (int i = 0; i < CFG.group_entries; i++) begin
      table_write(0, i, '{valid: 1'b1, alternate: 8'(i % PORTS), primary: 8'((i + 3) % PORTS)});
    end
    for (int p = 0; p < PORTS; p++) begin
      cfg.port_en[p]   = 1'b1;
      cfg.port_type[p] = GR_PORT_LOCAL;
    end
    for (int round = 0; round < 8; round++) begin
      // Even rounds swap in the cycle of a request, odd rounds in the idle cycle between two
      // requests, so older requests of the previous bank are still in the pipeline.
      for (int k = 0; k < 12; k++) begin
        gr_hdr_t hdr;
        hdr           = '0;
        hdr.dst_group = 8'($urandom_range(0, 255));
        if (hdr.dst_group == cfg.own_group) hdr.dst_group = hdr.dst_group + 1'b1;
        send(hdr, (k == 6) && (round % 2 == 0));
        if (k == 6 && round % 2 == 1) begin
          swap = 1'b1;
          model_swap();
          @(negedge clk);
          swap = 1'b0;
        end
      end
      drain();
      check(swap_busy, "busy while the copy runs");
      wait_not_busy();
      // The shadow must now equal the active bank in every group entry.
      for (int i = 0; i < CFG.group_entries; i += 17) table_read_check(0, i);
      for (int i = 0; i < CFG.group_entries; i++) begin
        table_write(
            0, i,
            '{valid: 1'b1, alternate: 8'(i % PORTS), primary: 8'((i + 5 + round) % PORTS)});
      end
    end
  endtask

  // UGAL CASES
  // The input port is an endpoint port, group 20 is the destination with port 5 as its only
  // minimal port, and groups 30 to 32 lead to port 6, which is global.
  localparam int DST = 20;
  localparam int MIN_PORT = 5;
  localparam int VIA_PORT = 6;

  task automatic commit_shadow();
    drive_profiles();
    do_swap();
    wait_not_busy();
  endtask

  task automatic set_list(int groups[$], int count);
    foreach (groups[i]) begin
      table_write(LIST, i, '{valid: 1'b0, alternate: 8'd0, primary: 8'(groups[i])});
    end
    model_count[!model_active] = count;
  endtask

  task automatic clear_draws();
    foreach (drawn[g]) drawn[g] = 0;
    ugal_minimal = 0;
    ugal_nonmin  = 0;
  endtask

  // Outcome 0 must be minimal, 1 must be non-minimal, 2 may be either and both must be seen.
  task automatic ugal_case(gr_hdr_t hdr, int count, int outcome, string name);
    expect_t predicted;
    predicted = model_route(hdr, model_active, depth);
    check(predicted.ugal && (outcome == 0 ? (predicted.allow_min && !any_nonmin(predicted
          )) : outcome == 1 ? (!predicted.allow_min && any_nonmin(predicted
          )) : (predicted.allow_min && any_nonmin(predicted))), $sformatf(
          "UGAL case setup: %s", name));
    clear_draws();
    for (int n = 0; n < count; n++) send(hdr);
    drain();
    check(
        outcome == 1 ? ugal_nonmin == count : outcome == 0 ? ugal_minimal == count :
              ugal_nonmin > 0 && ugal_minimal > 0,
        $sformatf("%s: %0d minimal, %0d non-minimal", name, ugal_minimal, ugal_nonmin));
  endtask

  task automatic ugal_cases();
    gr_hdr_t hdr;
    expect_t phase_case;

    cfg.own_group  = 8'd5;
    cfg.own_switch = 6'd3;
    for (int p = 0; p < PORTS; p++) begin
      cfg.port_en[p]   = 1'b1;
      cfg.port_type[p] = GR_PORT_LOCAL;
    end
    cfg.port_type[IN_PORT]  = GR_PORT_ENDPOINT;
    cfg.port_type[VIA_PORT] = GR_PORT_GLOBAL;
    for (int c = 0; c < 4; c++) begin
      model_profile[!model_active][c] = '{ordered: 1'b0, mode: GR_ROUTE_UGAL};
      model_bias[!model_active][c]    = 0;
    end
    model_profile[!model_active][0] = '{ordered: 1'b0, mode: GR_ROUTE_DET};
    model_profile[!model_active][2] = '{ordered: 1'b1, mode: GR_ROUTE_UGAL};
    table_write(0, DST, '{valid: 1'b1, alternate: 8'(MIN_PORT), primary: 8'(MIN_PORT)});
    for (int g = 30; g <= 32; g++) begin
      table_write(0, g, '{valid: 1'b1, alternate: 8'(VIA_PORT), primary: 8'(VIA_PORT)});
    end
    table_write(0, 33, '{valid: 1'b0, alternate: 8'd7, primary: 8'd7});
    table_write(0, 34, '{valid: 1'b1, alternate: 8'd7, primary: 8'(PORTS)});
    table_write(0, 35, '{valid: 1'b1, alternate: 8'd7, primary: 8'd7});
    set_list('{30, 31, 32}, 3);
    commit_shadow();

    foreach (depth[p]) depth[p] = 4'd0;
    depth[MIN_PORT] = 4'd15;
    depth[VIA_PORT] = 4'd1;
    hdr             = '0;
    hdr.dst_group   = 8'(DST);
    hdr.cls         = 2'd1;

    // Every listed group is drawn, and nothing else.
    ugal_case(hdr, 90, 1, "deep minimal port, three listed groups");
    check(drawn[30] > 0 && drawn[31] > 0 && drawn[32] > 0 && ugal_nonmin == 90, $sformatf(
          "draws %0d %0d %0d of 90", drawn[30], drawn[31], drawn[32]));

    // Threshold q_min > 2 q_nonmin + bias, on both sides of it
    for (int c = 0; c < 4; c++) model_bias[!model_active][c] = 0;
    for (int bias = 0; bias <= 9; bias += 3) begin
      model_bias[!model_active][1] = bias;
      commit_shadow();
      for (int nonmin_depth = 0; nonmin_depth <= 4; nonmin_depth++) begin
        int limit;
        limit = 2 * nonmin_depth + bias;
        if (limit > 15) continue;
        depth[VIA_PORT] = 4'(nonmin_depth);
        depth[MIN_PORT] = 4'(limit);
        ugal_case(hdr, 4, 0, $sformatf("q_min %0d at the limit, bias %0d", limit, bias));
        if (limit < 15) begin
          depth[MIN_PORT] = 4'(limit + 1);
          ugal_case(hdr, 4, 1, $sformatf("q_min %0d above the limit, bias %0d", limit + 1, bias));
        end
      end
    end
    model_bias[!model_active][1] = 0;
    depth[MIN_PORT] = 4'd15;
    depth[VIA_PORT] = 4'd0;

    // Own, destination and unusable groups route minimally.
    set_list('{5}, 1);
    commit_shadow();
    ugal_case(hdr, 8, 0, "drawn group is the own group");
    set_list('{DST}, 1);
    commit_shadow();
    ugal_case(hdr, 8, 0, "drawn group is the destination group");
    set_list('{33}, 1);
    commit_shadow();
    ugal_case(hdr, 8, 0, "drawn group has an invalid entry");
    set_list('{34}, 1);
    commit_shadow();
    ugal_case(hdr, 8, 0, "drawn group names a port outside the build");
    set_list('{30, 33}, 2);
    commit_shadow();
    ugal_case(hdr, 60, 2, "one usable and one invalid group");
    check(drawn[33] == 0, "an invalid group taken");

    // Disabled candidates: a disabled port reports depth 0, so without the enable check the
    // packet would go non-minimal into it, or stay on a disabled minimal port.
    set_list('{30}, 1);
    commit_shadow();
    cfg.port_en[VIA_PORT] = 1'b0;
    depth[VIA_PORT] = 4'd0;
    ugal_case(hdr, 8, 0, "disabled non-minimal port");
    cfg.port_en[VIA_PORT] = 1'b1;
    cfg.port_en[MIN_PORT] = 1'b0;
    depth[MIN_PORT] = 4'd0;
    depth[VIA_PORT] = 4'd6;
    ugal_case(hdr, 8, 1, "disabled minimal port");
    check(drawn[30] == 8, "the enabled non-minimal port is taken");
    cfg.port_en[VIA_PORT] = 1'b0;
    depth[MIN_PORT] = 4'd15;
    depth[VIA_PORT] = 4'd0;
    ugal_case(hdr, 8, 1, "both candidates disabled, minimal deeper");
    phase_case = model_route(hdr, model_active, depth);
    check(phase_case.nonmin_drop[30] && phase_case.nonmin_cause[30] == GR_DROP_DISABLED,
          "model drops when every candidate is disabled");
    cfg.port_en[VIA_PORT] = 1'b1;
    cfg.port_en[MIN_PORT] = 1'b1;
    depth[MIN_PORT] = 4'd15;
    depth[VIA_PORT] = 4'd0;

    // Short lists: only the first entries are drawn, and a length of 0 acts as 1.
    set_list('{30, 31, 32, 35}, 0);
    commit_shadow();
    ugal_case(hdr, 40, 1, "list length 0");
    check(drawn[30] == 40, "a length of 0 draws only the first entry");
    model_count[!model_active] = 2;
    commit_shadow();
    ugal_case(hdr, 60, 1, "list length 2");
    check(drawn[30] > 0 && drawn[31] > 0 && drawn[30] + drawn[31] == 60,
          "a length of 2 draws only the first two entries");
    model_count[!model_active] = 4;
    commit_shadow();
    ugal_case(hdr, 80, 1, "list length 4");
    check(drawn[35] > 0 && drawn[35] < 80, "the fourth entry is drawn");

    // Classes and packets that UGAL leaves alone
    model_count[!model_active] = 1;
    commit_shadow();
    hdr.cls = 2'd2;
    expect_case(hdr, 1'b0, GR_DROP_ERR, MIN_PORT, "ordered UGAL class stays deterministic");
    hdr.cls = 2'd0;
    expect_case(hdr, 1'b0, GR_DROP_ERR, MIN_PORT, "deterministic class ignores UGAL");
    hdr.cls = 2'd1;
    cfg.port_type[IN_PORT] = GR_PORT_LOCAL;
    expect_case(hdr, 1'b0, GR_DROP_ERR, MIN_PORT, "packet from a local port routes minimally");
    cfg.port_type[IN_PORT] = GR_PORT_ENDPOINT;
    hdr.nonmin             = 1'b1;
    hdr.inter_group        = 8'd31;
    expect_case(hdr, 1'b0, GR_DROP_ERR, VIA_PORT, "flagged packet follows its intermediate group");
    hdr.nonmin       = 1'b0;
    hdr.dst_group    = 8'd5;
    hdr.dst_switch   = 6'd3;
    hdr.dst_endpoint = 6'd6;
    expect_case(hdr, 1'b0, GR_DROP_ERR, 6, "packet for the own group is not decided");

    // The global hop of a non-minimal packet at the last hop phase is dropped.
    if (LAST_PHASE > 0) begin
      hdr           = '0;
      hdr.dst_group = 8'(DST);
      hdr.cls       = 2'd1;
      hdr.hop_phase = 2'(LAST_PHASE);
      ugal_case(hdr, 6, 1, "non-minimal global hop at the last phase");
      phase_case = model_route(hdr, model_active, depth);
      check(!phase_case.allow_min && phase_case.nonmin_cause[30] == GR_DROP_PHASE,
            "model drops the global hop at the last phase");
      hdr.hop_phase = 2'(LAST_PHASE - 1);
      ugal_case(hdr, 6, 1, "non-minimal global hop before the last phase");
    end
  endtask

  // UGAL UNDER SWAPS
  // Variant 0 sends the packet through group 30 and port 6 with bias 1; variant 1 has bias 13,
  // list {40} and a minimal port 7, so it routes minimally. Mixing a bias, a list or a table
  // of the other bank changes the port, the flag or the intermediate group.
  task automatic write_variant(int variant);
    table_write(0, DST,
                '{
                    valid: 1'b1,
                    alternate: 8'((variant == 0) ? MIN_PORT : 7),
                    primary: 8'((variant == 0) ? MIN_PORT : 7)
                });
    table_write(0, 30, '{valid: 1'b1, alternate: 8'd0, primary: 8'((variant == 0) ? 6 : 2)});
    table_write(0, 40, '{valid: 1'b1, alternate: 8'd0, primary: 8'((variant == 0) ? 4 : 0)});
    set_list('{(variant == 0) ? 30 : 40}, 1);
    model_bias[!model_active][1] = (variant == 0) ? 1 : 13;
    drive_profiles();
  endtask

  task automatic ugal_swaps();
    int swaps;
    foreach (depth[p]) depth[p] = 4'd0;
    depth[MIN_PORT] = 4'd15;
    depth[7]        = 4'd15;
    depth[6]        = 4'd1;
    depth[0]        = 4'd1;
    depth[2]        = 4'd3;
    depth[4]        = 4'd2;
    for (int p = 0; p < PORTS; p++) cfg.port_type[p] = GR_PORT_LOCAL;
    cfg.port_type[IN_PORT] = GR_PORT_ENDPOINT;
    write_variant(0);
    commit_shadow();
    write_variant(1);
    clear_draws();
    swaps = 0;
    for (int round = 0; round < 12; round++) begin
      for (int k = 0; k < 10; k++) begin
        gr_hdr_t hdr;
        hdr           = '0;
        hdr.dst_group = 8'(DST);
        hdr.cls       = 2'd1;
        send(hdr, (k == 4) && (round % 2 == 0));
        if (k == 4 && round % 2 == 1) begin
          swap = 1'b1;
          model_swap();
          @(negedge clk);
          swap = 1'b0;
        end
      end
      swaps++;
      drive_profiles();
      drain();
      // As soon as the copy ends the shadow gets the other variant and the next swap follows.
      wait_not_busy();
      write_variant(round % 2);
    end
    check(ugal_nonmin > 20 && ugal_minimal > 20, $sformatf(
          "%0d swaps: %0d non-minimal and %0d minimal packets", swaps, ugal_nonmin, ugal_minimal));
  endtask

  // MAIN
  int unsigned init_cycles;

  initial begin
    passed           = 0;
    failed           = 0;
    cycle            = 0;
    observed_latency = -1;
    model_active     = 1'b0;
    for (int b = 0; b < 2; b++) begin
      for (int t = 0; t < TABLES; t++) begin
        for (int i = 0; i < 256; i++) begin
          model_table[b][t][i]   = '0;
          model_written[b][t][i] = 1'b0;
        end
      end
      for (int c = 0; c < 4; c++) begin
        model_profile[b][c] = '{ordered: 1'b0, mode: GR_ROUTE_DET};
        model_bias[b][c]    = 0;
      end
      model_count[b] = 0;
    end
    rst_n  = 1'b1;
    req    = '0;
    rt_wr  = '0;
    rt_rd  = '0;
    swap   = 1'b0;
    cfg    = '0;
    shadow = '0;
    depth  = '0;
    // Reset is asserted with an edge, so a random start state is cleared at once.
    #1 rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    // Initialization walk
    init_cycles = 0;
    while (!init_done && init_cycles < 2 * INIT_LIMIT) begin
      @(negedge clk);
      init_cycles++;
    end
    check(init_done && init_cycles <= INIT_LIMIT, $sformatf(
          "init_done after %0d cycles", init_cycles));
    check(!swap_busy, "not busy after initialization");

    // Every entry reads invalid after the walk.
    for (int t = 0; t < TABLES; t++) begin
      for (int i = 0; i < entries_of(t); i += 7) table_read_check(t, i);
    end

    if (PORTS >= 8) directed_cases();

    // Copy after a swap: the shadow holds every written entry of the new active bank.
    for (int t = 0; t < TABLES; t++) begin
      for (int i = 0; i < entries_of(t); i++) table_read_check(t, i);
    end

    // Shadow writes leave the active bank alone until the next swap.
    base_hdr           = '0;
    base_hdr.dst_group = 8'd9;
    table_write(0, 9, '{valid: 1'b1, alternate: 8'd0, primary: 8'd0});
    send(base_hdr);
    drain();
    table_read_check(0, 9);

    // A read and a write of the same entry one cycle apart, in every table.
    for (int t = 0; t < TABLES; t++) begin
      table_read_then_write(t, entries_of(t) - 1, random_entry(t));
      table_read_check(t, entries_of(t) - 1);
    end

    swap_under_traffic();

    if (PORTS >= 8 && CFG.classes > 2) begin
      ugal_cases();
      ugal_swaps();
    end

    // Random mix
    for (int n = 0; n < 3000; n++) begin
      int action;
      action = $urandom_range(0, 99);
      if (action < 60) begin
        gr_hdr_t hdr;
        if (pending_expect.size() == 0 && $urandom_range(0, 3) == 0) randomize_depth();
        hdr = random_hdr();
        send(hdr, (!swap_busy) && ($urandom_range(0, 40) == 0) && (cycle % 2 == 1));
        if ($urandom_range(0, 2) == 0) idle_cycle();
      end else if (action < 80) begin
        int t;
        t = $urandom_range(0, TABLES - 1);
        table_write(t, $urandom_range(0, entries_of(t) - 1), random_entry(t));
      end else if (action < 88) begin
        int t;
        drain();
        t = $urandom_range(0, TABLES - 1);
        table_read_check(t, $urandom_range(0, entries_of(t) - 1));
      end else if (action < 92) begin
        drain();
        wait_not_busy();
        randomize_shadow_profiles();
      end else if (action < 95) begin
        drain();
        randomize_cfg();
      end else begin
        drain();
        do_swap();
      end
      drive_profiles();
    end
    drain();
    wait_not_busy();

    // Reset with requests in flight, and a table read in the first cycle after it
    base_hdr.dst_group = 8'd9;
    table_write(0, 9, '{valid: 1'b1, alternate: 8'd1, primary: 8'd1});
    do_swap();
    wait_not_busy();
    send(base_hdr);
    send(base_hdr);
    rst_n = 1'b0;
    pending_expect.delete();
    pending_cycle.delete();
    repeat (3) @(negedge clk);
    for (int b = 0; b < 2; b++) begin
      for (int t = 0; t < TABLES; t++) begin
        for (int i = 0; i < 256; i++) begin
          model_table[b][t][i]   = '0;
          model_written[b][t][i] = 1'b0;
        end
      end
    end
    model_active = 1'b0;
    @(negedge clk);
    rst_n           = 1'b1;
    rt_rd.valid     = 1'b1;
    rt_rd.table_sel = GR_TABLE_GROUP;
    rt_rd.index     = 8'd9;
    @(negedge clk);
    rt_rd = '0;
    begin
      int waited;
      waited = 1;
      while (!rt_rd_rsp.valid && waited < RD_LAT) begin
        @(negedge clk);
        waited++;
      end
      check(rt_rd_rsp.valid && !rt_rd_rsp.entry.valid,
            "read in the first cycle after reset answers an invalid entry");
    end
    init_cycles = 0;
    while (!init_done && init_cycles < 2 * INIT_LIMIT) begin
      @(negedge clk);
      init_cycles++;
    end
    check(init_done && init_cycles <= INIT_LIMIT, "init_done after a reset in mid-traffic");
    for (int i = 0; i < CFG.group_entries; i += 5) table_read_check(0, i);
    send(base_hdr);
    drain();

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "route unit test failed");
    $finish;
  end

endmodule
