// Crossbar mux tree with a narrow beat, for equivalence runs at each radix.
module gr_equiv_xbar_tree #(
    parameter  int unsigned LEAVES = 8,
    localparam int unsigned SEL_W  = gr_pkg::gr_clog2(LEAVES)
) (
    input  logic [      7:0] leaves[LEAVES],
    input  logic [SEL_W-1:0] select,
    output logic [      7:0] result
);

  gr_xbar_tree #(
      .T     (logic [7:0]),
      .LEAVES(LEAVES)
  ) u_tree (
      .leaves(leaves),
      .select(select),
      .result(result)
  );

endmodule
