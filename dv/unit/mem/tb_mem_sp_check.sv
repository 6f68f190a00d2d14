// Checks one single-port storage array against a reference array.
module tb_mem_sp_check #(
    parameter int unsigned DEPTH  = 64,
    parameter int unsigned WIDTH  = 32,
    parameter int unsigned CYCLES = 4000
) (
    input  logic clk,
    output logic done,
    output int   passed,
    output int   failed
);

  localparam int unsigned ADDR_W = (DEPTH <= 1) ? 1 : $clog2(DEPTH);

  logic              enable;
  logic              write;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] wdata;
  logic [ WIDTH-1:0] rdata;

  gr_mem_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk(clk),
      .enable(enable),
      .write(write),
      .addr(addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  // REFERENCE
  logic [WIDTH-1:0] ref_mem        [DEPTH];
  bit               ref_written    [DEPTH];
  logic [WIDTH-1:0] expected;
  bit               expected_known;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int chunk = 0; chunk < WIDTH; chunk += 32) begin
      word = (word << 32) | WIDTH'($urandom());
    end
    return word;
  endfunction

  // STIMULUS
  // Addresses favour the ends of each macro tile and a small window so that
  // reads find written words.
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

  initial begin
    done           = 1'b0;
    passed         = 0;
    failed         = 0;
    enable         = 1'b0;
    write          = 1'b0;
    addr           = '0;
    wdata          = '0;
    expected_known = 1'b0;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      // Check the result of the last edge
      if (expected_known) begin
        if (rdata === expected) begin
          passed++;
        end else begin
          failed++;
          if (failed <= 5) begin
            $error("sp %0dx%0d: read %h, expected %h", DEPTH, WIDTH, rdata, expected);
          end
        end
      end

      enable = ($urandom_range(0, 3) != 0);
      write  = ($urandom_range(0, 1) != 0);
      addr   = random_addr();
      wdata  = random_word();

      @(posedge clk);
      if (enable && write) begin
        ref_mem[addr]     = wdata;
        ref_written[addr] = 1'b1;
      end else if (enable) begin
        expected       = ref_mem[addr];
        expected_known = ref_written[addr];
      end
    end
    done = 1'b1;
  end

endmodule
