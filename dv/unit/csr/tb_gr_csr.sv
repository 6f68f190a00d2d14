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
  localparam int CAUSES = 11;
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
  localparam logic [15:0] A_IRQ_STATUS = 16'h0020;
  localparam logic [15:0] A_IRQ_ENABLE = 16'h0024;
  localparam logic [15:0] A_DROP_COUNT = 16'h0040;
  localparam logic [15:0] A_CLASS_PROFILE = 16'h0080;
  localparam logic [15:0] A_THRESHOLD = 16'h00A0;
  localparam logic [15:0] A_PORT_CTRL = 16'h0100;
  localparam logic [15:0] A_GROUP = 16'h1000;
  localparam logic [15:0] A_SWITCH = 16'h1400;
  localparam logic [15:0] A_ENDPOINT = 16'h1500;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // DUT
  axil_req_t           axil_req;
  axil_rsp_t           axil_rsp;
  csr_cfg_t            cfg;
  csr_shadow_t [  1:0] shadow;
  rt_wr_t              rt_wr;
  logic                rt_swap;
  logic                rt_swap_busy;
  rt_rd_t              rt_rd;
  rt_rd_rsp_t          rt_rd_rsp;
  drop_t       [P-1:0] drop;
  logic                init_done;
  logic                irq;

  gr_csr #(
      .CFG         (CFG),
      .axil_req_t  (axil_req_t),
      .axil_rsp_t  (axil_rsp_t),
      .csr_cfg_t   (csr_cfg_t),
      .csr_shadow_t(csr_shadow_t),
      .rt_wr_t     (rt_wr_t),
      .rt_rd_t     (rt_rd_t),
      .rt_rd_rsp_t (rt_rd_rsp_t),
      .drop_t      (drop_t)
  ) u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .axil_req    (axil_req),
      .axil_rsp    (axil_rsp),
      .cfg         (cfg),
      .shadow      (shadow),
      .rt_wr       (rt_wr),
      .rt_swap     (rt_swap),
      .rt_swap_busy(rt_swap_busy),
      .rt_rd       (rt_rd),
      .rt_rd_rsp   (rt_rd_rsp),
      .drop        (drop),
      .init_done   (init_done),
      .irq         (irq)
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
  logic [31:0] m_irq_status;
  logic [31:0] m_irq_enable;
  logic [31:0] m_threshold[CLASSES];
  logic [31:0] m_port_ctrl[P];
  logic [2:0] m_profile[2][CLASSES];
  bit m_bank;
  logic [31:0] m_drop[CAUSES];
  logic [31:0] m_table[3][256];  // expected shadow bank contents as register words
  logic [31:0] m_active_table[3][256];

  function automatic void model_reset();
    m_ctrl       = 32'd1;
    m_identity   = 32'd0;
    m_strict     = 32'd1;
    m_irq_status = 32'd0;
    m_irq_enable = 32'd0;
    for (int cls = 0; cls < CLASSES; cls++) begin
      m_threshold[cls]  = 32'h0303;
      m_profile[0][cls] = 3'd0;
      m_profile[1][cls] = 3'd0;
    end
    for (int port = 0; port < P; port++) begin
      m_port_ctrl[port] = 32'd0;
    end
    m_bank = 1'b0;
    for (int cause = 0; cause < CAUSES; cause++) begin
      m_drop[cause] = 32'd0;
    end
    for (int kind = 0; kind < 3; kind++) begin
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
    K_IRQ_STATUS,
    K_IRQ_ENABLE,
    K_DROP,
    K_PROFILE,
    K_THRESHOLD,
    K_PORT,
    K_TABLE
  } kind_e;

  function automatic kind_e kind_of(logic [15:0] addr, output int index, output int table_kind);
    logic [15:0] word;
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
    if (word == A_IRQ_STATUS) return K_IRQ_STATUS;
    if (word == A_IRQ_ENABLE) return K_IRQ_ENABLE;
    index = (word - A_DROP_COUNT) / 4;
    if (word >= A_DROP_COUNT && index < CAUSES) return K_DROP;
    index = (word - A_CLASS_PROFILE) / 4;
    if (word >= A_CLASS_PROFILE && index < CLASSES) return K_PROFILE;
    index = (word - A_THRESHOLD) / 4;
    if (word >= A_THRESHOLD && index < CLASSES) return K_THRESHOLD;
    index = (word - A_PORT_CTRL) / 4;
    if (word >= A_PORT_CTRL && index < P) return K_PORT;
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
    index = 0;
    return K_NONE;
  endfunction

  // Expected read result. STATUS bit 2 is timing dependent and is checked separately.
  function automatic void model_read(logic [15:0] addr, output logic [31:0] data,
                                     output logic [1:0] resp);
    int    index;
    int    table_kind;
    kind_e kind;
    kind = kind_of(addr, index, table_kind);
    data = '0;
    resp = OKAY;
    case (kind)
      K_ID:         data = 32'h4752_5452;
      K_BUILD:      data = {16'(CFG.beat_bits), 4'(CFG.vcs_per_class), 4'(CFG.classes), 8'(P)};
      K_STATUS:     data = {30'd0, m_bank, init_done};
      K_CTRL:       data = m_ctrl;
      K_IDENTITY:   data = m_identity;
      K_SWAP:       data = '0;
      K_STRICT:     data = m_strict;
      K_IRQ_STATUS: data = m_irq_status;
      K_IRQ_ENABLE: data = m_irq_enable;
      K_DROP:       data = m_drop[index];
      K_PROFILE:    data = {29'd0, m_profile[!m_bank][index]};
      K_THRESHOLD:  data = m_threshold[index];
      K_PORT:       data = m_port_ctrl[index];
      K_TABLE:      data = m_table[table_kind][index];
      default:      resp = SLVERR;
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
      K_IRQ_ENABLE: m_irq_enable = merge(m_irq_enable, data, strobe) & 32'h7FF;
      K_IRQ_STATUS: m_irq_status = m_irq_status & ~merge(32'd0, data, strobe);
      K_THRESHOLD: m_threshold[index] = merge(m_threshold[index], data, strobe) & 32'h0707;
      K_PORT: m_port_ctrl[index] = merge(m_port_ctrl[index], data, strobe) & 32'h7;
      K_PROFILE: begin
        logic [31:0] merged;
        merged = merge({29'd0, m_profile[!m_bank][index]}, data, strobe);
        m_profile[!m_bank][index] = merged[2:0];
      end
      K_TABLE: begin
        if (strobe != 0) begin
          m_table[table_kind][index] = data & ((table_kind == 0) ? 32'h8000_FFFF : 32'h8000_00FF);
        end
      end
      K_SWAP, K_ID, K_BUILD, K_STATUS, K_DROP, K_NONE: ;
      default: ;
    endcase
    case (kind)
      K_ID, K_BUILD, K_STATUS, K_DROP, K_NONE: return SLVERR;
      default: return OKAY;
    endcase
  endfunction

  // Expected cfg from the model registers
  task automatic check_cfg(string where);
    bit ok;
    ok = (cfg.own_group == m_identity[7:0]) && (cfg.own_switch == m_identity[13:8]) &&
        (cfg.iterations == ((m_ctrl[1:0] == 0) ? 2'd1 : m_ctrl[1:0])) &&
        (cfg.class_strict == m_strict[CLASSES-1:0]);
    for (int cls = 0; cls < CLASSES; cls++) begin
      ok &= (cfg.ibuf_alpha[cls] == m_threshold[cls][2:0]);
      ok &= (cfg.obuf_alpha[cls] == m_threshold[cls][10:8]);
    end
    for (int port = 0; port < P; port++) begin
      ok &= (cfg.port_en[port] == m_port_ctrl[port][0]);
      ok &= (cfg.port_type[port] == m_port_ctrl[port][2:1]);
    end
    check(ok, {"cfg output disagrees with the registers: ", where});
    ok = 1'b1;
    for (int bank = 0; bank < 2; bank++) begin
      for (int cls = 0; cls < CLASSES; cls++) begin
        ok &= (shadow[bank].class_profile[cls] === m_profile[bank][cls]);
      end
    end
    check(ok, {"class profile banks disagree: ", where});
  endtask

  // MODEL ROUTE UNIT
  // Holds both banks of the three tables, answers reads after a random delay and stays
  // busy for a random time after each swap.
  logic   [31:0] route_table  [2] [3][256];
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
      if (rt_swap) begin
        check(cycle % 2 == 0, "rt_swap outside the first cycle of a slot");
        swap_cycles.push_back(cycle);
        route_bank = !route_bank;
        for (int kind = 0; kind < 3; kind++) begin
          for (int index = 0; index < 256; index++) begin
            route_table[!route_bank][kind][index] = route_table[route_bank][kind][index];
          end
        end
        // Reference profile banks follow the same swap.
        m_bank = !m_bank;
        for (int cls = 0; cls < CLASSES; cls++) begin
          m_profile[!m_bank][cls] = m_profile[m_bank][cls];
        end
        for (int kind = 0; kind < 3; kind++) begin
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
  // A record presented in cycle e is counted, and sets its status bit, at the end of
  // cycle e + DROP_LAT.
  localparam int DROP_LAT = 3;

  bit     drops_on;
  int     drop_percent;
  longint drop_cycle;
  longint last_drop_cycle[CAUSES];

  always @(posedge clk) begin
    if (!rst_n) begin
      drop <= '0;
      drop_cycle = 0;
      for (int cause = 0; cause < CAUSES; cause++) begin
        last_drop_cycle[cause] = -100;
      end
    end else begin
      // Model counts the records the DUT sees this cycle
      for (int port = 0; port < P; port++) begin
        if (drop[port].valid) begin
          m_drop[int'(drop[port].cause)]++;
          m_irq_status[int'(drop[port].cause)] = 1'b1;
          last_drop_cycle[int'(drop[port].cause)] = drop_cycle;
        end
      end
      drop_cycle++;
      for (int port = 0; port < P; port++) begin
        drop_t record;
        record = '0;
        // At most one record per port per slot, so only in the first cycle of a slot
        if (drops_on && (drop_cycle % 2 == 0) && $urandom_range(99) < drop_percent) begin
          record.valid = 1'b1;
          record.cause = gr_drop_e'($urandom_range(CAUSES - 1));
        end
        drop[port] <= record;
      end
    end
  end

  // AXI4-LITE HOST
  int ready_delay_max;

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
      axil_req.b_ready <= ($urandom_range(3) != 0);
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
  task automatic do_write(logic [15:0] addr, logic [31:0] data, logic [3:0] strobe = 4'hF);
    logic   [1:0] resp;
    logic   [1:0] expected;
    longint       b_cycle;
    write_reg(addr, data, strobe, resp, b_cycle);
    expected = model_write(addr, data, strobe);
    check(resp === expected, $sformatf("write %h: resp %b, expected %b", addr, resp, expected));
  endtask

  task automatic do_read_check(logic [15:0] addr);
    logic [31:0] data;
    logic [ 1:0] resp;
    logic [31:0] expected;
    logic [ 1:0] expected_resp;
    read_reg(addr, data, resp);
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
      A_IRQ_STATUS,
      A_IRQ_ENABLE
    };
    for (int cause = 0; cause < CAUSES; cause++) list.push_back(A_DROP_COUNT + 16'(4 * cause));
    for (int cls = 0; cls < CLASSES; cls++) list.push_back(A_CLASS_PROFILE + 16'(4 * cls));
    for (int cls = 0; cls < CLASSES; cls++) list.push_back(A_THRESHOLD + 16'(4 * cls));
    for (int port = 0; port < P; port++) list.push_back(A_PORT_CTRL + 16'(4 * port));
    list.push_back(16'h001C);
    list.push_back(16'h0028);
    list.push_back(A_DROP_COUNT + 16'(4 * CAUSES));
    list.push_back(A_CLASS_PROFILE + 16'(4 * CLASSES));
    list.push_back(A_THRESHOLD + 16'(4 * CLASSES));
    list.push_back(A_PORT_CTRL + 16'(4 * P));
    list.push_back(16'h0200);
    list.push_back(16'h0FFC);
    list.push_back(16'h1600);
    list.push_back(16'h2000);
    list.push_back(16'hFFFC);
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
    drops_on  = 1'b0;
    busy_hold = 1'b0;
    repeat (3) @(posedge clk);
    model_reset();
    for (int bank = 0; bank < 2; bank++) begin
      for (int kind = 0; kind < 3; kind++) begin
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
  task automatic release_with_read();
    logic [31:0] data;
    @(negedge clk);
    rst_n             = 1'b1;
    axil_req.ar_valid = 1'b1;
    axil_req.ar_addr  = A_ID;
    @(posedge clk);
    check(axil_rsp.ar_ready === 1'b1, "ar_ready in the first cycle after reset");
    axil_req.ar_valid <= 1'b0;
    axil_req.r_ready  <= 1'b1;
    do @(posedge clk); while (!axil_rsp.r_valid);
    data = axil_rsp.r_data;
    axil_req.r_ready <= 1'b0;
    check(data === 32'h4752_5452 && axil_rsp.r_resp === OKAY, "first-cycle read of ID");
    @(posedge clk);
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
    rt_wr_count     = 0;
    rt_rd_count     = 0;
    apply_reset();
    release_with_read();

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
      kind = $urandom_range(2);
      case (kind)
        0: addr = A_GROUP + 16'(4 * $urandom_range(CFG.group_entries - 1));
        1: addr = A_SWITCH + 16'(4 * $urandom_range(CFG.switch_entries - 1));
        default: addr = A_ENDPOINT + 16'(4 * $urandom_range(CFG.endpoint_entries - 1));
      endcase
      do_write(addr, $urandom(), 4'($urandom_range(15)));
      do_read_check(addr);
    end
    do_read_check(A_GROUP + 16'd4 * 16'(CFG.group_entries - 1));
    do_read_check(A_SWITCH + 16'd4 * 16'(CFG.switch_entries));
    do_read_check(A_ENDPOINT + 16'd4 * 16'(CFG.endpoint_entries));

    // SWAP
    $display("phase: swap");
    for (int round = 0; round < 10; round++) begin
      int swaps_before;
      for (int cls = 0; cls < CLASSES; cls++) begin
        do_write(A_CLASS_PROFILE + 16'(4 * cls), $urandom(), 4'h1);
      end
      do_write(A_GROUP + 16'(4 * round), $urandom());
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
        if (list[index] >= A_CLASS_PROFILE && list[index] < A_CLASS_PROFILE + 16'(4 * CLASSES)) begin
          do_read_check(list[index]);
        end
      end
      do_read_check(A_GROUP + 16'(4 * round));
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
      while (rt_swap_busy) @(posedge clk);
      settle();
      read_reg(A_STATUS, data, resp);
      check(data[2] === 1'b0, "STATUS swap busy clears");
      check_cfg("after held accesses");
    end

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
      do_write(A_IRQ_STATUS, 32'h7FF);
      do_read_check(A_IRQ_STATUS);
      check(irq === 1'b0, "irq low after clearing every cause");
      do_write(A_IRQ_ENABLE, $urandom());
    end
    // A drop landing in the same cycle as a clear of its bit keeps the bit set. Drops stop
    // a few cycles either side of the clear so that some causes collide with it.
    do_write(A_IRQ_ENABLE, 32'h7FF);
    ready_delay_max = 0;
    for (int round = 0; round < 24; round++) begin
      logic   [31:0] expected;
      longint        clear_cycle;
      drop_percent = 100;
      drops_on     = 1'b1;
      repeat (10) @(posedge clk);
      fork
        write_reg(A_IRQ_STATUS, 32'h7FF, 4'hF, resp, b_cycle);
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
    release_with_read();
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
