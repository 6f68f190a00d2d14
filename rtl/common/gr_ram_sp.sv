// Single-port RAM wrapper with SECDED and one-cycle read latency.
module gr_ram_sp #(
    parameter  int unsigned DEPTH  = 64,
    parameter  int unsigned WIDTH  = 32,
    parameter  bit          ECC    = 1'b1,
    localparam int unsigned ADDR_W = (DEPTH <= 1) ? 1 : $clog2(DEPTH)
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

  // ENCODE
  logic [WORD_W-1:0] mem_wdata;
  logic [WORD_W-1:0] mem_rdata;

  if (ECC) begin : g_encode
    logic [HAMMING_W-1:0] write_hamming;

    assign write_hamming = hamming(wdata);
    assign mem_wdata = {^{write_hamming, wdata}, write_hamming, wdata};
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
  logic read_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q <= 1'b0;
    end else begin
      read_q <= enable && !write;
    end
  end

  if (ECC) begin : g_decode
    logic [              WIDTH-1:0] data;
    logic [          HAMMING_W-1:0] syndrome;
    logic                           parity_error;
    logic [$clog2(HAMMING_W+1)-1:0] top_bit;
    logic [          HAMMING_W-1:0] index;
    logic                           data_error;
    logic                           correctable;
    logic [              WIDTH-1:0] flip;

    assign data = mem_rdata[WIDTH-1:0];
    assign syndrome = hamming(data) ^ mem_rdata[WIDTH+:HAMMING_W];
    assign parity_error = ^mem_rdata;

    // Syndrome to data bit
    always_comb begin
      top_bit = '0;
      for (int unsigned j = 0; j < HAMMING_W; j++) begin
        if (syndrome[j]) begin
          top_bit = $bits(top_bit)'(j);
        end
      end
      index       = syndrome - HAMMING_W'(top_bit) - HAMMING_W'(2);
      data_error  = (syndrome & (syndrome - 1'b1)) != '0;
      correctable = !data_error || (32'(index) < WIDTH);
      flip        = (parity_error && data_error && correctable) ? (WIDTH'(1) << index) : '0;
    end

    assign rdata = data ^ flip;
    assign rd_err = read_q ? {(parity_error && !correctable) || (!parity_error && (syndrome != '0)),
                              parity_error && correctable} : 2'b00;
  end else begin : g_plain_read
    assign rdata  = mem_rdata;
    assign rd_err = 2'b00;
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
