// Unit testbench for gr_ecc: error counters, clears, saturation, windows and interrupt causes.
`include "gr_typedef.svh"

`ifndef TB_CFG
`define TB_CFG GR_CFG_R8
`endif

module tb_gr_ecc;

  import gr_pkg::*;

  localparam gr_cfg_t CFG = gr_pkg::`TB_CFG;
  localparam int unsigned P = CFG.ports;
  localparam int unsigned KINDS = 8;
  localparam int unsigned WORD_W = KINDS * 32;
  localparam logic [31:0] SATURATED = 32'hFFFF_FFFF;

  `GR_TYPEDEF_ALL(CFG)

  // CHECKS
  int unsigned passed;
  int unsigned failed;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("%s", what);
    end
  endtask

  // DUT
  logic             clk;
  logic             rst_n;
  ecc_evt_t [P-1:0] ib_ecc;
  ecc_evt_t [P-1:0] ob_ecc;
  reg_req_t         reg_req;
  reg_rsp_t         reg_rsp;
  logic             irq_corr;
  logic             irq_uncorr;

  gr_ecc #(
      .CFG      (CFG),
      .ecc_evt_t(ecc_evt_t),
      .reg_req_t(reg_req_t),
      .reg_rsp_t(reg_rsp_t)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .ib_ecc    (ib_ecc),
      .ob_ecc    (ob_ecc),
      .reg_req   (reg_req),
      .reg_rsp   (reg_rsp),
      .irq_corr  (irq_corr),
      .irq_uncorr(irq_uncorr)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // MODEL
  // Counts per port and kind. The port's counts are taken in the cycle the
  // request enters the counter pipeline: a read returns the events before that
  // cycle, and a clear keeps only the events of that cycle.
  logic        [31:0] model                                           [P][KINDS];
  logic        [31:0] expected_read;
  bit                 expected_valid;
  int unsigned        event_rate;  // percent per port, kind and cycle
  bit                 event_on_take;

  function automatic bit event_bit(ecc_evt_t [P-1:0] ib, ecc_evt_t [P-1:0] ob, int unsigned p,
                                   int unsigned k);
    ecc_evt_t evt = (k < 4) ? ib[p] : ob[p];
    int unsigned memory = (k % 4) / 2;
    return (k % 2 == 0) ? evt.corr[memory] : evt.uncorr[memory];
  endfunction

  logic prev_corr;
  logic prev_uncorr;

  always @(posedge clk) begin
    if (rst_n) begin
      // Interrupt pulses follow the events by one cycle
      check(irq_corr == prev_corr && irq_uncorr == prev_uncorr, "interrupt causes wrong");
      prev_corr   = 1'b0;
      prev_uncorr = 1'b0;
      if (u_dut.request_take && u_dut.request_mapped_q) begin
        automatic int unsigned p = u_dut.request_port_q;
        automatic int unsigned k = u_dut.request_kind_q;
        if (u_dut.request_write_q) begin
          model[p][k] = 0;
        end else begin
          expected_read  = model[p][k];
          expected_valid = 1'b1;
        end
      end
      for (int unsigned p = 0; p < P; p++) begin
        for (int unsigned k = 0; k < KINDS; k++) begin
          if (event_bit(ib_ecc, ob_ecc, p, k)) begin
            if (model[p][k] != SATURATED) model[p][k]++;
            if (k % 2 == 0) prev_corr = 1'b1;
            else prev_uncorr = 1'b1;
          end
        end
      end
    end
  end

  // STIMULUS
  always @(negedge clk) begin
    for (int unsigned p = 0; p < P; p++) begin
      for (int unsigned m = 0; m < 2; m++) begin
        ib_ecc[p].corr[m]   = ($urandom_range(99) < event_rate);
        ib_ecc[p].uncorr[m] = ($urandom_range(99) < event_rate);
        ob_ecc[p].corr[m]   = ($urandom_range(99) < event_rate);
        ob_ecc[p].uncorr[m] = ($urandom_range(99) < event_rate);
      end
      // Every kind of the port whose request enters the pipeline in this cycle
      if (event_on_take && u_dut.request_take && (u_dut.request_port_q == p)) begin
        ib_ecc[p] = '1;
        ob_ecc[p] = '1;
      end
    end
  end

  // REGISTER ACCESS
  task automatic access (input bit write, input logic [15:0] addr, output logic [31:0] rdata,
                         output logic err);
    int unsigned wait_cycles = 0;
    @(negedge clk);
    reg_req.valid = 1'b1;
    reg_req.write = write;
    reg_req.addr  = addr;
    reg_req.wdata = $urandom;
    @(negedge clk);
    reg_req = '0;
    while (!reg_rsp.valid) begin
      @(negedge clk);
      wait_cycles++;
      if (wait_cycles > 200) begin
        check(1'b0, $sformatf("no response to %h", addr));
        break;
      end
    end
    rdata = reg_rsp.rdata;
    err   = reg_rsp.err;
    // The CSR needs at least two more cycles before its next request
    @(negedge clk);
  endtask

  function automatic logic [15:0] count_addr(int unsigned p, int unsigned k);
    return 16'(32'h2000 + 32 * p + 4 * k);
  endfunction

  task automatic read_check(input int unsigned p, input int unsigned k, input string what);
    logic [31:0] rdata;
    logic err;
    expected_valid = 1'b0;
    access (1'b0, count_addr(p, k), rdata, err);
    check(!err && expected_valid && (rdata == expected_read), $sformatf(
          "%s: ECC_COUNT[%0d][%0d] read %0d, expected %0d (err %b)",
          what,
          p,
          k,
          rdata,
          expected_read,
          err
          ));
  endtask

  task automatic clear(input int unsigned p, input int unsigned k);
    logic [31:0] rdata;
    logic err;
    access (1'b1, count_addr(p, k), rdata, err);
    check(!err, $sformatf("clear of ECC_COUNT[%0d][%0d] answered err", p, k));
  endtask

  // Preload a counter close to saturation, while the walker is away from its port
  task automatic preload(input int unsigned p, input int unsigned k, input logic [31:0] value);
    logic [WORD_W-1:0] data;
    @(negedge clk);
    while (!((u_dut.walk_port_q == (p + 2) % P) && !u_dut.request_q
             && (u_dut.stage1_port_q != p))) begin
      @(negedge clk);
    end
    // Pending counts of the port land on top of the preloaded value
    data = u_dut.u_count_ram.u_mem.mem[p];
    data[32*k+:32] = value;
    u_dut.u_count_ram.u_mem.mem[p] = data;
    model[p][k] = value + u_dut.pend_q[p][k];
  endtask

  // SEQUENCE
  initial begin
    logic [31:0] rdata;
    logic err;
    int unsigned cycles;
    passed         = 0;
    failed         = 0;
    rst_n          = 1'b0;
    reg_req        = '0;
    event_rate     = 0;
    expected_valid = 1'b0;
    event_on_take  = 1'b0;
    prev_corr      = 1'b0;
    prev_uncorr    = 1'b0;
    foreach (model[p, k]) model[p][k] = 0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // A request before the counter RAM is cleared is held, not lost
    read_check(P - 1, 7, "read during initialization");

    // Counting at a low rate, every counter read
    event_rate = 3;
    repeat (300) @(negedge clk);
    for (int unsigned p = 0; p < P; p++) begin
      for (int unsigned k = 0; k < KINDS; k++) read_check(p, k, "low rate");
    end

    // Worst case: every event every cycle, with clears and reads back to back
    event_rate = 100;
    for (int unsigned round = 0; round < 20 * P; round++) begin
      automatic int unsigned p = $urandom_range(P - 1);
      automatic int unsigned k = $urandom_range(KINDS - 1);
      if ($urandom_range(2) == 0) clear(p, k);
      else read_check(p, k, "every cycle");
    end
    repeat (4 * P) @(negedge clk);

    // A clear meeting an event leaves 1, quiet ports then read exactly
    event_rate = 0;
    repeat (4 * P) @(negedge clk);
    event_on_take = 1'b1;
    for (int unsigned k = 0; k < KINDS; k++) clear(k % P, k);
    event_on_take = 1'b0;
    repeat (4 * P) @(negedge clk);
    for (int unsigned k = 0; k < KINDS; k++) begin
      if (P >= KINDS) check(model[k][k] == 1, "model: a clear in an event cycle should leave 1");
      read_check(k % P, k, "clear with an event");
    end
    clear(0, 3);
    read_check(0, 3, "after a quiet clear");
    check(expected_read == 0, "quiet clear should leave 0");

    // Random rates with mixed traffic
    for (int unsigned round = 0; round < 40 * P; round++) begin
      automatic int unsigned p = $urandom_range(P - 1);
      automatic int unsigned k = $urandom_range(KINDS - 1);
      event_rate = $urandom_range(3) == 0 ? 100 : $urandom_range(20);
      if ($urandom_range(3) == 0) clear(p, k);
      else read_check(p, k, "mixed");
    end

    // Saturation at 2^32 - 1
    event_rate = 0;
    repeat (4) @(negedge clk);
    preload(2 % P, 5, SATURATED - 40);
    event_rate = 100;
    repeat (200) @(negedge clk);
    event_rate = 0;
    repeat (4 * P) @(negedge clk);
    check(model[2%P][5] == SATURATED, "model did not saturate");
    read_check(2 % P, 5, "saturation");
    clear(2 % P, 5);
    read_check(2 % P, 5, "clear after saturation");

    // Windows: ports past the last and addresses outside the window answer err
    access (1'b0, 16'(32'h2000 + 32 * P), rdata, err);
    check(err && rdata == 0, "read past the last port not refused");
    access (1'b1, 16'(32'h2000 + 32 * P + 4), rdata, err);
    check(err, "write past the last port not refused");
    access (1'b0, 16'h1FFC, rdata, err);
    check(err, "read below the window not refused");
    read_check(P - 1, 7, "last counter of the window");

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "gr_ecc unit test failed");
    $finish;
  end

endmodule
