// One-read one-write storage array behind the RAM wrapper, one-cycle read latency.
module gr_mem_1r1w #(
    parameter  int unsigned DEPTH  = 64,
    parameter  int unsigned WIDTH  = 32,
    /* verilator lint_off UNUSEDPARAM */
    parameter  bit          HOLD   = 1'b1,
    /* verilator lint_on UNUSEDPARAM */
    localparam int unsigned ADDR_W = (DEPTH <= 1) ? 1 : $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] wr_addr,
    input  logic [ WIDTH-1:0] wr_data,
    input  logic              rd_en,
    input  logic [ADDR_W-1:0] rd_addr,
    output logic [ WIDTH-1:0] rd_data
);

`ifdef GR_ASAP7_MACROS
  // MACRO TILES
  // Arrays over 4,096 bits go on fakeregfile macros of 128, 64 or 32 words,
  // the smallest that holds the depth. Smaller arrays stay as flops.
  localparam int unsigned MACRO_MIN_BITS = 4096;
  localparam int unsigned TILE_DEPTH = (DEPTH <= 32) ? 32 : (DEPTH <= 64) ? 64 : 128;
  localparam int unsigned TILE_WIDTH = (TILE_DEPTH == 32) ? 46 : 64;
  localparam int unsigned TILE_ADDR_W = $clog2(TILE_DEPTH);
  localparam int unsigned ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam int unsigned COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam int unsigned ROW_W = (ROWS <= 1) ? 1 : $clog2(ROWS);

  if (DEPTH * WIDTH > MACRO_MIN_BITS) begin : g_macro
    logic [             ROW_W-1:0] wr_row;
    logic [             ROW_W-1:0] rd_row;
    logic [       TILE_ADDR_W-1:0] wr_tile_addr;
    logic [       TILE_ADDR_W-1:0] rd_tile_addr;
    logic [COLUMNS*TILE_WIDTH-1:0] tile_wdata;
    logic [COLUMNS*TILE_WIDTH-1:0] tile_rdata   [ROWS];
    logic [             WIDTH-1:0] read_word;
    logic [              ROWS-1:0] row_hot_q;

    // Address split
    always_comb begin
      wr_row                = '0;
      rd_row                = '0;
      tile_wdata            = '0;
      tile_wdata[WIDTH-1:0] = wr_data;
      if (ROWS > 1) begin
        wr_row = ROW_W'(wr_addr >> TILE_ADDR_W);
        rd_row = ROW_W'(rd_addr >> TILE_ADDR_W);
      end
      wr_tile_addr = TILE_ADDR_W'(wr_addr);
      rd_tile_addr = TILE_ADDR_W'(rd_addr);
    end

    // The write mask is held at ones, so every write replaces the whole word.
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        if (TILE_DEPTH == 32) begin : g_32
          fakeregfile_32x46 u_macro (
              .wclk     (clk),
              .wen_in   (wr_en && (wr_row == ROW_W'(r))),
              .waddr_in (wr_tile_addr),
              .wdata_in (tile_wdata[c*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in ({TILE_WIDTH{1'b1}}),
              .rclk     (clk),
              .ren_in   (rd_en && (rd_row == ROW_W'(r))),
              .raddr_in (rd_tile_addr),
              .rdata_out(tile_rdata[r][c*TILE_WIDTH+:TILE_WIDTH])
          );
        end else if (TILE_DEPTH == 64) begin : g_64
          fakeregfile_64x64 u_macro (
              .wclk     (clk),
              .wen_in   (wr_en && (wr_row == ROW_W'(r))),
              .waddr_in (wr_tile_addr),
              .wdata_in (tile_wdata[c*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in ({TILE_WIDTH{1'b1}}),
              .rclk     (clk),
              .ren_in   (rd_en && (rd_row == ROW_W'(r))),
              .raddr_in (rd_tile_addr),
              .rdata_out(tile_rdata[r][c*TILE_WIDTH+:TILE_WIDTH])
          );
        end else begin : g_128
          fakeregfile_128x64 u_macro (
              .wclk     (clk),
              .wen_in   (wr_en && (wr_row == ROW_W'(r))),
              .waddr_in (wr_tile_addr),
              .wdata_in (tile_wdata[c*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in ({TILE_WIDTH{1'b1}}),
              .rclk     (clk),
              .ren_in   (rd_en && (rd_row == ROW_W'(r))),
              .raddr_in (rd_tile_addr),
              .rdata_out(tile_rdata[r][c*TILE_WIDTH+:TILE_WIDTH])
          );
        end
      end
    end

    always_ff @(posedge clk) begin
      if (rd_en) begin
        for (int r = 0; r < ROWS; r++) begin
          row_hot_q[r] <= (rd_row == ROW_W'(r));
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
    // no reset because rd_data is undefined until the first read in both
    // forms. Without HOLD the word is good only in the cycle after the read.
    if (HOLD) begin : g_hold
      logic             read_q;
      logic [WIDTH-1:0] hold_q;

      always_ff @(posedge clk) begin
        read_q <= rd_en;
        hold_q <= rd_data;
      end

      assign rd_data = read_q ? read_word : hold_q;
    end else begin : g_no_hold
      assign rd_data = read_word;
    end
  end else begin : g_flops
    // The read index is held inside the array by a compare against the depth.
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (wr_en) begin
        mem[wr_addr] <= wr_data;
      end
    end

    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_data <= mem[(32'(rd_addr)<DEPTH)?rd_addr : '0];
      end
    end
  end
`else
  // STORAGE
  // Reads X until written, like the macros. A read of the address being
  // written returns undefined data here, as in the macros. A depth that is not
  // a power of two leaves address codes past the array, so the read index is
  // held inside it by one compare against the depth. A select over every word,
  // as the FIFO uses, would cost the simulator a compare per word at 768 words.
  // The wrapper asserts that the address is in range.
  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge clk) begin
    if (wr_en) begin
      mem[wr_addr] <= wr_data;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_en) begin
      rd_data <= mem[(32'(rd_addr)<DEPTH)?rd_addr : '0];
    end
  end
`endif

endmodule
