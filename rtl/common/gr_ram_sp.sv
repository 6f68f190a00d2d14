// Single-port RAM wrapper with SECDED and one-cycle read latency.
module gr_ram_sp #(
    parameter  int unsigned DEPTH       = 64,
    parameter  int unsigned WIDTH       = 32,
    parameter  bit          ECC         = 1'b1,
    parameter  bit          READ_STAGE  = 1'b0,
    parameter  bit          ARRAY_STAGE = 1'b0,
    localparam int unsigned ADDR_W     = (DEPTH <= 1) ? 1 : $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              enable,
    input  logic              write,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata,
    output logic [       1:0] rd_err   // {uncorrectable, corrected}
);

  localparam int unsigned HAMMING_W = gr_secded_pkg::hamming_bits(WIDTH);
  localparam int unsigned WORD_W = ECC ? WIDTH + HAMMING_W + 1 : WIDTH;

  // ENCODE
  logic [WORD_W-1:0] mem_wdata;
  logic [WORD_W-1:0] mem_rdata;

  if (ECC) begin : g_encode
    logic [HAMMING_W:0] check;

    gr_secded_enc #(
        .WIDTH(WIDTH)
    ) u_encode (
        .data (wdata),
        .check(check)
    );

    assign mem_wdata = {check, wdata};
  end else begin : g_plain_write
    assign mem_wdata = wdata;
  end

  // STORAGE
  // The array stage holds the word, so its storage keeps no copy. HOLD acts
  // only on the macros and is passed only to them, which leaves the storage
  // stand-ins of the SECDED proof without it. With READ_STAGE the storage
  // keeps its hold, because dropping it put the macro row select at the head
  // of the output buffer's decode path and cost it margin.
  gr_mem_sp #(
      .DEPTH(DEPTH),
`ifdef GR_ASAP7_MACROS
      .HOLD (!ARRAY_STAGE),
`endif
      .WIDTH(WORD_W)
  ) u_mem (
      .clk   (clk),
      .enable(enable),
      .write (write),
      .addr  (addr),
      .wdata (mem_wdata),
      .rdata (mem_rdata)
  );

  // ARRAY STAGE
  // ARRAY_STAGE registers the array word ahead of the decoder, so the decode
  // starts at flops and the data and rd_err come two cycles after the read.
  // It suits an owner that takes the word a cycle after it leaves the array.
  logic              read_q;
  logic              decode_valid;
  logic [WORD_W-1:0] decode_word;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q <= 1'b0;
    end else begin
      read_q <= enable && !write;
    end
  end

  if (ARRAY_STAGE) begin : g_array_stage
    logic              array_valid_q;
    logic [WORD_W-1:0] array_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        array_valid_q <= 1'b0;
      end else begin
        array_valid_q <= read_q;
      end
    end

    always_ff @(posedge clk) begin
      if (read_q) begin
        array_q <= mem_rdata;
      end
    end

    assign decode_valid = array_valid_q;
    assign decode_word  = array_q;
  end else begin : g_array_direct
    assign decode_valid = read_q;
    assign decode_word  = mem_rdata;
  end

  // DECODE
  // rd_err pulses only in the cycle after the word is decoded, so one bad read
  // is reported once while rdata holds.
  logic [WIDTH-1:0] corrected;
  logic [      1:0] errors;  // {uncorrectable, corrected}

  if (ECC) begin : g_decode
    logic [1:0] decode_err;
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the scrubber of the two-port wrapper writes a corrected word back.
    logic [WORD_W-1:0] flip;
    /* verilator lint_on UNUSEDSIGNAL */

    gr_secded_dec #(
        .WIDTH(WIDTH)
    ) u_decode (
        .word(decode_word),
        .data(corrected),
        .flip(flip),
        .err (decode_err)
    );

    assign errors = decode_valid ? decode_err : 2'b00;
  end else begin : g_plain_read
    assign corrected = decode_word;
    assign errors    = 2'b00;
  end

  // OWNER READ DATA
  // READ_STAGE puts a register after the decoder, so the data and rd_err
  // come two cycles after the read.
  if (READ_STAGE) begin : g_stage
    logic [WIDTH-1:0] stage_data_q;
    logic [      1:0] stage_err_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stage_err_q <= 2'b00;
      end else begin
        stage_err_q <= errors;
      end
    end

    always_ff @(posedge clk) begin
      if (read_q) begin
        stage_data_q <= corrected;
      end
    end

    assign rdata  = stage_data_q;
    assign rd_err = stage_err_q;
  end else begin : g_direct
    assign rdata  = corrected;
    assign rd_err = errors;
  end

  // ASSERTIONS
  if (READ_STAGE && ARRAY_STAGE) begin : g_stage_check
    $error("gr_ram_sp: READ_STAGE and ARRAY_STAGE together");
  end

  a_addr_range :
  assert property (@(posedge clk) disable iff (!rst_n) enable |-> (32'(addr) < DEPTH))
  else $error("gr_ram_sp: address out of range");

  a_enable_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(enable))
  else $error("gr_ram_sp: unknown enable");

  a_ctrl_known :
  assert property (@(posedge clk) disable iff (!rst_n) enable |-> !$isunknown({write, addr}))
  else $error("gr_ram_sp: unknown control");

endmodule
