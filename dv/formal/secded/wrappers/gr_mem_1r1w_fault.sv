// Storage stand-in for the SECDED proof: one word, read back with the bit flips the read address names.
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
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [ADDR_W-1:0] wr_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [ WIDTH-1:0] wr_data,
    input  logic              rd_en,
    input  logic [ADDR_W-1:0] rd_addr,
    output logic [ WIDTH-1:0] rd_data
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
      field = rd_addr[half*HALF_W+:HALF_W];
      if (field[HALF_W-1] && (32'(field[POSITION_W-1:0]) < WIDTH)) begin
        mask[field[POSITION_W-1:0]] = ~mask[field[POSITION_W-1:0]];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (wr_en) begin
      stored <= wr_data;
    end
    if (rd_en) begin
      rd_data <= stored ^ mask;
    end
  end

endmodule
