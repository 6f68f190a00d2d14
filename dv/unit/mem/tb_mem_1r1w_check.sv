// Checks one one-read one-write storage array against a reference array.
module tb_mem_1r1w_check #(
    parameter int unsigned DEPTH  = 64,
    parameter int unsigned WIDTH  = 32,
    parameter bit          HOLD   = 1'b1,
    parameter int unsigned CYCLES = 4000
) (
    input  logic clk,
    output logic done,
    output int   passed,
    output int   failed
);

  localparam int unsigned ADDR_W = (DEPTH <= 1) ? 1 : $clog2(DEPTH);
`ifdef GR_ASAP7_MACROS
  localparam bit MACRO = DEPTH * WIDTH > 4096;
`else
  localparam bit MACRO = 1'b0;
`endif

  logic              wr_en;
  logic [ADDR_W-1:0] wr_addr;
  logic [ WIDTH-1:0] wr_data;
  logic              rd_en;
  logic [ADDR_W-1:0] rd_addr;
  logic [ WIDTH-1:0] rd_data;

  gr_mem_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH),
      .HOLD (HOLD)
  ) u_dut (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
  );

  // REFERENCE
  logic [WIDTH-1:0] ref_mem          [DEPTH];
  bit               ref_written      [DEPTH];
  logic [WIDTH-1:0] expected;
  bit               expected_known;
  bit               expected_unknown;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int chunk = 0; chunk < WIDTH; chunk += 32) begin
      word = (word << 32) | WIDTH'($urandom());
    end
    return word;
  endfunction

  function automatic logic [ADDR_W-1:0] random_addr();
    int unsigned pick = $urandom_range(0, 3);
    if (pick == 0) begin
      return ADDR_W'($urandom_range(0, DEPTH - 1));
    end
    if (pick == 1) begin
      return ADDR_W'(DEPTH - 1 - $urandom_range(0, (DEPTH < 8) ? DEPTH - 1 : 7));
    end
    return ADDR_W'($urandom_range(0, (DEPTH < 24) ? DEPTH - 1 : 23) + ((DEPTH > 300) ? 250 : 0));
  endfunction

  // STIMULUS
  // A read of the word written in the same cycle is undefined on the macros,
  // so it must read X there. The flop array gives the old word instead.
  // Without HOLD a tiled array keeps no word past the cycle after the read.
  initial begin
    done             = 1'b0;
    passed           = 0;
    failed           = 0;
    wr_en            = 1'b0;
    rd_en            = 1'b0;
    wr_addr          = '0;
    rd_addr          = '0;
    wr_data          = '0;
    expected_known   = 1'b0;
    expected_unknown = 1'b0;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if (expected_unknown) begin
        if ($isunknown(rd_data)) begin
          passed++;
        end else begin
          failed++;
          $error("1r1w %0dx%0d: read of the word being written gave %h", DEPTH, WIDTH, rd_data);
        end
      end else if (expected_known) begin
        if (rd_data === expected) begin
          passed++;
        end else begin
          failed++;
          if (failed <= 5) begin
            $error("1r1w %0dx%0d: read %h, expected %h", DEPTH, WIDTH, rd_data, expected);
          end
        end
      end

      wr_en   = ($urandom_range(0, 2) != 0);
      rd_en   = ($urandom_range(0, 2) != 0);
      wr_addr = random_addr();
      rd_addr = ($urandom_range(0, 7) == 0) ? wr_addr : random_addr();
      wr_data = random_word();

      @(posedge clk);
      if (rd_en) begin
        expected         = ref_mem[rd_addr];
        expected_known   = ref_written[rd_addr];
        expected_unknown = wr_en && (wr_addr == rd_addr) && MACRO;
      end else if (MACRO && !HOLD) begin
        expected_known   = 1'b0;
        expected_unknown = 1'b0;
      end
      if (wr_en) begin
        ref_mem[wr_addr]     = wr_data;
        ref_written[wr_addr] = 1'b1;
      end
    end
    done = 1'b1;
  end

endmodule
