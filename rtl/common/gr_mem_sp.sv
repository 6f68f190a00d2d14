// Single-port storage array behind the RAM wrapper, one-cycle read latency.
module gr_mem_sp #(
    parameter  int unsigned DEPTH  = 64,
    parameter  int unsigned WIDTH  = 32,
    /* verilator lint_off UNUSEDPARAM */
    parameter  bit          HOLD   = 1'b1,
    /* verilator lint_on UNUSEDPARAM */
    localparam int unsigned ADDR_W = (DEPTH <= 1) ? 1 : $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              enable,
    input  logic              write,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

`ifdef GR_ASAP7_MACROS
  // MACRO TILES
  // Arrays over 4,096 bits go on fakeram7 macros, 256 words deep, or 64 deep
  // where the array is that shallow. Smaller arrays stay as flops.
  localparam int unsigned MACRO_MIN_BITS = 4096;
  localparam int unsigned TILE_WIDTH = 256;
  localparam int unsigned TILE_DEPTH = (DEPTH <= 64) ? 64 : 256;
  localparam int unsigned TILE_ADDR_W = $clog2(TILE_DEPTH);
  localparam int unsigned ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam int unsigned COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam int unsigned ROW_W = (ROWS <= 1) ? 1 : $clog2(ROWS);

  if (DEPTH * WIDTH > MACRO_MIN_BITS) begin : g_macro
    logic [             ROW_W-1:0] row;
    logic [       TILE_ADDR_W-1:0] tile_addr;
    logic [COLUMNS*TILE_WIDTH-1:0] tile_wdata;
    logic [COLUMNS*TILE_WIDTH-1:0] tile_rdata [ROWS];
    logic [             WIDTH-1:0] read_word;
    logic [              ROWS-1:0] row_hot_q;

    // Address split
    always_comb begin
      row                   = '0;
      tile_addr             = '0;
      tile_wdata            = '0;
      tile_wdata[WIDTH-1:0] = wdata;
      if (ROWS > 1) begin
        row = ROW_W'(addr >> TILE_ADDR_W);
      end
      tile_addr = TILE_ADDR_W'(addr);
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        if (TILE_DEPTH == 64) begin : g_shallow
          fakeram7_64x256 u_macro (
              .clk   (clk),
              .ce_in (enable && (row == ROW_W'(r))),
              .we_in (write),
              .addr_in(tile_addr),
              .wd_in (tile_wdata[c*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out(tile_rdata[r][c*TILE_WIDTH+:TILE_WIDTH])
          );
        end else begin : g_deep
          fakeram7_256x256 u_macro (
              .clk   (clk),
              .ce_in (enable && (row == ROW_W'(r))),
              .we_in (write),
              .addr_in(tile_addr),
              .wd_in (tile_wdata[c*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out(tile_rdata[r][c*TILE_WIDTH+:TILE_WIDTH])
          );
        end
      end
    end

    always_ff @(posedge clk) begin
      if (enable && !write) begin
        for (int r = 0; r < ROWS; r++) begin
          row_hot_q[r] <= (row == ROW_W'(r));
        end
      end
    end

    // The row is kept one-hot, so the select needs no decode after the
    // macro, and the AND-OR also serves row counts that are not a power of two.
    always_comb begin
      read_word = '0;
      for (int r = 0; r < ROWS; r++) begin
        read_word = read_word | ({WIDTH{row_hot_q[r]}} & tile_rdata[r][WIDTH-1:0]);
      end
    end

    // Read hold
    // The macro output is only good in the cycle after a read, so with HOLD
    // the last word read is held here, as the flop array holds it. read_q has
    // no reset because rdata is undefined until the first read in both forms.
    // Without HOLD the word is good only in the cycle after the read.
    if (HOLD) begin : g_hold
      logic             read_q;
      logic [WIDTH-1:0] hold_q;

      always_ff @(posedge clk) begin
        read_q <= enable && !write;
        hold_q <= rdata;
      end

      assign rdata = read_q ? read_word : hold_q;
    end else begin : g_no_hold
      assign rdata = read_word;
    end
  end else begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (enable && write) begin
        mem[addr] <= wdata;
      end
    end

    always_ff @(posedge clk) begin
      if (enable && !write) begin
        rdata <= mem[addr];
      end
    end
  end
`else
  // STORAGE
  // Reads X until written, like the macros.
  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge clk) begin
    if (enable && write) begin
      mem[addr] <= wdata;
    end
  end

  always_ff @(posedge clk) begin
    if (enable && !write) begin
      rdata <= mem[addr];
    end
  end
`endif

endmodule
