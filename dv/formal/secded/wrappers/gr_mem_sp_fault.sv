// Storage stand-in for the SECDED proof: one word, read back with the bit flips the read address names.
module gr_mem_sp #(
    parameter  int unsigned DEPTH  = 64,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = (DEPTH <= 1) ? 1 : $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              enable,
    input  logic              write,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

  // Each address half is {flip, position}
  localparam int unsigned HALF_W = ADDR_W / 2;
  localparam int unsigned POSITION_W = HALF_W - 1;

  logic [WIDTH-1:0] stored;
  logic [WIDTH-1:0] mask;

  always_comb begin
    mask = '0;
    for (int unsigned half = 0; half < 2; half++) begin
      logic [HALF_W-1:0] field;
      field = addr[half*HALF_W+:HALF_W];
      if (field[HALF_W-1] && (32'(field[POSITION_W-1:0]) < WIDTH)) begin
        mask[field[POSITION_W-1:0]] = ~mask[field[POSITION_W-1:0]];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (enable && write) begin
      stored <= wdata;
    end
    if (enable && !write) begin
      rdata <= stored ^ mask;
    end
  end

endmodule
