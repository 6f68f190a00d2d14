// Crossbar unit testbench: random matchings checked against a delay-line model.
`include "gr_typedef.svh"

`ifndef TB_CFG
`define TB_CFG gr_pkg::GR_CFG_R8
`endif

module tb;

  localparam gr_pkg::gr_cfg_t CFG = `TB_CFG;

  `GR_TYPEDEF_ALL(CFG)

  localparam int unsigned P = CFG.ports;
  localparam int unsigned BEAT_W = CFG.beat_bits;
  localparam int unsigned SLOTS = 4000;
  localparam int unsigned LAT = gr_pkg::GR_XBAR_LAT;

  logic               clk;
  logic               rst_n;
  cell_beat_t [P-1:0] in_beat;
  xb_sel_t    [P-1:0] sel;
  cell_beat_t [P-1:0] out_beat;

  gr_xbar #(
      .CFG        (CFG),
      .cell_beat_t(cell_beat_t),
      .xb_sel_t   (xb_sel_t)
  ) dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_beat (in_beat),
      .sel     (sel),
      .out_beat(out_beat)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // MODEL
  // Expected output of each port, indexed by the cycle it must appear in.
  localparam int unsigned RING = 8;

  cell_beat_t expected    [RING] [P];
  bit         expected_set[RING];
  int         cycle;
  int         passed;
  int         failed;
  int         perm        [   P];
  bit         input_busy  [   P];
  int         delivered;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed < 20) begin
        $display("FAIL cycle %0d: %s", cycle, what);
      end
    end
  endfunction

  function automatic cell_beat_t random_beat(bit beat);
    cell_beat_t value;
    for (int word = 0; word < ($bits(cell_beat_t) + 31) / 32; word++) begin
      value = (value << 32) | cell_beat_t'($urandom());
    end
    value.valid = 1'b1;
    value.beat  = beat;
    return value;
  endfunction

  task automatic shuffle();
    for (int i = 0; i < P; i++) begin
      perm[i] = i;
    end
    for (int i = P - 1; i > 0; i--) begin
      int j;
      int t;
      j = $urandom_range(i);
      t = perm[i];
      perm[i] = perm[j];
      perm[j] = t;
    end
  endtask

  task automatic check_outputs();
    for (int out = 0; out < P; out++) begin
      if (expected_set[cycle%RING]) begin
        cell_beat_t want;
        want = expected[cycle%RING][out];
        if (want.valid) begin
          check(out_beat[out] === want, $sformatf("output %0d beat %0d", out, want.beat));
          delivered++;
        end else begin
          check(out_beat[out].valid === 1'b0, $sformatf("output %0d valid when idle", out));
        end
      end else begin
        check(out_beat[out].valid === 1'b0, $sformatf("output %0d valid before traffic", out));
      end
    end
    expected_set[cycle%RING] = 1'b0;
  endtask

  // One slot: every input may send a offered and every output takes the input the
  // random matching gives it, or idles.
  task automatic run_slot(int unsigned load, int unsigned idle_out);
    cell_beat_t offered[P] [2];
    bit         active [P];
    bit         taken  [P];
    shuffle();
    for (int out = 0; out < P; out++) begin
      taken[out] = ($urandom_range(99) >= idle_out);
    end
    for (int port = 0; port < P; port++) begin
      active[port] = ($urandom_range(99) < load);
      offered[port][0] = random_beat(1'b0);
      offered[port][1] = random_beat(1'b1);
    end
    for (int beat = 0; beat < 2; beat++) begin
      @(negedge clk);
      cycle++;
      check_outputs();
      for (int port = 0; port < P; port++) begin
        in_beat[port] = offered[port][beat];
        in_beat[port].valid = active[port];
      end
      for (int out = 0; out < P; out++) begin
        int src;
        cell_beat_t want;
        src = perm[out];
        sel[out].valid = active[src] && taken[out];
        sel[out].src = port_t'(sel[out].valid ? src : $urandom_range(P - 1));
        want = '0;
        if (sel[out].valid) begin
          want = offered[src][beat];
        end
        expected[(cycle+LAT)%RING][out] = want;
      end
      expected_set[(cycle+LAT)%RING] = 1'b1;
    end
  endtask

  task automatic hold_slot(int beats);
    for (int beat = 0; beat < beats; beat++) begin
      @(negedge clk);
      cycle++;
      check_outputs();
      for (int port = 0; port < P; port++) begin
        in_beat[port] = '0;
        sel[port] = '0;
      end
      for (int out = 0; out < P; out++) begin
        expected[(cycle+LAT)%RING][out] = '0;
      end
      expected_set[(cycle+LAT)%RING] = 1'b1;
    end
  endtask

  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    $display("xbar testbench: %0d ports, %0d-bit beats", P, BEAT_W);
    passed = 0;
    failed = 0;
    cycle = 0;
    delivered = 0;
    for (int slot = 0; slot < RING; slot++) begin
      expected_set[slot] = 1'b0;
    end
    in_beat = '0;
    sel = '0;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // full load, every output matched
    for (int slot = 0; slot < SLOTS; slot++) begin
      run_slot(100, 0);
    end

    // partial load with idle outputs
    for (int slot = 0; slot < SLOTS; slot++) begin
      run_slot(60, 30);
    end

    // gaps of one cycle move cells to the other slot phase
    for (int slot = 0; slot < SLOTS / 4; slot++) begin
      run_slot(80, 10);
      hold_slot(slot % 2);
    end

    hold_slot(LAT + 2);
    check(delivered > SLOTS * P, $sformatf("only %0d beats delivered", delivered));
    $display("%0d beats delivered", delivered);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "xbar testbench failed");
    end
    $finish;
  end

endmodule
