// Two-port RAM wrapper with SECDED, scrubber and initialization walk, one-cycle read latency.
module gr_ram_1r1w #(
    parameter  int unsigned DEPTH      = 64,
    parameter  int unsigned WIDTH      = 32,
    parameter  bit          ECC        = 1'b1,
    parameter  bit          SCRUB      = 1'b0,
    parameter  bit          INIT       = SCRUB,
    parameter  bit          READ_STAGE = 1'b0,
    parameter  bit          BYPASS     = 1'b1,
    parameter  bit          HOLD       = 1'b1,
    localparam int unsigned ADDR_W     = (DEPTH <= 1) ? 1 : $clog2(DEPTH)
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

  localparam int unsigned HAMMING_W = gr_secded_pkg::hamming_bits(WIDTH);
  localparam int unsigned WORD_W = ECC ? WIDTH + HAMMING_W + 1 : WIDTH;
  localparam bit WRAPPER_HOLD = (SCRUB && ECC) || READ_STAGE;

  // CONTROL STATE
  logic              init_active;
  logic [ADDR_W-1:0] init_addr_q;
  logic              init_done_q;
  logic              scrub_read;
  logic              scrub_check_q;
  logic [ADDR_W-1:0] scrub_addr_q;
  logic              writeback_valid_q;
  logic [ADDR_W-1:0] writeback_addr_q;
  logic [WORD_W-1:0] writeback_word_q;

  // WRITE PORT
  // Each source is encoded before the select, and the owner's wr_en picks
  // last because it arrives late. The walk writes encoded zero, which is all
  // zeros, and the write-back word is encoded when it is captured.
  logic              idle_wr_en;
  logic [ADDR_W-1:0] idle_wr_addr;
  logic [WORD_W-1:0] idle_wr_data;
  logic [WORD_W-1:0] owner_word;
  logic              mem_wr_en;
  logic [ADDR_W-1:0] mem_wr_addr;
  logic [WORD_W-1:0] mem_wr_data;

  assign idle_wr_en   = init_active || writeback_valid_q;
  assign idle_wr_addr = init_active ? init_addr_q : writeback_addr_q;
  assign idle_wr_data = init_active ? '0 : writeback_word_q;

  if (ECC) begin : g_encode
    logic [HAMMING_W:0] check;

    gr_secded_enc #(
        .WIDTH(WIDTH)
    ) u_encode (
        .data (wr_data),
        .check(check)
    );

    assign owner_word = {check, wr_data};
  end else begin : g_plain_write
    assign owner_word = wr_data;
  end

  assign mem_wr_en   = wr_en || idle_wr_en;
  assign mem_wr_addr = wr_en ? wr_addr : idle_wr_addr;
  assign mem_wr_data = wr_en ? owner_word : idle_wr_data;

  // READ PORT
  logic              mem_rd_en;
  logic [ADDR_W-1:0] mem_rd_addr;
  logic [WORD_W-1:0] array_q;

  assign mem_rd_en   = rd_en || scrub_read;
  assign mem_rd_addr = rd_en ? rd_addr : scrub_addr_q;

  // STORAGE
  // A scrubbed RAM holds the owner's word after the decoder, so its array
  // keeps no copy of the last word read. Without HOLD neither does, and on
  // the macros rd_data is good only in the cycle after a read.
  gr_mem_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WORD_W),
      .HOLD (!WRAPPER_HOLD && HOLD)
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
  // returns the word being written, whichever source wrote it. The address
  // compare only steers bypass_sel_q, so it stays off the encoder path. Only
  // the data bits are kept, because a word being written needs no decode.
  // Without BYPASS the owner must never read the word being written.
  logic [ WIDTH-1:0] bypass_q;
  logic              bypass_sel_q;
  logic              read_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q <= 1'b0;
    end else begin
      read_q <= rd_en;
    end
  end

  if (BYPASS) begin : g_bypass
    logic owner_hit;
    logic idle_hit;

    assign owner_hit = wr_en && (wr_addr == rd_addr);
    assign idle_hit  = idle_wr_en && (idle_wr_addr == rd_addr);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        bypass_sel_q <= 1'b0;
      end else if (rd_en) begin
        bypass_sel_q <= wr_en ? owner_hit : idle_hit;
      end
    end

    // With the word held after the decoder, bypass_q is needed only in the
    // cycle after the read, so it loads every cycle and keeps rd_en off its
    // input.
    always_ff @(posedge clk) begin
      if (rd_en || WRAPPER_HOLD) begin
        bypass_q <= mem_wr_data[WIDTH-1:0];
      end
    end
  end else begin : g_no_bypass
    assign bypass_sel_q = 1'b0;
    assign bypass_q     = '0;
  end

  // DECODE
  // One decoder serves the owner and the scrubber. The scrubber reads only
  // when the owner does not, so the two never need it in the same cycle. The
  // decoder reads the array alone, because a bypassed word was just written
  // as a whole code word and needs no correction. That keeps the bypass select
  // off the error flags, which start long paths in the owners.
  logic              bypass_word;
  logic [ WIDTH-1:0] array_data;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [WORD_W-1:0] word_flip;
  /* verilator lint_on UNUSEDSIGNAL */
  logic              array_corr;
  logic              array_uncorr;
  logic [ WIDTH-1:0] corrected;
  logic              error_corr;
  logic              error_uncorr;

  assign bypass_word = bypass_sel_q && !scrub_check_q;

  if (ECC) begin : g_decode
    logic [1:0] decode_err;

    gr_secded_dec #(
        .WIDTH(WIDTH)
    ) u_decode (
        .word(array_q),
        .data(array_data),
        .flip(word_flip),
        .err (decode_err)
    );

    assign {array_uncorr, array_corr} = decode_err;
  end else begin : g_plain
    assign word_flip    = '0;
    assign array_data   = array_q;
    assign array_corr   = 1'b0;
    assign array_uncorr = 1'b0;
  end

  assign corrected    = bypass_word ? bypass_q : array_data;
  assign error_corr   = !bypass_word && array_corr;
  assign error_uncorr = !bypass_word && array_uncorr;

  // OWNER READ DATA
  // A scrub read replaces the array output, so a scrubbed RAM holds the
  // owner's last word in flops to keep rd_data steady between reads. The
  // tail RAM of the input buffer writes its read word as a link address
  // several cycles after the read. READ_STAGE puts a register after the
  // decoder instead, so the data and rd_err come two cycles after the read.
  if (READ_STAGE) begin : g_stage
    logic [WIDTH-1:0] stage_data_q;
    logic [      1:0] stage_err_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stage_err_q <= 2'b00;
      end else begin
        stage_err_q <= read_q ? {error_uncorr, error_corr} : 2'b00;
      end
    end

    always_ff @(posedge clk) begin
      if (read_q) begin
        stage_data_q <= corrected;
      end
    end

    assign rd_data = stage_data_q;
    assign rd_err  = stage_err_q;
  end else if (WRAPPER_HOLD) begin : g_hold
    logic [WIDTH-1:0] hold_q;

    always_ff @(posedge clk) begin
      hold_q <= rd_data;
    end

    assign rd_data = read_q ? corrected : hold_q;
    assign rd_err  = read_q ? {error_uncorr, error_corr} : 2'b00;
  end else begin : g_direct
    assign rd_data = corrected;
    assign rd_err  = read_q ? {error_uncorr, error_corr} : 2'b00;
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
    logic               scrub_hit;
    logic               scrub_collide_q;
    logic [ ADDR_W-1:0] scrub_check_addr_q;
    logic               check_writeback;
    logic               writeback_go;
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
    assign scrub_hit = wr_en ? (wr_addr == scrub_addr_q)
        : (idle_wr_en && (idle_wr_addr == scrub_addr_q));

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
          scrub_collide_q    <= scrub_hit;
          scrub_addr_q       <= (32'(scrub_addr_q) == DEPTH - 1) ? '0 : scrub_addr_q + 1'b1;
        end
      end
    end

    assign scrub_err = (scrub_check_q && !scrub_collide_q) ? {error_uncorr, error_corr} : 2'b00;

    assign writeback_go = writeback_valid_q && !wr_en && !init_active;

    assign check_writeback = scrub_check_q && !scrub_collide_q && error_corr
        && !(wr_en && (wr_addr == scrub_check_addr_q));

    // Write-back
    // The stored word with its one bad bit flipped back is already a valid
    // code word, so it needs no encoder.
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
        writeback_word_q <= array_q ^ word_flip;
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
    assign writeback_word_q  = '0;
  end

  // ASSERTIONS
  if (!HOLD && ((SCRUB && ECC) || READ_STAGE)) begin : g_hold_check
    $error("gr_ram_1r1w: HOLD off needs a RAM without scrubber and read stage");
  end

  if (!BYPASS) begin : g_collision_check
    a_no_collision :
    assert property (@(posedge clk) disable iff (!rst_n)
      rd_en && mem_wr_en |-> (rd_addr != mem_wr_addr))
    else $error("gr_ram_1r1w: read of the word being written without bypass");
  end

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

  a_array_read :
  assert property (@(posedge clk) disable iff (!rst_n) (read_q || scrub_check_q) |-> $past(
      mem_rd_en
  ))
  else $error("gr_ram_1r1w: array word taken outside the cycle after its read");

  a_status_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {scrub_hold, scrub_err, init_done}
  ))
  else $error("gr_ram_1r1w: unknown scrub status");

  a_scrub_en_known :
  assert property (@(posedge clk) disable iff (!rst_n) !(SCRUB && ECC) || !$isunknown(scrub_en))
  else $error("gr_ram_1r1w: unknown scrub enable");

endmodule
