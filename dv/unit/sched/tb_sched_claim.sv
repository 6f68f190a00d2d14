// Directed testbench of the scheduler's claim order between overlapped match engines.
`include "gr_typedef.svh"

`ifndef TB_CFG
`define TB_CFG GR_CFG_R8
`endif

module tb_sched_claim;

  import gr_pkg::*;

  localparam gr_cfg_t CFG = `TB_CFG;
  `GR_TYPEDEF_ALL(CFG)

  localparam int P = CFG.ports;
  localparam int V = gr_vcs(CFG);
  localparam int C = CFG.classes;
  localparam int NE = CFG.max_iter;

  // Announce to dequeue of a lone request in an idle switch, by announce phase
  localparam int LONE_GRANT_CYCLE = 4;
  localparam int LONE_ACCEPT_CYCLE = 5;
  localparam int SLOT_CYCLES = 2;

  // CLOCK AND RESET
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // DUT
  csr_cfg_t                             cfg;
  csr_shadow_t                          profile;
  logic        [P-1:0][gr_vcs(CFG)-1:0] ob_fence;
  fl_cmd_t                              fl_cmd;
  logic                                 fl_busy;
  ann_t        [P-1:0]                  ann;
  deq_t        [P-1:0]                  deq;
  xb_sel_t     [P-1:0]                  xb_sel;
  ob_free_t    [P-1:0]                  ob_free;

  gr_sched #(
      .CFG         (CFG),
      .ann_t       (ann_t),
      .deq_t       (deq_t),
      .xb_sel_t    (xb_sel_t),
      .ob_free_t   (ob_free_t),
      .csr_cfg_t   (csr_cfg_t),
      .csr_shadow_t(csr_shadow_t),
      .fl_cmd_t    (fl_cmd_t)
  ) u_dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .cfg     (cfg),
      .ann     (ann),
      .deq     (deq),
      .xb_sel  (xb_sel),
      .ob_free (ob_free),
      .profile (profile),
      .ob_fence(ob_fence),
      .fl_cmd  (fl_cmd),
      .fl_busy (fl_busy)
  );

  // DEQUEUE LOG
  // Cycles count from reset release, so even cycles are grant cycles.
  typedef struct {
    int     input_port;
    int     output_port;
    int     vc;
    longint cycle;
  } seen_t;

  longint cycle;
  seen_t  seen  [$];

  always @(posedge clk) begin
    if (rst_n) begin
      for (int i = 0; i < P; i++) begin
        if (deq[i].valid) begin
          seen.push_back('{i, int'(deq[i].port), int'(deq[i].vc), cycle});
        end
      end
      cycle <= cycle + 1;
    end
  end

  // RESULTS
  int passed;
  int failed;
  string test_name;

  function automatic void verdict(string what, bit ok);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %s: %s", test_name, what);
      foreach (seen[k]) begin
        $display("  dequeue at cycle %0d: input %0d output %0d VC %0d", seen[k].cycle,
                 seen[k].input_port, seen[k].output_port, seen[k].vc);
      end
    end
  endfunction

  // A few one-cell packets never fill an output VC, so no cells are freed.
  always_comb begin
    ob_free = '0;
  end

  // HELPERS
  task automatic start_test(string name, int iterations);
    test_name        = name;
    rst_n            = 1'b0;
    ann              = '0;
    cfg              = '0;
    profile          = '0;
    ob_fence         = '0;
    fl_cmd           = '0;
    cfg.port_en      = '1;
    cfg.iterations   = 2'(iterations);
    cfg.class_strict = '0;
    for (int c = 0; c < C; c++) begin
      cfg.obuf_alpha[c] = GR_ALPHA_ONE;
      cfg.ibuf_alpha[c] = GR_ALPHA_ONE;
    end
    seen.delete();
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    cycle = 0;
    // Let every engine come up before the first announcement
    repeat (8 * SLOT_CYCLES) @(posedge clk);
  endtask

  // Stimulus changes at the falling edge, where cycle names the cycle being driven.
  task automatic wait_phase(bit accept);
    @(negedge clk);
    while (bit'(cycle % 2) != accept) begin
      @(negedge clk);
    end
  endtask

  task automatic announce(int input_port, int output_port, int vc);
    ann                   = '0;
    ann[input_port].valid = 1'b1;
    ann[input_port].port  = port_t'(output_port);
    ann[input_port].vc    = vc_t'(vc);
    ann[input_port].cells = cells_t'(1);
    @(negedge clk);
    ann = '0;
  endtask

  function automatic longint first_deq(int input_port, int output_port);
    foreach (seen[k]) begin
      if ((seen[k].input_port == input_port) && (seen[k].output_port == output_port)) begin
        return seen[k].cycle;
      end
    end
    return -1;
  endfunction

  function automatic int count_deq(int input_port, int output_port);
    int count;
    count = 0;
    foreach (seen[k]) begin
      if ((seen[k].input_port == input_port) && (seen[k].output_port == output_port)) begin
        count++;
      end
    end
    return count;
  endfunction

  // TESTS
  // A request alone at its input and at its output goes to the oldest match, so it
  // dequeues at the idle-switch latency whatever the iteration count.
  task automatic test_lone(int iterations, bit accept);
    longint announced;
    longint expected;
    start_test($sformatf("lone request I=%0d %s cycle", iterations, accept ? "accept" : "grant"),
               iterations);
    wait_phase(accept);
    announced = cycle;
    announce(P / 2, 1, V - 1);
    repeat (20 * SLOT_CYCLES) @(negedge clk);
    expected = announced + (accept ? LONE_ACCEPT_CYCLE : LONE_GRANT_CYCLE);
    verdict($sformatf("dequeue at cycle %0d, expected %0d", first_deq(P / 2, 1), expected),
            first_deq(P / 2, 1) == expected);
    verdict("one dequeue", (seen.size() == 1) && (count_deq(P / 2, 1) == 1));
  endtask

  // Two one-cell packets at one input, each the only request at its output. Neither is
  // alone at its input, so both cells go to the youngest match and issue I - 1 slots
  // after the lone latency. The announcements straddle a slot boundary (accept cycle,
  // then grant cycle) so that both enter the same request registers.
  task automatic test_shared_input(int iterations);
    longint announced;
    longint earliest;
    longint first;
    longint second;
    int     input_port;
    start_test($sformatf("two requests at one input I=%0d", iterations), iterations);
    input_port = 1;
    wait_phase(1'b1);
    announced = cycle;
    announce(input_port, 2, 0);
    announce(input_port, 3, V - 1);
    repeat (20 * SLOT_CYCLES) @(negedge clk);
    earliest = announced + LONE_ACCEPT_CYCLE + SLOT_CYCLES * (iterations - 1);
    first    = first_deq(input_port, 2);
    second   = first_deq(input_port, 3);
    if (second < first) begin
      longint swap;
      swap   = first;
      first  = second;
      second = swap;
    end
    verdict($sformatf("first dequeue at cycle %0d, expected %0d", first, earliest),
            first == earliest);
    verdict($sformatf("second dequeue at cycle %0d, not before %0d", second, earliest + SLOT_CYCLES
            ), second >= earliest + SLOT_CYCLES);
    verdict("one dequeue per packet", (seen.size() == 2) && (count_deq(input_port, 2
            ) == 1) && (count_deq(input_port, 3) == 1));
  endtask

  // Two inputs to one output: each request is alone at its input but not at its output,
  // so it goes to the youngest match. With the pointers at reset every engine's search
  // reaches input 0 first.
  task automatic test_shared_output(int iterations);
    longint announced;
    longint earliest;
    longint first;
    longint second;
    start_test($sformatf("two requests at one output I=%0d", iterations), iterations);
    wait_phase(1'b0);
    announced    = cycle;
    ann          = '0;
    ann[0].valid = 1'b1;
    ann[0].port  = port_t'(0);
    ann[0].vc    = vc_t'(0);
    ann[0].cells = cells_t'(1);
    ann[1].valid = 1'b1;
    ann[1].port  = port_t'(0);
    ann[1].vc    = vc_t'(0);
    ann[1].cells = cells_t'(1);
    @(negedge clk);
    ann = '0;
    repeat (20 * SLOT_CYCLES) @(negedge clk);
    earliest = announced + LONE_GRANT_CYCLE + SLOT_CYCLES * (iterations - 1);
    first    = first_deq(0, 0);
    second   = first_deq(1, 0);
    if (second < first) begin
      longint swap;
      swap   = first;
      first  = second;
      second = swap;
    end
    verdict($sformatf("first dequeue at cycle %0d, expected %0d", first, earliest),
            first == earliest);
    verdict($sformatf("second dequeue at cycle %0d, not before %0d", second, earliest + SLOT_CYCLES
            ), second >= earliest + SLOT_CYCLES);
    verdict("one dequeue per packet", (seen.size() == 2) && (count_deq(0, 0) == 1) && (count_deq(
            1, 0) == 1));
  endtask

  // MAIN
  initial begin
    passed = 0;
    failed = 0;
    rst_n  = 1'b0;
    cycle  = 0;
    for (int iterations = 1; iterations <= NE; iterations++) begin
      test_lone(iterations, 1'b0);
      test_lone(iterations, 1'b1);
      test_shared_input(iterations);
      test_shared_output(iterations);
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "claim order testbench failed");
    end
    $finish;
  end

endmodule
