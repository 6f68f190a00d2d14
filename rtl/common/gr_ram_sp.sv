// Single-port RAM wrapper with SECDED and one-cycle read latency.
module gr_ram_sp #(
    parameter  int unsigned DEPTH      = 64,
    parameter  int unsigned WIDTH      = 32,
    parameter  bit          ECC        = 1'b1,
    parameter  bit          READ_STAGE = 1'b0,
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
  localparam int unsigned LAST_POSITION = WIDTH + HAMMING_W;

  typedef logic [HAMMING_W-1:0][WIDTH-1:0] mask_t;
  typedef logic [WIDTH-1:0][HAMMING_W-1:0] position_t;

  function automatic position_t data_positions();
    int unsigned position;
    position_t   positions;
    position = 2;
    for (int unsigned i = 0; i < WIDTH; i++) begin
      position++;
      while ((position & (position - 1)) == 0) begin
        position++;
      end
      positions[i] = HAMMING_W'(position);
    end
    return positions;
  endfunction

  localparam position_t POSITIONS = data_positions();

  function automatic mask_t parity_masks();
    mask_t masks;
    for (int unsigned j = 0; j < HAMMING_W; j++) begin
      for (int unsigned i = 0; i < WIDTH; i++) begin
        masks[j][i] = POSITIONS[i][j];
      end
    end
    return masks;
  endfunction

  localparam mask_t MASKS = parity_masks();

  // A data bit enters the word parity once directly and once through every
  // Hamming bit that covers it, so the parity bit is taken straight from the
  // data bits whose position has an even number of ones. This keeps it off
  // the Hamming trees.
  function automatic logic [WIDTH-1:0] word_parity_mask();
    logic [WIDTH-1:0] mask;
    for (int unsigned i = 0; i < WIDTH; i++) begin
      mask[i] = !(^POSITIONS[i]);
    end
    return mask;
  endfunction

  localparam logic [WIDTH-1:0] WORD_PARITY_MASK = word_parity_mask();

  function automatic logic [HAMMING_W-1:0] hamming(logic [WIDTH-1:0] data);
    for (int unsigned j = 0; j < HAMMING_W; j++) begin
      hamming[j] = ^(data & MASKS[j]);
    end
  endfunction

  // ENCODE
  logic [WORD_W-1:0] mem_wdata;
  logic [WORD_W-1:0] mem_rdata;

  if (ECC) begin : g_encode
    assign mem_wdata = {^(wdata & WORD_PARITY_MASK), hamming(wdata), wdata};
  end else begin : g_plain_write
    assign mem_wdata = wdata;
  end

  // STORAGE
  gr_mem_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WORD_W)
  ) u_mem (
      .clk   (clk),
      .enable(enable),
      .write (write),
      .addr  (addr),
      .wdata (mem_wdata),
      .rdata (mem_rdata)
  );

  // DECODE
  // rd_err pulses only in the cycle after a read, so one bad read is reported
  // once while rdata holds.
  logic             read_q;
  logic [WIDTH-1:0] corrected;
  logic [      1:0] errors;  // {uncorrectable, corrected}

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q <= 1'b0;
    end else begin
      read_q <= enable && !write;
    end
  end

  if (ECC) begin : g_decode
    logic [    WIDTH-1:0] data;
    logic [HAMMING_W-1:0] syndrome;
    logic                 parity_error;
    logic                 in_range;
    logic [    WIDTH-1:0] flip;

    assign data         = mem_rdata[WIDTH-1:0];
    assign syndrome     = hamming(data) ^ mem_rdata[WIDTH+:HAMMING_W];
    assign parity_error = ^mem_rdata;

    // Syndrome to data bit
    // Every position up to LAST_POSITION holds a data or check bit, so one
    // compare tells a single error from a multiple one.
    assign in_range     = 32'(syndrome) <= LAST_POSITION;

    for (genvar i = 0; i < WIDTH; i++) begin : g_flip
      assign flip[i] = parity_error && (syndrome == POSITIONS[i]);
    end

    assign corrected = data ^ flip;
    assign errors    = read_q ? {parity_error ? !in_range : (syndrome != '0), parity_error && in_range}
                              : 2'b00;
  end else begin : g_plain_read
    assign corrected = mem_rdata;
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
