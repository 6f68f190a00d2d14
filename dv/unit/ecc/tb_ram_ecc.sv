// Unit testbench for the RAM wrappers: SECDED, scrubber, write-back races and the initialization walk.
module tb_ram_ecc;

  localparam int unsigned SP_DEPTH = 64;
  localparam int unsigned SP_WIDTH = 57;  // fills a 64-bit code word exactly
  localparam int unsigned TP_DEPTH = 64;
  localparam int unsigned TP_WIDTH = 26;  // fills a 32-bit code word exactly
  localparam int unsigned SC_DEPTH = 1024;
  localparam int unsigned SC_WIDTH = 10;
  localparam int unsigned SC_INTERVAL = 12;

  // REFERENCE CODE
  // Built position by position, as the textbook extended Hamming code.
  function automatic int unsigned check_bits(int unsigned width);
    int unsigned bits = 1;
    while ((1 << bits) < width + bits + 1) bits++;
    return bits + 1;
  endfunction

  function automatic logic [127:0] ref_encode(logic [127:0] data, int unsigned width);
    int unsigned hamming = check_bits(width) - 1;
    logic code[int unsigned];
    int unsigned position = 1;
    logic [127:0] word = '0;
    logic overall = 1'b0;
    for (int unsigned i = 0; i < width; i++) begin
      while ((position & (position - 1)) == 0) position++;
      code[position] = data[i];
      position++;
    end
    for (int unsigned j = 0; j < hamming; j++) begin
      logic parity = 1'b0;
      foreach (code[k]) if (((k >> j) & 1) == 1) parity ^= code[k];
      word[width+j] = parity;
    end
    for (int unsigned i = 0; i < width; i++) word[i] = data[i];
    for (int unsigned i = 0; i < width + hamming; i++) overall ^= word[i];
    word[width+hamming] = overall;
    return word;
  endfunction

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

  // CLOCK AND RESET
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // SINGLE-PORT DUT
  localparam int unsigned SP_ADDR_W = $clog2(SP_DEPTH);
  localparam int unsigned SP_WORD_W = SP_WIDTH + check_bits(SP_WIDTH);

  logic                 sp_enable;
  logic                 sp_write;
  logic [SP_ADDR_W-1:0] sp_addr;
  logic [ SP_WIDTH-1:0] sp_wdata;
  logic [ SP_WIDTH-1:0] sp_rdata;
  logic [          1:0] sp_err;

  gr_ram_sp #(
      .DEPTH(SP_DEPTH),
      .WIDTH(SP_WIDTH)
  ) u_sp (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(sp_enable),
      .write (sp_write),
      .addr  (sp_addr),
      .wdata (sp_wdata),
      .rdata (sp_rdata),
      .rd_err(sp_err)
  );

  // Same inputs, register after the decoder
  logic [SP_WIDTH-1:0] sp_stage_rdata;
  logic [         1:0] sp_stage_err;

  gr_ram_sp #(
      .DEPTH     (SP_DEPTH),
      .WIDTH     (SP_WIDTH),
      .READ_STAGE(1'b1)
  ) u_sp_stage (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(sp_enable),
      .write (sp_write),
      .addr  (sp_addr),
      .wdata (sp_wdata),
      .rdata (sp_stage_rdata),
      .rd_err(sp_stage_err)
  );

  // TWO-PORT DUT WITHOUT SCRUBBER
  localparam int unsigned TP_ADDR_W = $clog2(TP_DEPTH);
  localparam int unsigned TP_WORD_W = TP_WIDTH + check_bits(TP_WIDTH);

  logic                 tp_wr_en;
  logic [TP_ADDR_W-1:0] tp_wr_addr;
  logic [ TP_WIDTH-1:0] tp_wr_data;
  logic                 tp_rd_en;
  logic [TP_ADDR_W-1:0] tp_rd_addr;
  logic [ TP_WIDTH-1:0] tp_rd_data;
  logic [          1:0] tp_err;
  logic [          1:0] tp_scrub_err;
  logic                 tp_scrub_hold;
  logic                 tp_init_done;

  gr_ram_1r1w #(
      .DEPTH(TP_DEPTH),
      .WIDTH(TP_WIDTH)
  ) u_tp (
      .clk           (clk),
      .rst_n         (rst_n),
      .wr_en         (tp_wr_en),
      .wr_addr       (tp_wr_addr),
      .wr_data       (tp_wr_data),
      .rd_en         (tp_rd_en),
      .rd_addr       (tp_rd_addr),
      .rd_data       (tp_rd_data),
      .rd_err        (tp_err),
      .scrub_en      (1'b0),
      .scrub_interval('0),
      .scrub_err     (tp_scrub_err),
      .scrub_hold    (tp_scrub_hold),
      .init_done     (tp_init_done)
  );

  // Same inputs, register after the decoder
  logic [TP_WIDTH-1:0] tp_stage_rd_data;
  logic [         1:0] tp_stage_err;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [         1:0] tp_stage_scrub_err;
  logic                tp_stage_scrub_hold;
  logic                tp_stage_init_done;
  /* verilator lint_on UNUSEDSIGNAL */

  gr_ram_1r1w #(
      .DEPTH     (TP_DEPTH),
      .WIDTH     (TP_WIDTH),
      .READ_STAGE(1'b1)
  ) u_tp_stage (
      .clk           (clk),
      .rst_n         (rst_n),
      .wr_en         (tp_wr_en),
      .wr_addr       (tp_wr_addr),
      .wr_data       (tp_wr_data),
      .rd_en         (tp_rd_en),
      .rd_addr       (tp_rd_addr),
      .rd_data       (tp_stage_rd_data),
      .rd_err        (tp_stage_err),
      .scrub_en      (1'b0),
      .scrub_interval('0),
      .scrub_err     (tp_stage_scrub_err),
      .scrub_hold    (tp_stage_scrub_hold),
      .init_done     (tp_stage_init_done)
  );

  // TWO-PORT DUT WITH SCRUBBER
  localparam int unsigned SC_ADDR_W = $clog2(SC_DEPTH);
  localparam int unsigned SC_WORD_W = SC_WIDTH + check_bits(SC_WIDTH);

  logic                 sc_wr_en;
  logic [SC_ADDR_W-1:0] sc_wr_addr;
  logic [ SC_WIDTH-1:0] sc_wr_data;
  logic                 sc_rd_en;
  logic [SC_ADDR_W-1:0] sc_rd_addr;
  logic [ SC_WIDTH-1:0] sc_rd_data;
  logic [          1:0] sc_err;
  logic                 sc_scrub_en;
  logic [         15:0] sc_interval;
  logic [          1:0] sc_scrub_err;
  logic                 sc_scrub_hold;
  logic                 sc_init_done;

  gr_ram_1r1w #(
      .DEPTH(SC_DEPTH),
      .WIDTH(SC_WIDTH),
      .SCRUB(1'b1)
  ) u_sc (
      .clk           (clk),
      .rst_n         (rst_n),
      .wr_en         (sc_wr_en),
      .wr_addr       (sc_wr_addr),
      .wr_data       (sc_wr_data),
      .rd_en         (sc_rd_en),
      .rd_addr       (sc_rd_addr),
      .rd_data       (sc_rd_data),
      .rd_err        (sc_err),
      .scrub_en      (sc_scrub_en),
      .scrub_interval(sc_interval),
      .scrub_err     (sc_scrub_err),
      .scrub_hold    (sc_scrub_hold),
      .init_done     (sc_init_done)
  );

  // ERROR INJECTION
  function automatic logic [127:0] flips(int unsigned count, int unsigned word_w);
    logic [127:0] mask = '0;
    while ($countones(mask) < count) mask[$urandom_range(word_w-1)] = 1'b1;
    return mask;
  endfunction

  // SCRUB MONITOR
  // Counts scrub reports, holds and the gaps between holds seen by the owner.
  int unsigned scrub_corr_seen;
  int unsigned scrub_uncorr_seen;
  int unsigned holds_seen;
  bit          hold_was_high;

  always @(posedge clk) begin
    if (rst_n) begin
      if (sc_scrub_err[0]) scrub_corr_seen++;
      if (sc_scrub_err[1]) scrub_uncorr_seen++;
      if (sc_scrub_hold) holds_seen++;
      hold_was_high <= sc_scrub_hold;
    end
  end

  // Every owner obeys scrub_hold in the next cycle
  logic sc_rd_wish;
  assign sc_rd_en = sc_rd_wish && !hold_was_high;

  // SINGLE-PORT TEST
  task automatic test_sp();
    logic [SP_WIDTH-1:0] model[SP_DEPTH];
    int unsigned flipped[SP_DEPTH];
    for (int unsigned a = 0; a < SP_DEPTH; a++) begin
      model[a] = {$urandom, $urandom};
      @(negedge clk);
      sp_enable = 1'b1;
      sp_write  = 1'b1;
      sp_addr   = a;
      sp_wdata  = model[a];
    end
    @(negedge clk);
    sp_enable = 1'b0;
    @(negedge clk);

    // Stored layout
    for (int unsigned a = 0; a < SP_DEPTH; a++) begin
      check(u_sp.u_mem.mem[a] == SP_WORD_W'(ref_encode(model[a], SP_WIDTH)), $sformatf(
            "sp: word %0d not {check bits, data}", a));
    end

    // Flips and reads
    for (int unsigned round = 0; round < 400; round++) begin
      int unsigned a = $urandom_range(SP_DEPTH - 1);
      int unsigned count = $urandom_range(2);
      logic [127:0] mask = flips(count, SP_WORD_W);
      u_sp.u_mem.mem[a] = u_sp.u_mem.mem[a] ^ SP_WORD_W'(mask);
      u_sp_stage.u_mem.mem[a] = u_sp_stage.u_mem.mem[a] ^ SP_WORD_W'(mask);
      @(negedge clk);
      sp_enable = 1'b1;
      sp_write  = 1'b0;
      sp_addr   = a;
      @(negedge clk);
      sp_enable = 1'b0;
      if (count < 2) begin
        check(sp_rdata == model[a], $sformatf("sp: %0d flips at %0d not corrected", count, a));
      end
      check(sp_err == ((count == 0) ? 2'b00 : (count == 1) ? 2'b01 : 2'b10), $sformatf(
            "sp: %0d flips at %0d reported %b", count, a, sp_err));
      check(sp_stage_err == 2'b00, "sp stage: rd_err a cycle early");
      @(negedge clk);
      check(sp_err == 2'b00, "sp: rd_err longer than one cycle");
      if (count < 2) begin
        check(sp_rdata == model[a], "sp: rdata not held");
        check(sp_stage_rdata == model[a], $sformatf(
              "sp stage: %0d flips at %0d not corrected", count, a));
      end
      check(sp_stage_err == ((count == 0) ? 2'b00 : (count == 1) ? 2'b01 : 2'b10), $sformatf(
            "sp stage: %0d flips at %0d reported %b", count, a, sp_stage_err));

      // Rewrite to clear the flips
      sp_enable = 1'b1;
      sp_write  = 1'b1;
      model[a]  = {$urandom, $urandom};
      sp_wdata  = model[a];
      @(negedge clk);
      sp_enable = 1'b0;
    end
  endtask

  // Every single flip and every pair of flips of one stored word
  task automatic test_sp_every_flip();
    logic [SP_WIDTH-1:0] data;
    logic [SP_WORD_W-1:0] clean;
    int unsigned bad_single = 0;
    int unsigned bad_double = 0;
    data = {$urandom, $urandom};
    @(negedge clk);
    sp_enable = 1'b1;
    sp_write  = 1'b1;
    sp_addr   = 5;
    sp_wdata  = data;
    @(negedge clk);
    sp_write = 1'b0;
    clean = u_sp.u_mem.mem[5];
    for (int unsigned first = 0; first < SP_WORD_W; first++) begin
      for (int unsigned second = first; second < SP_WORD_W; second++) begin
        logic [SP_WORD_W-1:0] flipped = clean;
        flipped[first] = ~flipped[first];
        if (second != first) flipped[second] = ~flipped[second];
        u_sp.u_mem.mem[5] = flipped;
        @(negedge clk);
        if (second == first) begin
          if (sp_rdata !== data || sp_err !== 2'b01) bad_single++;
        end else if (sp_err !== 2'b10) begin
          bad_double++;
        end
      end
    end
    sp_enable = 1'b0;
    u_sp.u_mem.mem[5] = clean;
    check(bad_single == 0, $sformatf("sp: %0d single flips not corrected", bad_single));
    check(bad_double == 0, $sformatf("sp: %0d double flips not detected", bad_double));
  endtask

  // TWO-PORT TEST
  task automatic test_tp();
    logic [TP_WIDTH-1:0] model[TP_DEPTH];
    for (int unsigned a = 0; a < TP_DEPTH; a++) begin
      model[a] = $urandom;
      @(negedge clk);
      tp_wr_en   = 1'b1;
      tp_wr_addr = a;
      tp_wr_data = model[a];
    end
    @(negedge clk);
    tp_wr_en = 1'b0;
    check(tp_init_done, "tp: init_done low without a walk");

    for (int unsigned round = 0; round < 600; round++) begin
      int unsigned a = $urandom_range(TP_DEPTH - 1);
      int unsigned count = $urandom_range(2);
      bit same = ($urandom_range(3) == 0);
      logic [TP_WIDTH-1:0] expected;
      logic [1:0] expected_err;
      logic [127:0] mask;
      mask = flips(count, TP_WORD_W);
      u_tp.u_mem.mem[a] = u_tp.u_mem.mem[a] ^ TP_WORD_W'(mask);
      u_tp_stage.u_mem.mem[a] = u_tp_stage.u_mem.mem[a] ^ TP_WORD_W'(mask);
      expected = model[a];
      expected_err = (count == 0) ? 2'b00 : (count == 1) ? 2'b01 : 2'b10;

      // A read with a write to the same address returns the new word, clean
      @(negedge clk);
      tp_rd_en   = 1'b1;
      tp_rd_addr = a;
      tp_wr_en   = same || ($urandom_range(1) == 0);
      tp_wr_addr = same ? a : $urandom_range(TP_DEPTH - 1);
      tp_wr_data = $urandom;
      if (tp_wr_en && (tp_wr_addr == a)) begin
        expected = tp_wr_data;
        expected_err = 2'b00;
        count = 0;
      end
      if (tp_wr_en) model[tp_wr_addr] = tp_wr_data;
      @(negedge clk);
      tp_rd_en = 1'b0;
      tp_wr_en = 1'b0;
      if (count < 2) begin
        check(tp_rd_data == expected, $sformatf(
              "tp: read of %0d returned %h, expected %h", a, tp_rd_data, expected));
      end
      check(tp_err == expected_err, $sformatf("tp: %0d flips at %0d reported %b", count, a, tp_err
            ));
      check(tp_stage_err == 2'b00, "tp stage: rd_err a cycle early");
      @(negedge clk);
      check(tp_err == 2'b00, "tp: rd_err longer than one cycle");
      if (count < 2) begin
        check(tp_stage_rd_data == expected, $sformatf(
              "tp stage: read of %0d returned %h, expected %h", a, tp_stage_rd_data, expected));
      end
      check(tp_stage_err == expected_err, $sformatf(
            "tp stage: %0d flips at %0d reported %b", count, a, tp_stage_err));

      // Rewrite to clear the flips
      tp_wr_en   = 1'b1;
      tp_wr_addr = a;
      tp_wr_data = model[a];
      @(negedge clk);
      tp_wr_en = 1'b0;
    end
  endtask

  // SCRUBBER TESTS
  logic [SC_WIDTH-1:0] sc_model[SC_DEPTH];

  task automatic sc_idle(input int unsigned cycles);
    repeat (cycles) begin
      @(negedge clk);
      sc_wr_en   = 1'b0;
      sc_rd_wish = 1'b0;
    end
  endtask

  task automatic sc_compare_all(input string what);
    int unsigned bad = 0;
    for (int unsigned a = 0; a < SC_DEPTH; a++) begin
      if (u_sc.u_mem.mem[a] !== SC_WORD_W'(ref_encode(sc_model[a], SC_WIDTH))) bad++;
    end
    check(bad == 0, $sformatf("sc: %0d stored words differ after %s", bad, what));
  endtask

  task automatic test_init();
    int unsigned cycles = 0;
    while (!sc_init_done) begin
      @(posedge clk);
      cycles++;
    end
    check(cycles <= SC_DEPTH + 1, $sformatf("sc: initialization took %0d cycles", cycles));
    foreach (sc_model[a]) sc_model[a] = '0;
    sc_compare_all("the initialization walk");
  endtask

  task automatic test_scrub_fix();
    int unsigned corr_before;
    int unsigned uncorr_before;
    int unsigned a = $urandom_range(SC_DEPTH - 1);
    int unsigned b = (a + SC_DEPTH / 2) % SC_DEPTH;
    logic [SC_WORD_W-1:0] double_word;

    // One single flip and one double flip, no traffic
    sc_scrub_en = 1'b1;
    u_sc.u_mem.mem[a] = u_sc.u_mem.mem[a] ^ SC_WORD_W'(flips(1, SC_WORD_W));
    u_sc.u_mem.mem[b] = u_sc.u_mem.mem[b] ^ SC_WORD_W'(flips(2, SC_WORD_W));
    double_word = u_sc.u_mem.mem[b];
    corr_before = scrub_corr_seen;
    uncorr_before = scrub_uncorr_seen;
    sc_idle(4 * SC_DEPTH + 40);
    check(scrub_corr_seen - corr_before == 1, $sformatf(
          "sc: %0d corrected reports in two sweeps, expected 1", scrub_corr_seen - corr_before));
    check(scrub_uncorr_seen - uncorr_before >= 2, "sc: double flip not reported each sweep");
    check(u_sc.u_mem.mem[b] == double_word, "sc: double flip was written back");
    u_sc.u_mem.mem[b] = SC_WORD_W'(ref_encode(sc_model[b], SC_WIDTH));
    sc_compare_all("a scrub of a single flip");
    sc_scrub_en = 1'b0;
  endtask

  // Owner writes that land on the scrubbed word while its check or write-back
  // is in flight. The write must win.
  task automatic test_race(input bit in_check_cycle);
    int unsigned a;
    int unsigned other;
    sc_scrub_en = 1'b1;
    a = u_sc.scrub_addr_q + 40;
    a = a % SC_DEPTH;
    other = (a + 3) % SC_DEPTH;
    u_sc.u_mem.mem[a] = u_sc.u_mem.mem[a] ^ SC_WORD_W'(flips(1, SC_WORD_W));
    @(negedge clk);
    while (!(u_sc.scrub_check_q && (u_sc.g_scrub.scrub_check_addr_q == a))) begin
      @(negedge clk);
    end
    if (!in_check_cycle) begin
      // Keep the write port busy so the write-back waits
      repeat (3) begin
        sc_wr_en = 1'b1;
        sc_wr_addr = other;
        sc_wr_data = $urandom;
        sc_model[other] = sc_wr_data;
        @(negedge clk);
      end
      check(u_sc.writeback_valid_q, "sc: write-back not pending behind owner writes");
    end
    sc_wr_en = 1'b1;
    sc_wr_addr = a;
    sc_wr_data = $urandom;
    sc_model[a] = sc_wr_data;
    @(negedge clk);
    sc_wr_en = 1'b0;
    sc_idle(8);
    sc_compare_all(
        in_check_cycle ? "a write in the check cycle" : "a write while write-back waits");
    sc_scrub_en = 1'b0;
  endtask

  // Owner reading every cycle: scrub_hold must come and the scrubber must still sweep
  task automatic test_hold();
    int unsigned holds_before = holds_seen;
    int unsigned corr_before = scrub_corr_seen;
    int unsigned a = $urandom_range(SC_DEPTH - 1);
    int unsigned sweep = SC_DEPTH * (SC_INTERVAL + 3) + 100;
    sc_scrub_en = 1'b1;
    sc_interval = SC_INTERVAL;
    u_sc.u_mem.mem[a] = u_sc.u_mem.mem[a] ^ SC_WORD_W'(flips(1, SC_WORD_W));
    for (int unsigned cycle = 0; cycle < sweep; cycle++) begin
      @(negedge clk);
      sc_rd_wish = 1'b1;
      sc_rd_addr = $urandom_range(SC_DEPTH - 1);
    end
    sc_idle(4);
    check(holds_seen - holds_before >= SC_DEPTH, $sformatf(
          "sc: %0d holds for a full sweep under reads", holds_seen - holds_before));
    check(scrub_corr_seen - corr_before >= 1, "sc: flip not found with the owner reading");
    sc_compare_all("a sweep under reads");

    // An owner that never reads twice in a row never sees a hold
    holds_before = holds_seen;
    for (int unsigned cycle = 0; cycle < 4 * SC_INTERVAL * 20; cycle++) begin
      @(negedge clk);
      sc_rd_wish = (cycle % 2 == 0);
      sc_rd_addr = $urandom_range(SC_DEPTH - 1);
    end
    sc_idle(4);
    check(holds_seen == holds_before, "sc: hold raised for an owner that leaves every other cycle");
    sc_scrub_en = 1'b0;
  endtask

  // Random traffic, flips and scrubbing together
  task automatic test_random();
    bit flipped[SC_DEPTH];
    sc_scrub_en = 1'b1;
    sc_interval = 6;
    for (int unsigned cycle = 0; cycle < 30000; cycle++) begin
      int unsigned read_addr;
      @(negedge clk);
      if ($urandom_range(99) < 2) begin
        int unsigned a = $urandom_range(SC_DEPTH - 1);
        if (!flipped[a]) begin
          u_sc.u_mem.mem[a] = u_sc.u_mem.mem[a] ^ SC_WORD_W'(flips(1, SC_WORD_W));
          flipped[a] = 1'b1;
        end
      end
      sc_wr_en = ($urandom_range(99) < 60);
      // Aim writes at the word being scrubbed, to meet scrub reads and write-backs
      case ($urandom_range(
          3
      ))
        0: sc_wr_addr = u_sc.g_scrub.scrub_check_addr_q;
        1: sc_wr_addr = u_sc.scrub_addr_q;
        default: sc_wr_addr = $urandom_range(SC_DEPTH - 1);
      endcase
      sc_wr_data = $urandom;
      sc_rd_wish = ($urandom_range(99) < 70);
      read_addr  = $urandom_range(SC_DEPTH - 1);
      sc_rd_addr = read_addr;
      #1;
      if (sc_rd_en) begin
        logic [SC_WIDTH-1:0] expected;
        bit may_flip;
        expected = (sc_wr_en && sc_wr_addr == read_addr) ? sc_wr_data : sc_model[read_addr];
        may_flip = flipped[read_addr] && !(sc_wr_en && sc_wr_addr == read_addr);
        @(posedge clk);
        #1;
        check(sc_rd_data == expected, $sformatf(
              "sc: random read of %0d returned %h, expected %h", read_addr, sc_rd_data, expected));
        check((sc_err == 2'b00) || (may_flip && sc_err == 2'b01), $sformatf(
              "sc: random read of %0d reported %b", read_addr, sc_err));
      end else begin
        @(posedge clk);
      end
      if (sc_wr_en) begin
        sc_model[sc_wr_addr] = sc_wr_data;
        flipped[sc_wr_addr]  = 1'b0;
      end
    end
    sc_interval = SC_INTERVAL;
    sc_idle(3 * SC_DEPTH + 20);
    sc_compare_all("random traffic and two quiet sweeps");
    sc_scrub_en = 1'b0;
  endtask

  // SEQUENCE
  initial begin
    passed      = 0;
    failed      = 0;
    rst_n       = 1'b0;
    sp_enable   = 1'b0;
    sp_write    = 1'b0;
    sp_addr     = '0;
    sp_wdata    = '0;
    tp_wr_en    = 1'b0;
    tp_wr_addr  = '0;
    tp_wr_data  = '0;
    tp_rd_en    = 1'b0;
    tp_rd_addr  = '0;
    sc_wr_en    = 1'b0;
    sc_wr_addr  = '0;
    sc_wr_data  = '0;
    sc_rd_wish  = 1'b0;
    sc_rd_addr  = '0;
    sc_scrub_en = 1'b0;
    sc_interval = SC_INTERVAL;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    test_init();
    test_sp();
    test_sp_every_flip();
    test_tp();
    test_scrub_fix();
    test_race(1'b1);
    test_race(1'b0);
    test_hold();
    test_random();

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "RAM wrapper unit test failed");
    $finish;
  end

endmodule
