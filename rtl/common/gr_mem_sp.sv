// Single-port storage array behind the RAM wrapper, one-cycle read latency.
module gr_mem_sp #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 32,
    localparam int unsigned ADDR_W = (DEPTH <= 1) ? 1 : $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              enable,
    input  logic              write,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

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

endmodule
