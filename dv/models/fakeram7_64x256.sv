// Simulation model of the fakeram7_64x256 single-port macro.
module fakeram7_64x256 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  5:0] addr_in,
    input  logic [255:0] wd_in,
    output logic [255:0] rd_out
);

  // Reads X until written. The output is only defined in the cycle after a
  // read: a write or an idle cycle leaves X on it.
  logic [255:0] mem[64];

  always_ff @(posedge clk) begin
    rd_out <= 'x;
    if ($isunknown(ce_in) || (ce_in && $isunknown({we_in, addr_in}))) begin
      for (int word = 0; word < 64; word++) begin
        mem[word] <= 'x;
      end
    end else if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end else if (ce_in) begin
      rd_out <= mem[addr_in];
    end
  end

endmodule
