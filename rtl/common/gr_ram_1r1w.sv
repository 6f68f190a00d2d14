// Two-port RAM wrapper with SECDED, scrubber and initialization walk, one-cycle read latency.
module gr_ram_1r1w #(
    parameter  int unsigned DEPTH  = 64,
    parameter  int unsigned WIDTH  = 32,
    parameter  bit          ECC    = 1'b1,
    parameter  bit          SCRUB  = 1'b0,
    parameter  bit          INIT   = SCRUB,
    localparam int unsigned ADDR_W = (DEPTH <= 1) ? 1 : $clog2(DEPTH)
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          wr_en,
    input  logic [            ADDR_W-1:0] wr_addr,
    input  logic [             WIDTH-1:0] wr_data,
    input  logic                          rd_en,
    input  logic [            ADDR_W-1:0] rd_addr,
    output logic [             WIDTH-1:0] rd_data,
    output logic [                   1:0] rd_err,          // {uncorrectable, corrected}
    input  logic                          scrub_en,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [gr_pkg::GR_SCRUB_W-1:0] scrub_interval,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [                   1:0] scrub_err,       // {uncorrectable, corrected}
    output logic                          scrub_hold,
    output logic                          init_done
);

  // SECDED CODE
  // Extended Hamming code. Data bit i sits at the i-th code position that is
  // not a power of two, Hamming bit j covers the positions with bit j set, and
  // the top check bit is the parity of the whole word.
  function automatic int unsigned hamming_bits(int unsigned width);
    int unsigned bits;
    for (bits = 1; (1 << bits) < width + bits + 1; bits++) begin
    end
    return bits;
  endfunction

  localparam int unsigned HAMMING_W = hamming_bits(WIDTH);
  localparam int unsigned WORD_W = ECC ? WIDTH + HAMMING_W + 1 : WIDTH;
  localparam int unsigned TOP_W = $clog2(HAMMING_W + 1);

  typedef logic [HAMMING_W-1:0][WIDTH-1:0] mask_t;

  function automatic mask_t parity_masks();
    int unsigned position;
    mask_t masks;
    for (int unsigned j = 0; j < HAMMING_W; j++) begin
      masks[j] = '0;
    end
    position = 2;
    for (int unsigned i = 0; i < WIDTH; i++) begin
      position++;
      while ((position & (position - 1)) == 0) begin
        position++;
      end
      for (int unsigned j = 0; j < HAMMING_W; j++) begin
        masks[j][i] = position[j];
      end
    end
    return masks;
  endfunction

  localparam mask_t MASKS = parity_masks();

  function automatic logic [HAMMING_W-1:0] hamming(logic [WIDTH-1:0] data);
    for (int unsigned j = 0; j < HAMMING_W; j++) begin
      hamming[j] = ^(data & MASKS[j]);
    end
  endfunction

  function automatic logic [WORD_W-1:0] encode(logic [WIDTH-1:0] data);
    logic [HAMMING_W-1:0] check;
    if (!ECC) begin
      return WORD_W'(data);
    end
    check = hamming(data);
    return WORD_W'({^{check, data}, check, data});
  endfunction

  // CONTROL STATE
  logic              init_active;
  logic [ADDR_W-1:0] init_addr_q;
  logic              init_done_q;
  logic              scrub_read;
  logic              scrub_check_q;
  logic [ADDR_W-1:0] scrub_addr_q;
  logic              writeback_valid_q;
  logic              writeback_go;
  logic [ADDR_W-1:0] writeback_addr_q;
  logic [ WIDTH-1:0] writeback_data_q;

  // WRITE PORT
  // Walk first, owner next, write-back last
  logic              mem_wr_en;
  logic [ADDR_W-1:0] mem_wr_addr;
  logic [ WIDTH-1:0] mem_wr_plain;
  logic [WORD_W-1:0] mem_wr_data;

  assign writeback_go = writeback_valid_q && !wr_en && !init_active;

  always_comb begin
    mem_wr_en    = init_active || wr_en || writeback_go;
    mem_wr_addr  = wr_addr;
    mem_wr_plain = wr_data;
    if (init_active) begin
      mem_wr_addr  = init_addr_q;
      mem_wr_plain = '0;
    end else if (!wr_en) begin
      mem_wr_addr  = writeback_addr_q;
      mem_wr_plain = writeback_data_q;
    end
  end

  assign mem_wr_data = encode(mem_wr_plain);

  // READ PORT
  logic              mem_rd_en;
  logic [ADDR_W-1:0] mem_rd_addr;
  logic [WORD_W-1:0] array_q;

  assign mem_rd_en   = rd_en || scrub_read;
  assign mem_rd_addr = rd_en ? rd_addr : scrub_addr_q;

  // STORAGE
  gr_mem_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WORD_W)
  ) u_mem (
      .clk    (clk),
      .wr_en  (mem_wr_en),
      .wr_addr(mem_wr_addr),
      .wr_data(mem_wr_data),
      .rd_en  (mem_rd_en),
      .rd_addr(mem_rd_addr),
      .rd_data(array_q)
  );

  // WRITE-FIRST BYPASS
  // The macros leave a same-address read and write undefined, so the wrapper
  // returns the word being written, whichever source wrote it.
  logic [WORD_W-1:0] bypass_q;
  logic              bypass_sel_q;
  logic              read_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bypass_sel_q <= 1'b0;
      read_q       <= 1'b0;
    end else begin
      read_q <= rd_en;
      if (rd_en) begin
        bypass_sel_q <= mem_wr_en && (mem_wr_addr == rd_addr);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rd_en && mem_wr_en && (mem_wr_addr == rd_addr)) begin
      bypass_q <= mem_wr_data;
    end
  end

  // DECODE
  // One decoder serves the owner and the scrubber. The scrubber reads only
  // when the owner does not, so the two never need it in the same cycle.
  logic [WORD_W-1:0] word;
  logic [ WIDTH-1:0] corrected;
  logic              error_corr;
  logic              error_uncorr;

  assign word = (bypass_sel_q && !scrub_check_q) ? bypass_q : array_q;

  if (ECC) begin : g_decode
    logic [HAMMING_W-1:0] syndrome;
    logic                 parity_error;
    logic [    TOP_W-1:0] top_bit;
    logic [HAMMING_W-1:0] index;
    logic                 data_error;
    logic                 in_range;
    logic [    WIDTH-1:0] flip;

    assign syndrome     = hamming(word[WIDTH-1:0]) ^ word[WIDTH+:HAMMING_W];
    assign parity_error = ^word;

    // Syndrome to data bit
    always_comb begin
      top_bit = '0;
      for (int unsigned j = 0; j < HAMMING_W; j++) begin
        if (syndrome[j]) begin
          top_bit = TOP_W'(j);
        end
      end
      index      = syndrome - HAMMING_W'(top_bit) - HAMMING_W'(2);
      data_error = (syndrome & (syndrome - 1'b1)) != '0;
      in_range   = 32'(index) < WIDTH;
      flip       = (parity_error && data_error && in_range) ? (WIDTH'(1) << index) : '0;
    end

    assign corrected    = word[WIDTH-1:0] ^ flip;
    assign error_corr   = parity_error && (!data_error || in_range);
    assign error_uncorr = parity_error ? (data_error && !in_range) : (syndrome != '0);
  end else begin : g_plain
    assign corrected    = word;
    assign error_corr   = 1'b0;
    assign error_uncorr = 1'b0;
  end

  assign rd_err = read_q ? {error_uncorr, error_corr} : 2'b00;

  // OWNER READ DATA
  // A scrub read replaces the array output, so a scrubbed RAM holds the
  // owner's last word in flops to keep rd_data steady between reads.
  if (SCRUB && ECC) begin : g_hold
    logic [WIDTH-1:0] hold_q;

    always_ff @(posedge clk) begin
      hold_q <= rd_data;
    end

    assign rd_data = read_q ? corrected : hold_q;
  end else begin : g_direct
    assign rd_data = corrected;
  end

  // INITIALIZATION WALK
  if (INIT) begin : g_init
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        init_addr_q <= '0;
        init_done_q <= 1'b0;
      end else if (!init_done_q) begin
        init_addr_q <= init_addr_q + 1'b1;
        if (32'(init_addr_q) == DEPTH - 1) begin
          init_done_q <= 1'b1;
        end
      end
    end
  end else begin : g_no_init
    assign init_addr_q = '0;
    assign init_done_q = 1'b1;
  end

  assign init_active = !init_done_q;
  assign init_done   = init_done_q;

  // SCRUBBER
  // A scrub read that met a write to its address is discarded, and a pending
  // write-back is dropped when the owner writes its address first, so stale
  // data never overwrites a newer word.
  if (SCRUB && ECC) begin : g_scrub
    localparam int unsigned COUNT_W = gr_pkg::GR_SCRUB_W;

    logic               scrub_want;
    logic               scrub_collide_q;
    logic [ ADDR_W-1:0] scrub_check_addr_q;
    logic               check_writeback;
    logic [COUNT_W-1:0] blocked_q;
    logic [COUNT_W-1:0] limit;
    logic               hold_q;

    assign scrub_want = scrub_en && init_done_q && !scrub_check_q && !writeback_valid_q;
    assign scrub_read = scrub_want && !rd_en;
    assign limit      = (scrub_interval < COUNT_W'(2)) ? COUNT_W'(2) : scrub_interval;
    assign scrub_hold = scrub_want && (blocked_q >= limit) && !hold_q;

    // Forced read
    // blocked_q counts owner reads that took a cycle the scrubber wanted.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        blocked_q <= '0;
        hold_q    <= 1'b0;
      end else begin
        hold_q <= scrub_hold;
        if (!scrub_en || scrub_read) begin
          blocked_q <= '0;
        end else if (scrub_want && (blocked_q != '1)) begin
          blocked_q <= blocked_q + 1'b1;
        end
      end
    end

    // Read and check
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        scrub_addr_q       <= '0;
        scrub_check_q      <= 1'b0;
        scrub_collide_q    <= 1'b0;
        scrub_check_addr_q <= '0;
      end else begin
        scrub_check_q <= scrub_read;
        if (scrub_read) begin
          scrub_check_addr_q <= scrub_addr_q;
          scrub_collide_q    <= mem_wr_en && (mem_wr_addr == scrub_addr_q);
          scrub_addr_q       <= (32'(scrub_addr_q) == DEPTH - 1) ? '0 : scrub_addr_q + 1'b1;
        end
      end
    end

    assign scrub_err = (scrub_check_q && !scrub_collide_q) ? {error_uncorr, error_corr} : 2'b00;

    assign check_writeback = scrub_check_q && !scrub_collide_q && error_corr
        && !(wr_en && (wr_addr == scrub_check_addr_q));

    // Write-back
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        writeback_valid_q <= 1'b0;
      end else if (check_writeback) begin
        writeback_valid_q <= 1'b1;
      end else if (writeback_go || (wr_en && (wr_addr == writeback_addr_q))) begin
        writeback_valid_q <= 1'b0;
      end
    end

    always_ff @(posedge clk) begin
      if (check_writeback) begin
        writeback_addr_q <= scrub_check_addr_q;
        writeback_data_q <= corrected;
      end
    end
  end else begin : g_no_scrub
    assign scrub_read        = 1'b0;
    assign scrub_hold        = 1'b0;
    assign scrub_err         = 2'b00;
    assign scrub_check_q     = 1'b0;
    assign scrub_addr_q      = '0;
    assign writeback_valid_q = 1'b0;
    assign writeback_addr_q  = '0;
    assign writeback_data_q  = '0;
  end

  // ASSERTIONS
  a_wr_range :
  assert property (@(posedge clk) disable iff (!rst_n) wr_en |-> (32'(wr_addr) < DEPTH))
  else $error("gr_ram_1r1w: write address out of range");

  a_rd_range :
  assert property (@(posedge clk) disable iff (!rst_n) rd_en |-> (32'(rd_addr) < DEPTH))
  else $error("gr_ram_1r1w: read address out of range");

  a_enable_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({wr_en, rd_en}))
  else $error("gr_ram_1r1w: unknown enable");

  a_wr_addr_known :
  assert property (@(posedge clk) disable iff (!rst_n) wr_en |-> !$isunknown(wr_addr))
  else $error("gr_ram_1r1w: unknown write address");

  a_rd_addr_known :
  assert property (@(posedge clk) disable iff (!rst_n) rd_en |-> !$isunknown(rd_addr))
  else $error("gr_ram_1r1w: unknown read address");

  a_no_write_in_init :
  assert property (@(posedge clk) disable iff (!rst_n) !init_done |-> !wr_en)
  else $error("gr_ram_1r1w: write before init_done");

  a_hold_kept :
  assert property (@(posedge clk) disable iff (!rst_n) scrub_hold |=> !rd_en)
  else $error("gr_ram_1r1w: read in the cycle after scrub_hold");

  a_status_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {scrub_hold, scrub_err, init_done}
  ))
  else $error("gr_ram_1r1w: unknown scrub status");

  a_scrub_en_known :
  assert property (@(posedge clk) disable iff (!rst_n) !(SCRUB && ECC) || !$isunknown(scrub_en))
  else $error("gr_ram_1r1w: unknown scrub enable");

endmodule
