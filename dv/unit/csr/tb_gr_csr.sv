// Unit testbench for gr_csr with an AXI4-Lite host, a model route unit and drop sources.
`include "gr_typedef.svh"

`ifndef TB_CFG
`define TB_CFG gr_pkg::GR_CFG_R8
`endif

module tb_gr_csr;

  import gr_pkg::*;

  localparam gr_cfg_t CFG = `TB_CFG;

  `GR_TYPEDEF_ALL(CFG)

  localparam int P = CFG.ports;
  localparam int CLASSES = CFG.classes;
  localparam int CAUSES = 14;
  localparam int VCS = CFG.classes * CFG.vcs_per_class;
  localparam int SOURCES = 4;  // drop records per port: ingress, ibuf, obuf, egress
  localparam logic [31:0] IRQ_MASK = 32'h000F_3FFF;
  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;

  // Register map, typed in from the register table
  localparam logic [15:0] A_ID = 16'h0000;
  localparam logic [15:0] A_BUILD = 16'h0004;
  localparam logic [15:0] A_STATUS = 16'h0008;
  localparam logic [15:0] A_CTRL = 16'h000C;
  localparam logic [15:0] A_IDENTITY = 16'h0010;
  localparam logic [15:0] A_SWAP = 16'h0014;
  localparam logic [15:0] A_CLASS_STRICT = 16'h0018;
  localparam logic [15:0] A_RELEASE = 16'h001C;
  localparam logic [15:0] A_IRQ_STATUS = 16'h0020;
  localparam logic [15:0] A_IRQ_ENABLE = 16'h0024;
  localparam logic [15:0] A_ECC_CTRL = 16'h0028;
  localparam logic [15:0] A_DROP_COUNT = 16'h0040;
  localparam logic [15:0] A_CLASS_PROFILE = 16'h0080;
  localparam logic [15:0] A_CLASS_QUANTUM = 16'h0090;
  localparam logic [15:0] A_THRESHOLD = 16'h00A0;
  localparam logic [15:0] A_ECN_THRESHOLD = 16'h00B0;
  localparam logic [15:0] A_UGAL_COUNT = 16'h00C0;
  localparam logic [15:0] A_PORT_CTRL = 16'h0100;
  localparam logic [15:0] A_PORT_STATUS = 16'h0200;
  localparam logic [15:0] A_GROUP = 16'h1000;
  localparam logic [15:0] A_SWITCH = 16'h1400;
  localparam logic [15:0] A_ENDPOINT = 16'h1500;
  localparam logic [15:0] A_UGAL_LIST = 16'h1600;
  localparam logic [15:0] A_ECC_COUNT = 16'h2000;
  localparam logic [15:0] A_STATS = 16'h8000;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // DUT
  axil_req_t                    axil_req;
  axil_rsp_t                    axil_rsp;
  csr_cfg_t                     cfg;
  csr_shadow_t [  1:0]          shadow;
  rt_wr_t                       rt_wr;
  logic                         rt_swap;
  logic                         rt_swap_busy;
  rt_rd_t                       rt_rd;
  rt_rd_rsp_t                   rt_rd_rsp;
  drop_t       [P-1:0]          drop;
  drop_t       [P-1:0]          ib_drop;
  drop_t       [P-1:0]          ob_drop;
  drop_t       [P-1:0]          eg_drop;
  logic                         init_done;
  logic                         irq;
  csr_shadow_t                  profile;
  logic        [P-1:0]          ib_fenced;
  logic        [P-1:0]          ib_fence_raised;
  logic        [P-1:0][VCS-1:0] ob_fence;
  logic        [P-1:0]          port_ready;
  logic        [P-1:0]          disable_busy;
  logic        [P-1:0]          disable_flushed;
  logic                         disable_done;
  logic                         ecc_corr;
  logic                         ecc_uncorr;
  reg_req_t                     stats_req;
  reg_req_t                     ecc_req;
  reg_rsp_t                     stats_rsp;
  reg_rsp_t                     ecc_rsp;

  gr_csr #(
      .CFG         (CFG),
      .axil_req_t  (axil_req_t),
      .axil_rsp_t  (axil_rsp_t),
      .csr_cfg_t   (csr_cfg_t),
      .csr_shadow_t(csr_shadow_t),
      .rt_wr_t     (rt_wr_t),
      .rt_rd_t     (rt_rd_t),
      .rt_rd_rsp_t (rt_rd_rsp_t),
      .drop_t      (drop_t),
      .reg_req_t   (reg_req_t),
      .reg_rsp_t   (reg_rsp_t)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .axil_req       (axil_req),
      .axil_rsp       (axil_rsp),
      .cfg            (cfg),
      .shadow         (shadow),
      .rt_wr          (rt_wr),
      .rt_swap        (rt_swap),
      .rt_swap_busy   (rt_swap_busy),
      .rt_rd          (rt_rd),
      .rt_rd_rsp      (rt_rd_rsp),
      .drop           (drop),
      .init_done      (init_done),
      .irq            (irq),
      .profile        (profile),
      .ib_drop        (ib_drop),
      .ob_drop        (ob_drop),
      .eg_drop        (eg_drop),
      .ib_fenced      (ib_fenced),
      .ib_fence_raised(ib_fence_raised),
      .ob_fence       (ob_fence),
      .port_ready     (port_ready),
      .disable_busy   (disable_busy),
      .disable_flushed(disable_flushed),
      .disable_done   (disable_done),
      .ecc_corr       (ecc_corr),
      .ecc_uncorr     (ecc_uncorr),
      .stats_rsp      (stats_rsp),
      .ecc_rsp        (ecc_rsp),
      .stats_req      (stats_req),
      .ecc_req        (ecc_req)
  );

  // CHECKS
  int pass_count = 0;
  int fail_count = 0;

  function automatic void check(bit condition, string what);
    if (condition) begin
      pass_count++;
    end else begin
      fail_count++;
      if (fail_count <= 30) begin
        $display("FAIL %0t: %s", $time, what);
      end
    end
  endfunction

  // REFERENCE MODEL
  logic [31:0] m_ctrl;
  logic [31:0] m_identity;
  logic [31:0] m_strict;
  logic [31:0] m_release;
  logic [31:0] m_irq_status;
  logic [31:0] m_irq_enable;
  logic [31:0] m_ecc_ctrl;
  logic [31:0] m_threshold[CLASSES];
  logic [31:0] m_ecn[CLASSES];
  logic [31:0] m_port_ctrl[P];
  // Shadowed registers as register words, per bank
  logic [31:0] m_profile[2][CLASSES];
  logic [31:0] m_quantum[2][CLASSES];
  logic [31:0] m_count[2];
  bit m_bank;
  logic [31:0] m_drop[CAUSES];
  logic [31:0] m_table[4][256];  // expected shadow bank contents as register words
  logic [31:0] m_active_table[4][256];

  function automatic void model_reset();
    m_ctrl       = 32'd1;
    m_identity   = 32'd0;
    m_strict     = 32'd1;
    m_release    = 32'h0010_1000;
    m_irq_status = 32'd0;
    m_irq_enable = 32'd0;
    m_ecc_ctrl   = 32'h0100_0001;
    for (int cls = 0; cls < CLASSES; cls++) begin
      m_threshold[cls] = 32'h0303;
      m_ecn[cls]       = 32'h03FF;
      for (int bank = 0; bank < 2; bank++) begin
        m_profile[bank][cls] = 32'd0;
        m_quantum[bank][cls] = 32'h0800_0010;
      end
    end
    m_count[0] = 32'd1;
    m_count[1] = 32'd1;
    for (int port = 0; port < P; port++) begin
      m_port_ctrl[port] = 32'd0;
    end
    m_bank = 1'b0;
    for (int cause = 0; cause < CAUSES; cause++) begin
      m_drop[cause] = 32'd0;
    end
    for (int kind = 0; kind < 4; kind++) begin
      for (int index = 0; index < 256; index++) begin
        m_table[kind][index]        = 32'd0;
        m_active_table[kind][index] = 32'd0;
      end
    end
  endfunction

  function automatic logic [31:0] merge(logic [31:0] old_value, logic [31:0] data,
                                        logic [3:0] strobe);
    logic [31:0] result;
    for (int lane = 0; lane < 4; lane++) begin
      result[8*lane+:8] = strobe[lane] ? data[8*lane+:8] : old_value[8*lane+:8];
    end
    return result;
  endfunction

  typedef enum int {
    K_NONE,
    K_ID,
    K_BUILD,
    K_STATUS,
    K_CTRL,
    K_IDENTITY,
    K_SWAP,
    K_STRICT,
    K_RELEASE,
    K_IRQ_STATUS,
    K_IRQ_ENABLE,
    K_ECC_CTRL,
    K_DROP,
    K_PROFILE,
    K_QUANTUM,
    K_THRESHOLD,
    K_ECN,
    K_UGAL_COUNT,
    K_PORT,
    K_PORT_STATUS,
    K_TABLE,
    K_ECC_COUNT,
    K_STATS
  } kind_e;

  function automatic kind_e kind_of(logic [15:0] addr, output int index, output int table_kind);
    logic [15:0] word;
    int          offset;
    word       = {addr[15:2], 2'b00};
    index      = 0;
    table_kind = 0;
    if (word == A_ID) return K_ID;
    if (word == A_BUILD) return K_BUILD;
    if (word == A_STATUS) return K_STATUS;
    if (word == A_CTRL) return K_CTRL;
    if (word == A_IDENTITY) return K_IDENTITY;
    if (word == A_SWAP) return K_SWAP;
    if (word == A_CLASS_STRICT) return K_STRICT;
    if (word == A_RELEASE) return K_RELEASE;
    if (word == A_IRQ_STATUS) return K_IRQ_STATUS;
    if (word == A_IRQ_ENABLE) return K_IRQ_ENABLE;
    if (word == A_ECC_CTRL) return K_ECC_CTRL;
    if (word == A_UGAL_COUNT) return K_UGAL_COUNT;
    index = (word - A_DROP_COUNT) / 4;
    if (word >= A_DROP_COUNT && index < CAUSES) return K_DROP;
    index = (word - A_CLASS_PROFILE) / 4;
    if (word >= A_CLASS_PROFILE && index < CLASSES) return K_PROFILE;
    index = (word - A_CLASS_QUANTUM) / 4;
    if (word >= A_CLASS_QUANTUM && index < CLASSES) return K_QUANTUM;
    index = (word - A_THRESHOLD) / 4;
    if (word >= A_THRESHOLD && index < CLASSES) return K_THRESHOLD;
    index = (word - A_ECN_THRESHOLD) / 4;
    if (word >= A_ECN_THRESHOLD && index < CLASSES) return K_ECN;
    index = (word - A_PORT_CTRL) / 4;
    if (word >= A_PORT_CTRL && index < P) return K_PORT;
    index = (word - A_PORT_STATUS) / 4;
    if (word >= A_PORT_STATUS && index < P) return K_PORT_STATUS;
    index = (word - A_GROUP) / 4;
    if (word >= A_GROUP && index < CFG.group_entries) begin
      table_kind = 0;
      return K_TABLE;
    end
    index = (word - A_SWITCH) / 4;
    if (word >= A_SWITCH && index < CFG.switch_entries) begin
      table_kind = 1;
      return K_TABLE;
    end
    index = (word - A_ENDPOINT) / 4;
    if (word >= A_ENDPOINT && index < CFG.endpoint_entries) begin
      table_kind = 2;
      return K_TABLE;
    end
    index = (word - A_UGAL_LIST) / 4;
    if (word >= A_UGAL_LIST && index < 256) begin
      table_kind = 3;
      return K_TABLE;
    end
    index = 0;
    if (word >= A_ECC_COUNT && (word - A_ECC_COUNT) / 32 < P) return K_ECC_COUNT;
    // STATS[p][c][k] at 8 (16 (4p + c) + k) and 8 (16 (4p + c) + k) + 4, k below 8
    offset = int'(word) - int'(A_STATS);
    if (word >= A_STATS && offset / 512 < P && (offset / 128) % 4 < CLASSES && (offset / 8) % 16 < 8)
      return K_STATS;
    return K_NONE;
  endfunction

  // Expected read result. STATUS bit 2 is timing dependent and is checked separately.
  // PORT_STATUS follows the status inputs, and the unit windows answer from the responder.
  function automatic void model_read(logic [15:0] addr, output logic [31:0] data,
                                     output logic [1:0] resp);
    int    index;
    int    table_kind;
    kind_e kind;
    kind = kind_of(addr, index, table_kind);
    data = '0;
    resp = OKAY;
    case (kind)
      K_ID:          data = 32'h4752_5452;
      K_BUILD:       data = {16'(CFG.beat_bits), 4'(CFG.vcs_per_class), 4'(CFG.classes), 8'(P)};
      K_STATUS:      data = {30'd0, m_bank, init_done};
      K_CTRL:        data = m_ctrl;
      K_IDENTITY:    data = m_identity;
      K_SWAP:        data = '0;
      K_STRICT:      data = m_strict;
      K_RELEASE:     data = m_release;
      K_IRQ_STATUS:  data = m_irq_status;
      K_IRQ_ENABLE:  data = m_irq_enable;
      K_ECC_CTRL:    data = m_ecc_ctrl;
      K_DROP:        data = m_drop[index];
      K_PROFILE:     data = m_profile[!m_bank][index];
      K_QUANTUM:     data = m_quantum[!m_bank][index];
      K_THRESHOLD:   data = m_threshold[index];
      K_ECN:         data = m_ecn[index];
      K_UGAL_COUNT:  data = m_count[!m_bank];
      K_PORT:        data = m_port_ctrl[index];
      K_PORT_STATUS: data = port_status_word(index);
      K_TABLE:       data = m_table[table_kind][index];
      K_ECC_COUNT, K_STATS: begin
        logic err;
        unit_word(addr, data, err);
        resp = err ? SLVERR : OKAY;
      end
      default:       resp = SLVERR;
    endcase
  endfunction

  function automatic logic [1:0] model_write(logic [15:0] addr, logic [31:0] data,
                                             logic [3:0] strobe);
    int    index;
    int    table_kind;
    kind_e kind;
    kind = kind_of(addr, index, table_kind);
    case (kind)
      K_CTRL: m_ctrl = merge(m_ctrl, data, strobe) & 32'h3;
      K_IDENTITY: m_identity = merge(m_identity, data, strobe) & 32'h3FFF;
      K_STRICT: m_strict = merge(m_strict, data, strobe) & ((32'd1 << CLASSES) - 1);
      K_RELEASE: m_release = merge(m_release, data, strobe) & 32'h001F_FFFF;
      K_IRQ_ENABLE: m_irq_enable = merge(m_irq_enable, data, strobe) & IRQ_MASK;
      K_IRQ_STATUS: m_irq_status = m_irq_status & ~merge(32'd0, data, strobe);
      K_ECC_CTRL: m_ecc_ctrl = merge(m_ecc_ctrl, data, strobe) & 32'hFFFF_0001;
      K_THRESHOLD: m_threshold[index] = merge(m_threshold[index], data, strobe) & 32'h0707;
      K_ECN: m_ecn[index] = merge(m_ecn[index], data, strobe) & 32'h03FF;
      K_PORT: m_port_ctrl[index] = merge(m_port_ctrl[index], data, strobe) & 32'h37;
      K_PROFILE:
      m_profile[!m_bank][index] = merge(m_profile[!m_bank][index], data, strobe) & 32'hF7;
      K_QUANTUM:
      m_quantum[!m_bank][index] = merge(m_quantum[!m_bank][index], data, strobe) & 32'hFFFF_00FF;
      K_UGAL_COUNT: m_count[!m_bank] = merge(m_count[!m_bank], data, strobe) & 32'h1FF;
      K_TABLE: begin
        if (strobe != 0) begin
          m_table[table_kind][index] = data & ((table_kind == 0) ? 32'h8000_FFFF :
                                               (table_kind == 3) ? 32'h0000_00FF : 32'h8000_00FF);
        end
      end
      default: ;
    endcase
    case (kind)
      K_ID, K_BUILD, K_STATUS, K_DROP, K_PORT_STATUS, K_STATS, K_NONE: return SLVERR;
      K_ECC_COUNT: begin
        logic [31:0] ignored;
        logic        err;
        unit_word(addr, ignored, err);
        return (err && strobe != 0) ? SLVERR : OKAY;
      end
      default:                                                         return OKAY;
    endcase
  endfunction

  // Expected cfg, shadow banks and active profile from the model registers
  function automatic logic shadow_matches(csr_shadow_t value, bit bank);
    logic ok;
    ok = (value.ugal_count == m_count[bank][8:0]);
    for (int cls = 0; cls < CLASSES; cls++) begin
      ok &= (value.class_profile[cls] === m_profile[bank][cls][2:0]);
      ok &= (value.ugal_bias[cls] === m_profile[bank][cls][7:4]);
      ok &= (value.sched_quantum[cls] === m_quantum[bank][cls][7:0]);
      ok &= (value.egress_quantum[cls] === m_quantum[bank][cls][31:16]);
    end
    return ok;
  endfunction

  task automatic check_cfg(string where);
    bit ok;
    ok = (cfg.own_group == m_identity[7:0]) && (cfg.own_switch == m_identity[13:8]) &&
        (cfg.iterations == ((m_ctrl[1:0] == 0) ? 2'd1 : m_ctrl[1:0])) &&
        (cfg.class_strict == m_strict[CLASSES-1:0]) && (cfg.release_idle == m_release[15:0]) &&
        (cfg.release_keep == m_release[20:16]) && (cfg.scrub_enable == m_ecc_ctrl[0]) &&
        (cfg.scrub_interval == m_ecc_ctrl[31:16]);
    for (int cls = 0; cls < CLASSES; cls++) begin
      ok &= (cfg.ibuf_alpha[cls] == m_threshold[cls][2:0]);
      ok &= (cfg.obuf_alpha[cls] == m_threshold[cls][10:8]);
      ok &= (cfg.ecn_threshold[cls] == m_ecn[cls][9:0]);
    end
    for (int port = 0; port < P; port++) begin
      ok &= (cfg.port_en[port] == m_port_ctrl[port][0]);
      ok &= (cfg.port_type[port] == m_port_ctrl[port][2:1]);
      ok &= (cfg.port_pace[port] == ((m_port_ctrl[port][5:4] == 2'd3) ? 2'd2 :
                                     m_port_ctrl[port][5:4]));
    end
    check(ok, {"cfg output disagrees with the registers: ", where});
    check(shadow_matches(shadow[0], 0) && shadow_matches(shadow[1], 1), {
          "shadow banks disagree: ", where});
    check(shadow_matches(profile, m_bank), {"active profile disagrees: ", where});
  endtask

  // STATUS INPUTS
  // Driven by the test; the registers follow them two cycles later.
  function automatic logic [31:0] port_status_word(int port);
    logic [31:0] word;
    word          = '0;
    word[0]       = port_ready[port];
    word[1]       = disable_busy[port];
    word[2]       = disable_flushed[port];
    word[3]       = ib_fenced[port];
    word[16+:VCS] = ob_fence[port];
    return word;
  endfunction

  // PORT READY
  // Stands in for the core, where the enable passes through a register of the statistics unit
  // and one of the ingress before it shows on port_ready. While ready_random is set the test
  // drives ready_value instead.
  logic [P-1:0] port_active;
  logic [P-1:0] ready_value;
  bit           ready_random;

  always @(posedge clk) begin
    if (!rst_n) begin
      port_active <= '0;
      port_ready  <= '0;
    end else begin
      port_active <= cfg.port_en & ~disable_busy;
      port_ready  <= ready_random ? ready_value : port_active & {P{init_done}};
    end
  end

  // PORT STATUS MONITOR
  // A read samples the status registers in the cycle before rvalid rises, and each of them holds
  // its input of the cycle before, so every PORT_STATUS answer must equal the inputs two cycles
  // ahead of the rise.
  logic [31:0] status_past     [2][P];
  bit          status_read;
  int          status_port;
  bit          r_valid_prev;
  int          status_compared;

  always @(posedge clk) begin
    if (!rst_n) begin
      status_read  = 1'b0;
      r_valid_prev = 1'b0;
      for (int port = 0; port < P; port++) begin
        status_past[0][port] = '0;
        status_past[1][port] = '0;
      end
    end else begin
      if (axil_rsp.r_valid && !r_valid_prev && status_read) begin
        status_compared++;
        check(axil_rsp.r_data === status_past[1][status_port], $sformatf(
              "PORT_STATUS[%0d] answered %h, inputs two cycles earlier %h",
              status_port,
              axil_rsp.r_data,
              status_past[1][status_port]
              ));
      end
      r_valid_prev = axil_rsp.r_valid;
      if (axil_req.ar_valid && axil_rsp.ar_ready) begin
        int table_kind;
        status_read = (kind_of(axil_req.ar_addr, status_port, table_kind) == K_PORT_STATUS);
      end
      status_past[1] = status_past[0];
      for (int port = 0; port < P; port++) status_past[0][port] = port_status_word(port);
    end
  end

  // MODEL ROUTE UNIT
  // Holds both banks of the three tables, answers reads after a random delay and stays
  // busy for a random time after each swap.
  logic   [31:0] route_table  [2] [4][256];
  bit            route_bank;
  int            busy_left;
  bit            busy_hold;
  int            read_delay;
  logic   [31:0] read_word;
  int            read_kind;
  longint        cycle;
  longint        swap_cycles  [$];
  longint        b_rise_cycle;
  bit            b_valid_prev;
  int            rt_wr_count;
  int            rt_rd_count;

  function automatic rt_rd_rsp_t word_to_rsp(logic [31:0] word);
    rt_rd_rsp_t result;
    result                 = '0;
    result.valid           = 1'b1;
    result.entry.valid     = word[31];
    result.entry.alternate = word[15:8];
    result.entry.primary   = word[7:0];
    return result;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      rt_swap_busy <= 1'b0;
      rt_rd_rsp    <= '0;
      busy_left    = 0;
      read_delay   = 0;
      cycle        = 0;
      b_valid_prev = 1'b0;
    end else begin
      if (rt_wr.valid) begin
        logic [31:0] word;
        rt_wr_count++;
        check(!rt_swap_busy && init_done, "rt_wr while busy or before init_done");
        word = {rt_wr.entry.valid, 15'd0, rt_wr.entry.alternate, rt_wr.entry.primary};
        route_table[!route_bank][int'(rt_wr.table_sel)][rt_wr.index] = word;
        if (rt_wr.table_sel == GR_TABLE_UGAL) begin
          check(!rt_wr.entry.valid && rt_wr.entry.alternate == 0,
                "list entry with valid or alternate");
        end
      end
      rt_rd_rsp <= '0;
      if (read_delay > 0) begin
        read_delay--;
        if (read_delay == 0) begin
          rt_rd_rsp <= word_to_rsp(read_word);
        end
      end
      if (rt_rd.valid) begin
        rt_rd_count++;
        check(!rt_swap_busy && init_done && read_delay == 0, "rt_rd while busy or overlapping");
        read_word  = route_table[!route_bank][int'(rt_rd.table_sel)][rt_rd.index];
        read_delay = $urandom_range(7, 1);
      end
      // The active profile switches in the pulse cycle itself.
      check(shadow_matches(profile, rt_swap ? !m_bank : m_bank), $sformatf(
            "active profile at cycle %0d, swap pulse %0b", cycle, rt_swap));
      if (rt_swap) begin
        check(cycle % 2 == 0, "rt_swap outside the first cycle of a slot");
        swap_cycles.push_back(cycle);
        route_bank = !route_bank;
        for (int kind = 0; kind < 4; kind++) begin
          for (int index = 0; index < 256; index++) begin
            route_table[!route_bank][kind][index] = route_table[route_bank][kind][index];
          end
        end
        // Reference profile banks follow the same swap.
        m_bank = !m_bank;
        for (int cls = 0; cls < CLASSES; cls++) begin
          m_profile[!m_bank][cls] = m_profile[m_bank][cls];
          m_quantum[!m_bank][cls] = m_quantum[m_bank][cls];
        end
        m_count[!m_bank] = m_count[m_bank];
        for (int kind = 0; kind < 4; kind++) begin
          for (int index = 0; index < 256; index++) begin
            m_active_table[kind][index] = m_table[kind][index];
          end
        end
        busy_left = $urandom_range(12, 0);
      end
      if (axil_rsp.b_valid && !b_valid_prev) begin
        b_rise_cycle = cycle;
      end
      b_valid_prev = axil_rsp.b_valid;
      rt_swap_busy <= busy_hold || (busy_left > 0);
      if (busy_left > 0) begin
        busy_left--;
      end
      cycle++;
    end
  end

  // DROP SOURCES
  // Every port has four sources, each sending at most one record per slot, so up to four
  // records of one port can meet in a cycle. A record presented in cycle e is counted, and
  // sets its status bit, at the end of cycle e + DROP_LAT.
  localparam int DROP_LAT = 4;

  bit     drops_on;
  int     drop_percent;
  longint drop_cycle;
  longint last_drop_cycle                                               [CAUSES];
  int     same_cycle_max;  // most records of one port seen in one cycle

  function automatic drop_t random_record();
    drop_t record;
    record = '0;
    if (drops_on && (drop_cycle % 2 == 0) && $urandom_range(99) < drop_percent) begin
      record.valid = 1'b1;
      record.cause = gr_drop_e'($urandom_range(CAUSES - 1));
      record.cls   = 2'($urandom_range(CLASSES - 1));
    end
    return record;
  endfunction

  function automatic void count_record(drop_t record);
    if (record.valid) begin
      m_drop[int'(record.cause)]++;
      m_irq_status[int'(record.cause)] = 1'b1;
      last_drop_cycle[int'(record.cause)] = drop_cycle;
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      drop    <= '0;
      ib_drop <= '0;
      ob_drop <= '0;
      eg_drop <= '0;
      drop_cycle = 0;
      for (int cause = 0; cause < CAUSES; cause++) begin
        last_drop_cycle[cause] = -100;
      end
    end else begin
      // Model counts the records the DUT sees this cycle
      for (int port = 0; port < P; port++) begin
        int together;
        count_record(drop[port]);
        count_record(ib_drop[port]);
        count_record(ob_drop[port]);
        count_record(eg_drop[port]);
        together = drop[port].valid + ib_drop[port].valid + ob_drop[port].valid +
            eg_drop[port].valid;
        if (together > same_cycle_max) same_cycle_max = together;
      end
      drop_cycle++;
      for (int port = 0; port < P; port++) begin
        drop[port]    <= random_record();
        ib_drop[port] <= random_record();
        ob_drop[port] <= random_record();
        eg_drop[port] <= random_record();
      end
    end
  end

  // UNIT RESPONDER
  // Stands in for the error and statistics window_words: one word per address, a write clears the
  // word, and some addresses answer with an error. Each request is answered once, after a
  // random delay, and logged for the test to compare with the access that caused it.
  logic     [31:0] unit_mem       [int];
  reg_req_t        unit_log       [$];
  int              unit_wait;
  bit              unit_stats;
  reg_req_t        unit_pending;
  int              unit_delay_max;

  function automatic void unit_word(logic [15:0] addr, output logic [31:0] data, output logic err);
    int key;
    key  = int'({addr[15:2], 2'b00});
    err  = ((key / 4) % 11 == 7);
    data = unit_mem.exists(key) ? unit_mem[key] : (32'(key) * 32'h9E37_79B9) ^ 32'h5A5A_0F0F;
    if (err) data = '0;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      stats_rsp <= '0;
      ecc_rsp   <= '0;
      unit_wait = 0;
    end else begin
      stats_rsp <= '0;
      ecc_rsp   <= '0;
      if (unit_wait > 0) begin
        check(unit_pending.write ? !axil_rsp.b_valid : !axil_rsp.r_valid,
              "AXI response before the unit answered");
        unit_wait--;
        if (unit_wait == 0) begin
          reg_rsp_t answer;
          logic     err;
          int       key;
          answer       = '0;
          answer.valid = 1'b1;
          unit_word(unit_pending.addr, answer.rdata, err);
          answer.err = err;
          key = int'(unit_pending.addr);
          if (unit_pending.write && !err) unit_mem[key] = '0;
          if (unit_pending.write) answer.rdata = '0;
          if (unit_stats) stats_rsp <= answer;
          else ecc_rsp <= answer;
        end
      end
      if (ecc_req.valid || stats_req.valid) begin
        check(unit_wait == 0 && !(ecc_req.valid && stats_req.valid),
              "unit request while another is outstanding");
        unit_stats   = stats_req.valid;
        unit_pending = stats_req.valid ? stats_req : ecc_req;
        unit_log.push_back(unit_pending);
        unit_wait = $urandom_range(unit_delay_max, 1);
      end
    end
  end

  // STATUS SOURCES
  task automatic randomize_status();
    @(negedge clk);
    for (int port = 0; port < P; port++) begin
      disable_busy[port]    = ($urandom_range(3) == 0);
      disable_flushed[port] = ($urandom_range(3) == 0);
      ib_fenced[port]       = ($urandom_range(3) == 0);
      ib_fence_raised[port] = ($urandom_range(3) == 0);
      ob_fence[port]        = VCS'($urandom) & VCS'($urandom);
      ready_value[port]     = ($urandom_range(1) == 0);
    end
    @(negedge clk);
    ib_fence_raised = '0;
    repeat (2) @(negedge clk);
  endtask

  // AXI4-LITE HOST
  int ready_delay_max;
  bit bready_always;

  task automatic idle_bus();
    axil_req = '0;
  endtask

  task automatic write_reg(logic [15:0] addr, logic [31:0] data, logic [3:0] strobe,
                           output logic [1:0] resp, output longint b_cycle);
    fork
      begin
        repeat ($urandom_range(ready_delay_max)) @(posedge clk);
        axil_req.aw_valid <= 1'b1;
        axil_req.aw_addr  <= addr;
        do @(posedge clk); while (!axil_rsp.aw_ready && rst_n);
        axil_req.aw_valid <= 1'b0;
      end
      begin
        repeat ($urandom_range(ready_delay_max)) @(posedge clk);
        axil_req.w_valid <= 1'b1;
        axil_req.w_data  <= data;
        axil_req.w_strb  <= strobe;
        do @(posedge clk); while (!axil_rsp.w_ready && rst_n);
        axil_req.w_valid <= 1'b0;
      end
    join
    b_cycle = -1;
    forever begin
      axil_req.b_ready <= bready_always || ($urandom_range(3) != 0);
      @(posedge clk);
      if (axil_rsp.b_valid && b_cycle < 0) begin
        b_cycle = cycle;
      end
      if ((axil_rsp.b_valid && axil_req.b_ready) || !rst_n) break;
    end
    resp = axil_rsp.b_resp;
    axil_req.b_ready <= 1'b0;
  endtask

  task automatic read_reg(logic [15:0] addr, output logic [31:0] data, output logic [1:0] resp);
    repeat ($urandom_range(ready_delay_max)) @(posedge clk);
    axil_req.ar_valid <= 1'b1;
    axil_req.ar_addr  <= addr;
    do @(posedge clk); while (!axil_rsp.ar_ready);
    axil_req.ar_valid <= 1'b0;
    forever begin
      axil_req.r_ready <= ($urandom_range(3) != 0);
      @(posedge clk);
      if (axil_rsp.r_valid && axil_req.r_ready) break;
    end
    data = axil_rsp.r_data;
    resp = axil_rsp.r_resp;
    axil_req.r_ready <= 1'b0;
  endtask

  // Write through the model and the DUT, and check the response.
  // Forwarded accesses reach the responder exactly once with the access's address and data.
  task automatic check_forward(logic [15:0] addr, bit write, logic [31:0] data, int log_before,
                               bit forwarded);
    int index;
    int table_kind;
    check(unit_log.size() == log_before + (forwarded ? 1 : 0), $sformatf(
          "%s %h: %0d unit requests, expected %0d",
          write ? "write" : "read",
          addr,
          unit_log.size() - log_before,
          forwarded ? 1 : 0
          ));
    if (forwarded && unit_log.size() == log_before + 1) begin
      reg_req_t sent;
      sent = unit_log[$];
      check(
          sent.addr == {addr[15:2], 2'b00} && sent.write == write && (!write || sent.wdata == data),
          $sformatf("unit request for %h carries %p", addr, sent));
      check((kind_of(addr, index, table_kind) == K_STATS) == unit_stats, $sformatf(
            "unit request for %h sent to the wrong unit", addr));
    end
  endtask

  task automatic do_write(logic [15:0] addr, logic [31:0] data, logic [3:0] strobe = 4'hF);
    logic   [1:0] resp;
    logic   [1:0] expected;
    longint       b_cycle;
    int           log_before;
    int           index;
    int           table_kind;
    log_before = unit_log.size();
    write_reg(addr, data, strobe, resp, b_cycle);
    expected = model_write(addr, data, strobe);
    check(resp === expected, $sformatf("write %h: resp %b, expected %b", addr, resp, expected));
    check_forward(addr, 1'b1, data, log_before, kind_of(addr, index, table_kind
                  ) == K_ECC_COUNT && strobe != 0);
  endtask

  task automatic do_read_check(logic [15:0] addr);
    logic  [31:0] data;
    logic  [ 1:0] resp;
    logic  [31:0] expected;
    logic  [ 1:0] expected_resp;
    int           log_before;
    int           index;
    int           table_kind;
    kind_e        kind;
    log_before = unit_log.size();
    kind       = kind_of(addr, index, table_kind);
    read_reg(addr, data, resp);
    check_forward(addr, 1'b0, '0, log_before, kind == K_ECC_COUNT || kind == K_STATS);
    model_read(addr, expected, expected_resp);
    if (addr[15:2] == A_STATUS[15:2]) begin
      data[2] = 1'b0;
    end
    check(resp === expected_resp && data === expected, $sformatf(
          "read %h: %h/%b, expected %h/%b", addr, data, resp, expected, expected_resp));
  endtask

  // Every mapped word and a few unmapped ones
  function automatic void address_list(ref logic [15:0] list[$]);
    list = {
      A_ID,
      A_BUILD,
      A_STATUS,
      A_CTRL,
      A_IDENTITY,
      A_SWAP,
      A_CLASS_STRICT,
      A_RELEASE,
      A_IRQ_STATUS,
      A_IRQ_ENABLE,
      A_ECC_CTRL,
      A_UGAL_COUNT
    };
    for (int cause = 0; cause < CAUSES; cause++) list.push_back(A_DROP_COUNT + 16'(4 * cause));
    for (int cls = 0; cls < CLASSES; cls++) list.push_back(A_CLASS_PROFILE + 16'(4 * cls));
    for (int cls = 0; cls < CLASSES; cls++) list.push_back(A_CLASS_QUANTUM + 16'(4 * cls));
    for (int cls = 0; cls < CLASSES; cls++) list.push_back(A_THRESHOLD + 16'(4 * cls));
    for (int cls = 0; cls < CLASSES; cls++) list.push_back(A_ECN_THRESHOLD + 16'(4 * cls));
    for (int port = 0; port < P; port++) list.push_back(A_PORT_CTRL + 16'(4 * port));
    for (int port = 0; port < P; port++) list.push_back(A_PORT_STATUS + 16'(4 * port));
    // Unmapped words, including the first entry above the last port of each port window
    list.push_back(16'h002C);
    list.push_back(A_DROP_COUNT + 16'(4 * CAUSES));
    list.push_back(A_CLASS_PROFILE + 16'(4 * CLASSES));
    list.push_back(A_CLASS_QUANTUM + 16'(4 * CLASSES));
    list.push_back(A_THRESHOLD + 16'(4 * CLASSES));
    list.push_back(A_ECN_THRESHOLD + 16'(4 * CLASSES));
    list.push_back(A_UGAL_COUNT + 16'd4);
    list.push_back(A_PORT_CTRL + 16'(4 * P));
    list.push_back(A_PORT_STATUS + 16'(4 * P));
    list.push_back(16'h0FFC);
    list.push_back(A_UGAL_LIST + 16'h0400);
    list.push_back(A_ECC_COUNT + 16'(32 * P));
    list.push_back(16'h7FFC);
    list.push_back(A_STATS + 16'h0040);
    list.push_back(A_STATS + 16'h01FC);
    if (P < 64) list.push_back(A_STATS + 16'(512 * P));
  endfunction

  // Words of the unit windows: first, last and some in between
  function automatic void unit_list(ref logic [15:0] list[$]);
    list = {A_ECC_COUNT, A_ECC_COUNT + 16'(32 * P - 4), A_STATS, A_STATS + 16'h0004};
    for (int n = 0; n < 24; n++) begin
      list.push_back(A_ECC_COUNT + 16'(4 * $urandom_range(8 * P - 1)));
      list.push_back(A_STATS + 16'(512 * $urandom_range(P - 1) + 128 * $urandom_range(CLASSES - 1
                     ) + 8 * $urandom_range(7) + 4 * $urandom_range(1)));
    end
    list.push_back(A_STATS + 16'(512 * (P - 1) + 128 * (CLASSES - 1) + 8 * 7 + 4));
  endfunction

  task automatic settle();
    repeat (8) @(posedge clk);
  endtask

  task automatic check_drops(string where);
    logic [31:0] data;
    logic [ 1:0] resp;
    drops_on = 1'b0;
    settle();
    for (int cause = 0; cause < CAUSES; cause++) begin
      do_read_check(A_DROP_COUNT + 16'(4 * cause));
    end
    do_read_check(A_IRQ_STATUS);
    check(irq === |(m_irq_status & m_irq_enable), {"irq level: ", where});
  endtask

  task automatic apply_reset();
    rst_n = 1'b0;
    idle_bus();
    drops_on        = 1'b0;
    busy_hold       = 1'b0;
    ecc_corr        = 1'b0;
    ecc_uncorr      = 1'b0;
    disable_done    = 1'b0;
    disable_busy    = '0;
    disable_flushed = '0;
    ib_fenced       = '0;
    ib_fence_raised = '0;
    ob_fence        = '0;
    repeat (3) @(posedge clk);
    model_reset();
    for (int bank = 0; bank < 2; bank++) begin
      for (int kind = 0; kind < 4; kind++) begin
        for (int index = 0; index < 256; index++) begin
          route_table[bank][kind][index] = 32'd0;
        end
      end
    end
    route_bank = 1'b0;
    check(!axil_rsp.aw_ready && !axil_rsp.w_ready && !axil_rsp.ar_ready && !rt_swap && !irq,
          "ports quiet in reset");
  endtask

  // Releases reset with a read of ID already requested in the first cycle after it.
  // Releases reset with a read of ID, and optionally a write of RELEASE, already requested in
  // the first cycle after it. The write is undone, so the reset values are checked only after
  // a release without it.
  task automatic release_with_read(bit with_write);
    logic [31:0] data;
    @(negedge clk);
    rst_n             = 1'b1;
    axil_req.ar_valid = 1'b1;
    axil_req.ar_addr  = A_ID;
    axil_req.aw_valid = with_write;
    axil_req.aw_addr  = A_RELEASE;
    axil_req.w_valid  = with_write;
    axil_req.w_data   = 32'h0005_0040;
    axil_req.w_strb   = 4'hF;
    @(posedge clk);
    check(axil_rsp.ar_ready === 1'b1 && axil_rsp.aw_ready === 1'b1 && axil_rsp.w_ready === 1'b1,
          "ready in the first cycle after reset");
    axil_req.ar_valid <= 1'b0;
    axil_req.aw_valid <= 1'b0;
    axil_req.w_valid  <= 1'b0;
    axil_req.r_ready  <= 1'b1;
    axil_req.b_ready  <= 1'b1;
    fork
      begin
        do @(posedge clk); while (!axil_rsp.r_valid);
        data = axil_rsp.r_data;
        axil_req.r_ready <= 1'b0;
        check(data === 32'h4752_5452 && axil_rsp.r_resp === OKAY, "first-cycle read of ID");
      end
      if (with_write) begin
        do @(posedge clk); while (!axil_rsp.b_valid);
        axil_req.b_ready <= 1'b0;
        check(axil_rsp.b_resp === model_write(A_RELEASE, 32'h0005_0040, 4'hF),
              "first-cycle write of RELEASE");
      end
    join
    axil_req.b_ready <= 1'b0;
    @(posedge clk);
    if (with_write) begin
      do_read_check(A_RELEASE);
      do_write(A_RELEASE, 32'h0010_1000);
    end
  endtask

  // INTERRUPT SOURCES
  // While event_on is set the chosen source pulses every cycle; last_event_cycle is the last
  // cycle in which the DUT saw it.
  localparam int EVENT_LAT = 1;

  int                      event_source;  // 16 corrected, 17 uncorrectable, 19 disable done
  bit                      event_on;
  longint                  event_cycle;
  longint                  last_event_cycle;
  longint                  last_fence_cycle;  // last cycle with a fence rising
  logic   [P-1:0][VCS-1:0] ob_fence_prev;

  always @(posedge clk) begin
    if (!rst_n) begin
      event_cycle      = 0;
      last_event_cycle = -100;
      last_fence_cycle = -100;
      ob_fence_prev    = ob_fence;
    end else begin
      if (ecc_corr || ecc_uncorr || disable_done) last_event_cycle = event_cycle;
      if ((ib_fence_raised != '0) || ((ob_fence & ~ob_fence_prev) != '0)) begin
        last_fence_cycle = event_cycle;
      end
      ob_fence_prev  = ob_fence;
      event_cycle++;
      ecc_corr     <= event_on && (event_source == 16);
      ecc_uncorr   <= event_on && (event_source == 17);
      disable_done <= event_on && (event_source == 19);
    end
  end

  task automatic pulse_event(int source);
    event_source = source;
    event_on     = 1'b1;
    @(posedge clk);
    event_on = 1'b0;
    repeat (3) @(posedge clk);
    m_irq_status[source] = 1'b1;
  endtask

  // WATCHDOG
  initial begin
    #2_000_000;
    $display("%0d passed, %0d failed", pass_count, fail_count + 1);
    $fatal(1, "watchdog: the test did not finish");
  end

  initial begin
    logic   [15:0] list    [$];
    logic   [31:0] data;
    logic   [ 1:0] resp;
    longint        b_cycle;

    idle_bus();
    init_done       = 1'b0;
    busy_hold       = 1'b0;
    drops_on        = 1'b0;
    drop_percent    = 20;
    ready_delay_max = 3;
    bready_always   = 1'b0;
    ready_random    = 1'b0;
    status_compared = 0;
    rt_wr_count     = 0;
    rt_rd_count     = 0;
    unit_delay_max  = 24;
    same_cycle_max  = 0;
    event_on        = 1'b0;
    event_source    = 16;
    apply_reset();
    release_with_read(1'b1);

    // RESET VALUES
    $display("phase: reset values");
    address_list(list);
    foreach (list[index]) do_read_check(list[index]);
    check_cfg("after reset");

    // WRITE AND READ BACK
    $display("phase: write and read back");
    for (int round = 0; round < 6; round++) begin
      foreach (list[index]) begin
        logic [3:0] strobe;
        strobe = (round < 2) ? 4'hF : 4'($urandom_range(15));
        if (list[index] == A_SWAP || list[index] == A_IRQ_STATUS) continue;
        do_write(list[index], $urandom(), strobe);
        do_read_check(list[index]);
      end
      check_cfg($sformatf("round %0d", round));
    end

    // CTRL writes of zero act as one iteration
    do_write(A_CTRL, 32'd0);
    do_read_check(A_CTRL);
    check_cfg("iterations zero");

    // SAME-CYCLE READ AND WRITE
    $display("phase: read and write in one cycle");
    for (int round = 0; round < 8; round++) begin
      logic [15:0] addr;
      logic [31:0] value;
      addr  = (round % 2) ? A_IDENTITY : A_THRESHOLD;
      value = $urandom();
      @(negedge clk);
      axil_req.aw_valid = 1'b1;
      axil_req.aw_addr  = addr;
      axil_req.w_valid  = 1'b1;
      axil_req.w_data   = value;
      axil_req.w_strb   = 4'hF;
      axil_req.ar_valid = 1'b1;
      axil_req.ar_addr  = addr;
      axil_req.b_ready  = 1'b1;
      axil_req.r_ready  = 1'b1;
      @(posedge clk);
      check(axil_rsp.aw_ready && axil_rsp.w_ready && axil_rsp.ar_ready, "all channels ready");
      void'(model_write(addr, value, 4'hF));
      @(negedge clk);
      axil_req.aw_valid = 1'b0;
      axil_req.w_valid  = 1'b0;
      axil_req.ar_valid = 1'b0;
      while (!axil_rsp.r_valid) @(negedge clk);
      begin
        logic [31:0] expected;
        logic [ 1:0] expected_resp;
        model_read(addr, expected, expected_resp);
        check(axil_rsp.r_data === expected, $sformatf(
              "same-cycle read of %h returned %h, expected the new value %h",
              addr,
              axil_rsp.r_data,
              expected
              ));
      end
      repeat (4) @(negedge clk);
      idle_bus();
    end

    // TABLES BEFORE INITIALIZATION
    $display("phase: tables wait for initialization");
    fork
      do_write(A_GROUP + 16'd8, 32'h8000_1234);
      begin
        repeat (40) @(posedge clk);
        check(rt_wr_count == 0, "table write issued before init_done");
        init_done <= 1'b1;
      end
    join
    @(negedge clk);
    check(rt_wr_count == 1, "table write issued after init_done");
    do_read_check(A_GROUP + 16'd8);

    // TABLE WINDOWS
    $display("phase: table windows");
    for (int round = 0; round < 60; round++) begin
      logic [15:0] addr;
      int          kind;
      kind = $urandom_range(3);
      case (kind)
        0: addr = A_GROUP + 16'(4 * $urandom_range(CFG.group_entries - 1));
        1: addr = A_SWITCH + 16'(4 * $urandom_range(CFG.switch_entries - 1));
        2: addr = A_ENDPOINT + 16'(4 * $urandom_range(CFG.endpoint_entries - 1));
        default: addr = A_UGAL_LIST + 16'(4 * $urandom_range(255));
      endcase
      do_write(addr, $urandom(), 4'($urandom_range(15)));
      do_read_check(addr);
    end
    do_read_check(A_GROUP + 16'd4 * 16'(CFG.group_entries - 1));
    do_read_check(A_SWITCH + 16'd4 * 16'(CFG.switch_entries));
    do_read_check(A_ENDPOINT + 16'd4 * 16'(CFG.endpoint_entries));
    do_read_check(A_UGAL_LIST + 16'd4 * 16'd255);

    // SWAP
    $display("phase: swap");
    for (int round = 0; round < 10; round++) begin
      int swaps_before;
      for (int cls = 0; cls < CLASSES; cls++) begin
        do_write(A_CLASS_PROFILE + 16'(4 * cls), $urandom(), 4'h1);
        do_write(A_CLASS_QUANTUM + 16'(4 * cls), $urandom(), 4'($urandom_range(15)));
      end
      do_write(A_UGAL_COUNT, $urandom());
      do_write(A_GROUP + 16'(4 * round), $urandom());
      do_write(A_UGAL_LIST + 16'(4 * round), $urandom());
      swaps_before = swap_cycles.size();
      write_reg(A_SWAP, 32'd1, 4'hF, resp, b_cycle);
      check(resp === OKAY, "swap write response");
      repeat (3) @(posedge clk);
      check(swap_cycles.size() == swaps_before + 1, "one swap pulse per swap write");
      if (swap_cycles.size() == swaps_before + 1) begin
        // The pulse is the first slot start after the write is performed, and the write is
        // performed the cycle before bvalid rises.
        check(swap_cycles[$] == b_rise_cycle + ((b_rise_cycle % 2 == 0) ? 0 : 1), $sformatf(
              "swap pulse at cycle %0d, bvalid at %0d", swap_cycles[$], b_rise_cycle));
      end
      do_read_check(A_STATUS);
      while (rt_swap_busy) @(posedge clk);
      settle();
      check_cfg($sformatf("after swap %0d", round));
      foreach (list[index]) begin
        if ((list[index] >= A_CLASS_PROFILE && list[index] < A_CLASS_PROFILE + 16'(4 * CLASSES)) ||
            (list[index] >= A_CLASS_QUANTUM && list[index] < A_CLASS_QUANTUM + 16'(4 * CLASSES)) ||
            list[index] == A_UGAL_COUNT) begin
          do_read_check(list[index]);
        end
      end
      do_read_check(A_GROUP + 16'(4 * round));
      do_read_check(A_UGAL_LIST + 16'(4 * round));
    end
    // A SWAP write of zero does nothing
    begin
      int swaps_before;
      swaps_before = swap_cycles.size();
      do_write(A_SWAP, 32'd0);
      do_write(A_SWAP, 32'd1, 4'h0);
      settle();
      check(swap_cycles.size() == swaps_before, "swap without bit 0 or strobes");
    end

    // HELD ACCESSES WHILE BUSY
    $display("phase: accesses held while busy");
    do_write(A_SWAP, 32'd1);
    busy_hold = 1'b1;
    settle();
    begin
      int writes_before;
      int reads_before;
      writes_before = rt_wr_count;
      reads_before  = rt_rd_count;
      fork
        do_write(A_SWITCH + 16'd12, 32'h8000_0042);
        begin
          repeat (30) @(posedge clk);
          check(rt_wr_count == writes_before, "table write held while busy");
          read_reg(A_STATUS, data, resp);
          check(data[2] === 1'b1, "STATUS shows swap busy");
          do_read_check(A_CTRL);
          busy_hold = 1'b0;
        end
      join
      @(negedge clk);
      check(rt_wr_count == writes_before + 1, "held table write issued after busy");
      do_write(A_SWAP, 32'd1);
      busy_hold = 1'b1;
      settle();
      fork
        do_read_check(A_SWITCH + 16'd12);
        begin
          repeat (30) @(posedge clk);
          check(rt_rd_count == reads_before, "table read held while busy");
          busy_hold = 1'b0;
        end
      join
      do_write(A_CLASS_PROFILE, 32'd2, 4'h1);
      busy_hold = 1'b1;
      repeat (2) @(posedge clk);
      fork
        do_write(A_CLASS_PROFILE, 32'd5, 4'h1);
        begin
          repeat (20) @(posedge clk);
          check(shadow[!m_bank].class_profile[0] === 3'd2 && axil_req.aw_valid === 1'b0,
                "profile write held while busy");
          busy_hold = 1'b0;
        end
      join
      do_read_check(A_CLASS_PROFILE);
      do_write(A_SWAP, 32'd1);
      busy_hold = 1'b1;
      repeat (2) @(posedge clk);
      fork
        do_write(A_UGAL_COUNT, 32'd77);
        begin
          repeat (20) @(posedge clk);
          check(shadow[!m_bank].ugal_count === m_count[!m_bank][8:0] && axil_req.aw_valid === 1'b0,
                "list length write held while busy");
          busy_hold = 1'b0;
        end
      join
      do_read_check(A_UGAL_COUNT);
      while (rt_swap_busy) @(posedge clk);
      settle();
      read_reg(A_STATUS, data, resp);
      check(data[2] === 1'b0, "STATUS swap busy clears");
      // A second SWAP while the first is busy waits, then gives exactly one more swap.
      begin
        int     swaps_before;
        longint release_cycle;
        swaps_before = swap_cycles.size();
        do_write(A_SWAP, 32'd1);
        busy_hold = 1'b1;
        repeat (2) @(posedge clk);
        fork
          do_write(A_SWAP, 32'd1);
          begin
            repeat (25) @(posedge clk);
            check(swap_cycles.size() == swaps_before + 1, "second swap held while busy");
            release_cycle = cycle;
            busy_hold     = 1'b0;
          end
        join
        while (rt_swap_busy) @(posedge clk);
        settle();
        check(swap_cycles.size() == swaps_before + 2 && swap_cycles[$] > release_cycle,
              "held second swap performed once after busy");
      end
      check_cfg("after held accesses");
    end

    // SHADOW WRITES AGAINST THE SWAP
    // At the closest spacing the bus allows, two writes to one shadowed register and then SWAP:
    // the later write is the one made active, and the write right behind SWAP reaches the new
    // shadow bank.
    $display("phase: shadow writes against the swap");
    ready_delay_max = 0;
    bready_always   = 1'b1;
    for (int round = 0; round < 12; round++) begin
      int swaps_before;
      int cls;
      cls = $urandom_range(CLASSES - 1);
      swaps_before = swap_cycles.size();
      do_write(A_CLASS_PROFILE + 16'(4 * cls), $urandom());
      do_write(A_CLASS_PROFILE + 16'(4 * cls), $urandom());
      do_write(A_UGAL_COUNT, $urandom());
      do_write(A_UGAL_COUNT, $urandom());
      do_write(A_SWAP, 32'd1);
      do_write(A_CLASS_QUANTUM + 16'(4 * cls), $urandom());
      check(swap_cycles.size() == swaps_before + 1, "one swap behind two shadow writes");
      while (rt_swap_busy) @(posedge clk);
      settle();
      check_cfg($sformatf("shadow writes against swap %0d", round));
      do_read_check(A_CLASS_PROFILE + 16'(4 * cls));
      do_read_check(A_CLASS_QUANTUM + 16'(4 * cls));
      do_read_check(A_UGAL_COUNT);
    end
    bready_always   = 1'b0;
    ready_delay_max = 3;

    // DROP COUNTERS AND INTERRUPT
    $display("phase: drops and irq");
    do_write(A_IRQ_ENABLE, 32'h0000_0155);
    for (int round = 0; round < 6; round++) begin
      drop_percent = (round % 3 == 0) ? 100 : 15;
      drops_on = 1'b1;
      repeat ($urandom_range(200, 20)) @(posedge clk);
      check_drops($sformatf("round %0d", round));
      do_write(A_IRQ_STATUS, $urandom(), 4'($urandom_range(15)));
      do_read_check(A_IRQ_STATUS);
      check(irq === |(m_irq_status & m_irq_enable), "irq after a clear");
      do_write(A_IRQ_STATUS, 32'h3FFF);
      do_read_check(A_IRQ_STATUS);
      check(irq === 1'b0, "irq low after clearing every cause");
      do_write(A_IRQ_ENABLE, $urandom());
    end
    // A drop landing in the same cycle as a clear of its bit keeps the bit set. Drops stop
    // a few cycles either side of the clear so that some causes collide with it.
    check(same_cycle_max == SOURCES, $sformatf(
          "at most %0d records of one port met in a cycle", same_cycle_max));
    do_write(A_IRQ_ENABLE, 32'h3FFF);
    ready_delay_max = 0;
    for (int round = 0; round < 24; round++) begin
      logic   [31:0] expected;
      longint        clear_cycle;
      drop_percent = 100;
      drops_on     = 1'b1;
      repeat (10) @(posedge clk);
      fork
        write_reg(A_IRQ_STATUS, 32'h3FFF, 4'hF, resp, b_cycle);
        begin
          repeat (round % 6) @(posedge clk);
          drops_on = 1'b0;
        end
      join
      drops_on = 1'b0;
      settle();
      clear_cycle = b_rise_cycle - 1;
      expected    = '0;
      for (int cause = 0; cause < CAUSES; cause++) begin
        expected[cause] = (last_drop_cycle[cause] + DROP_LAT >= clear_cycle);
      end
      m_irq_status = expected;
      do_read_check(A_IRQ_STATUS);
      check(irq === |expected, "irq after a clear that meets new drops");
    end
    ready_delay_max = 3;
    check_drops("after colliding clears");

    // Writes to read-only counters have no effect
    do_write(A_DROP_COUNT, 32'hFFFF_FFFF);
    do_read_check(A_DROP_COUNT);
    do_write(A_DROP_COUNT + 16'(4 * (CAUSES - 1)), 32'hFFFF_FFFF);
    do_read_check(A_DROP_COUNT + 16'(4 * (CAUSES - 1)));
    // and none while records are being counted
    drop_percent = 100;
    drops_on     = 1'b1;
    for (int cause = 0; cause < CAUSES; cause++) begin
      do_write(A_DROP_COUNT + 16'(4 * cause), $urandom(), 4'($urandom_range(15)));
    end
    check_drops("after writes to DROP_COUNT under load");

    // INTERRUPT SOURCES
    $display("phase: interrupt sources");
    drops_on = 1'b0;
    settle();
    do_write(A_IRQ_ENABLE, 32'h000F_0000);
    do_write(A_IRQ_STATUS, 32'hFFFF_FFFF);
    do_read_check(A_IRQ_STATUS);
    check(irq === 1'b0, "irq low with no event");
    for (int source = 16; source <= 19; source++) begin
      if (source == 18) begin
        // A fence rising on an input or on one output VC
        @(negedge clk);
        ib_fenced[P-1]       = 1'b1;
        ib_fence_raised[P-1] = 1'b1;
        @(negedge clk);
        ib_fence_raised[P-1] = 1'b0;
        repeat (3) @(negedge clk);
        m_irq_status[18] = 1'b1;
      end else begin
        pulse_event(source);
      end
      do_read_check(A_IRQ_STATUS);
      check(irq === 1'b1, $sformatf("irq from bit %0d", source));
      do_write(A_IRQ_STATUS, 32'(1) << source, 4'(1 << (source / 8)));
      do_read_check(A_IRQ_STATUS);
      check(irq === 1'b0, $sformatf("irq cleared for bit %0d", source));
    end
    // A fence that stays up, or falls, raises nothing more; a new VC fence does.
    repeat (8) @(negedge clk);
    ib_fenced[P-1] = 1'b0;
    repeat (8) @(negedge clk);
    do_read_check(A_IRQ_STATUS);
    ob_fence[0][VCS-1] = 1'b1;
    repeat (4) @(negedge clk);
    m_irq_status[18] = 1'b1;
    do_read_check(A_IRQ_STATUS);
    do_write(A_IRQ_STATUS, 32'h0004_0000);
    ob_fence[0][0] = 1'b1;
    repeat (4) @(negedge clk);
    m_irq_status[18] = (VCS > 1);
    do_read_check(A_IRQ_STATUS);
    do_write(A_IRQ_STATUS, 32'h0004_0000);
    ob_fence = '0;
    // An event in the cycle of a clear of its bit keeps the bit set.
    ready_delay_max = 0;
    for (int round = 0; round < 16; round++) begin
      longint clear_cycle;
      event_source = (round % 3 == 0) ? 16 : (round % 3 == 1) ? 17 : 19;
      event_on     = 1'b1;
      repeat (6) @(posedge clk);
      fork
        write_reg(A_IRQ_STATUS, 32'h000F_0000, 4'hF, resp, b_cycle);
        begin
          repeat (round % 5) @(posedge clk);
          event_on = 1'b0;
        end
      join
      event_on = 1'b0;
      settle();
      clear_cycle                = b_rise_cycle - 1;
      m_irq_status[31:16]        = '0;
      m_irq_status[event_source] = (last_event_cycle + EVENT_LAT >= clear_cycle);
      do_read_check(A_IRQ_STATUS);
      check(irq === m_irq_status[event_source], "irq after a clear that meets an event");
      do_write(A_IRQ_STATUS, 32'h000F_0000);
    end
    // The same for a fence rising on an input or on one output VC
    for (int round = 0; round < 20; round++) begin
      longint clear_cycle;
      int     port;
      port = $urandom_range(P - 1);
      fork
        begin
          repeat (round % 5) @(posedge clk);
          write_reg(A_IRQ_STATUS, 32'h0004_0000, 4'hF, resp, b_cycle);
        end
        begin
          repeat (2) @(negedge clk);
          if (round % 2 == 0) ib_fenced[port] = 1'b1;
          else ob_fence[port][$urandom_range(VCS-1)] = 1'b1;
        end
      join
      settle();
      clear_cycle      = b_rise_cycle - 1;
      m_irq_status[18] = (last_fence_cycle + EVENT_LAT >= clear_cycle);
      do_read_check(A_IRQ_STATUS);
      check(irq === m_irq_status[18], "irq after a clear that meets a fence");
      @(negedge clk);
      ib_fenced = '0;
      ob_fence  = '0;
      do_write(A_IRQ_STATUS, 32'h0004_0000);
    end
    ready_delay_max = 3;

    // PORT STATUS
    $display("phase: port status");
    ready_random = 1'b1;
    for (int round = 0; round < 4; round++) begin
      for (int port = 0; port < P; port++) do_write(A_PORT_CTRL + 16'(4 * port), $urandom());
      randomize_status();
      for (int port = 0; port < P; port++) do_read_check(A_PORT_STATUS + 16'(4 * port));
      do_write(A_PORT_STATUS, 32'hFFFF_FFFF);
    end
    ready_random = 1'b0;
    // An enable written during a disable sequence completes at once; the port is ready only
    // when the sequence ends.
    @(negedge clk);
    disable_busy = '0;
    disable_busy[P-1] = 1'b1;
    do_write(A_PORT_CTRL + 16'(4 * (P - 1)), 32'h1);
    check(cfg.port_en[P-1] === 1'b1, "enable written during a disable sequence");
    do_read_check(A_PORT_STATUS + 16'(4 * (P - 1)));
    @(negedge clk);
    disable_busy[P-1] = 1'b0;
    repeat (3) @(negedge clk);
    do_read_check(A_PORT_STATUS + 16'(4 * (P - 1)));
    check_cfg("after port status");

    // PORT STATUS TIMING
    // Reads back to back while the status inputs move. The monitor checks every answer, in
    // particular that ready never changes ahead of port_ready.
    $display("phase: port status timing");
    begin
      int compared_before;
      int sweep_port;
      bit sweep_on;
      compared_before = status_compared;
      ready_delay_max = 0;
      for (int pass = 0; pass < 2; pass++) begin
        sweep_port   = P - 1;
        sweep_on     = 1'b1;
        ready_random = (pass == 1);
        fork
          begin
            for (int round = 0; round < 40; round++) begin
              @(negedge clk);
              sweep_port = $urandom_range(P - 1);
              if (pass == 0) begin
                do_write(A_PORT_CTRL + 16'(4 * sweep_port), 32'($urandom_range(1)));
                @(negedge clk);
                disable_busy[sweep_port] = ($urandom_range(2) == 0);
                repeat ($urandom_range(6)) @(negedge clk);
                disable_busy[sweep_port] = 1'b0;
              end else begin
                ready_value[sweep_port]     = !ready_value[sweep_port];
                disable_flushed[sweep_port] = ($urandom_range(1) == 0);
                ib_fenced[sweep_port]       = ($urandom_range(1) == 0);
              end
              repeat ($urandom_range(5)) @(negedge clk);
            end
            sweep_on = 1'b0;
          end
          while (sweep_on) read_reg(A_PORT_STATUS + 16'(4 * sweep_port), data, resp);
        join
      end
      ready_random    = 1'b0;
      ready_delay_max = 3;
      @(negedge clk);
      disable_flushed = '0;
      ib_fenced       = '0;
      check(
          status_compared - compared_before >= 40, $sformatf(
          "%0d PORT_STATUS answers compared in the timing sweep", status_compared - compared_before
          ));
      for (int port = 0; port < P; port++) do_write(A_PORT_CTRL + 16'(4 * port), 32'h1);
      repeat (4) @(negedge clk);
      for (int port = 0; port < P; port++) do_read_check(A_PORT_STATUS + 16'(4 * port));
      check_cfg("after port status timing");
    end

    // UNIT WINDOWS
    $display("phase: unit windows");
    begin
      logic [15:0] window_words[$];
      unit_list(window_words);
      foreach (window_words[index]) do_read_check(window_words[index]);
      foreach (window_words[index]) begin
        if (window_words[index] < A_STATS) begin
          do_write(window_words[index], $urandom(), 4'($urandom_range(15)));
          do_read_check(window_words[index]);
        end else begin
          do_write(window_words[index], $urandom());
        end
      end
      // Quick answers, and a write and a read of the two window_words requested in one cycle
      unit_delay_max = 1;
      foreach (window_words[index]) do_read_check(window_words[index]);
      unit_delay_max = 24;
      for (int round = 0; round < 6; round++) begin
        logic [15:0] ecc_addr;
        logic [15:0] stats_addr;
        logic [31:0] read_data;
        logic [31:0] expected;
        logic [ 1:0] write_resp;
        logic [ 1:0] read_resp;
        logic [ 1:0] expected_resp;
        int          log_before;
        ecc_addr   = A_ECC_COUNT + 16'(4 * $urandom_range(8 * P - 1));
        stats_addr = A_STATS + 16'(8 * $urandom_range(7));
        log_before = unit_log.size();
        model_read(stats_addr, expected, expected_resp);
        ready_delay_max = 0;
        fork
          write_reg(ecc_addr, $urandom(), 4'hF, write_resp, b_cycle);
          read_reg(stats_addr, read_data, read_resp);
        join
        ready_delay_max = 3;
        check(unit_log.size() == log_before + 2, "both unit accesses forwarded once");
        check(read_data === expected && read_resp === expected_resp, $sformatf(
              "STATS read beside an ECC_COUNT write: %h/%b, expected %h/%b",
              read_data,
              read_resp,
              expected,
              expected_resp
              ));
        check(write_resp === model_write(ecc_addr, 32'd0, 4'hF), "ECC_COUNT write response");
        do_read_check(ecc_addr);
      end
    end

    // RESET IN MID-TRAFFIC
    $display("phase: reset under traffic");
    drops_on = 1'b1;
    // The host abandons its transaction when the reset lands.
    fork
      begin
        for (int round = 0; round < 20 && rst_n; round++) begin
          write_reg(A_PORT_CTRL + 16'(4 * (round % P)), $urandom(), 4'hF, resp, b_cycle);
        end
      end
      begin
        repeat (37) @(posedge clk);
        rst_n = 1'b0;
      end
    join
    apply_reset();
    init_done <= 1'b0;
    release_with_read(1'b0);
    foreach (list[index]) do_read_check(list[index]);
    check_cfg("after reset under traffic");
    init_done <= 1'b1;
    do_write(A_ENDPOINT, 32'h8000_0003);
    do_read_check(A_ENDPOINT);

    $display("%0d passed, %0d failed", pass_count, fail_count);
    if (fail_count != 0) begin
      $fatal(1, "tb_gr_csr: %0d checks failed", fail_count);
    end
    $finish;
  end

endmodule
