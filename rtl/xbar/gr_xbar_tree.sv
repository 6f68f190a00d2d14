// Binary multiplexer tree over a beat type, built from 2:1 muxes.
module gr_xbar_tree #(
    parameter type T = logic,
    parameter int unsigned LEAVES = 8,
    localparam int unsigned SEL_W = gr_pkg::gr_clog2(LEAVES),
    localparam int unsigned WIDE = 1 << SEL_W
) (
    input  logic             clk,
    input  logic             rst_n,
    input  T                 leaves[LEAVES],
    input  logic [SEL_W-1:0] select,
    output T                 result
);

  // Heap order: node k feeds from 2k+1 and 2k+2, leaves sit at WIDE-1 and up.
  T node[2*WIDE-1];

  // LEAVES
  for (genvar leaf = 0; leaf < WIDE; leaf++) begin : g_leaf
    if (leaf < LEAVES) begin : g_used
      assign node[WIDE-1+leaf] = leaves[leaf];
    end else begin : g_pad
      assign node[WIDE-1+leaf] = '0;
    end
  end

  // MUX LEVELS
  // Level 0 is the root and takes the top select bit.
  for (genvar level = 0; level < SEL_W; level++) begin : g_level
    for (genvar k = 0; k < (1 << level); k++) begin : g_node
      localparam int unsigned INDEX = (1 << level) - 1 + k;
      assign node[INDEX] = select[SEL_W-1-level] ? node[2*INDEX+2] : node[2*INDEX+1];
    end
  end

  assign result = node[0];

  // ASSERTIONS
  // The clock and reset serve only these checks.
  a_result_named :
  assert property (@(posedge clk) disable iff (!rst_n)
    (32'(select) < LEAVES) |-> (result === leaves[select]))
  else $error("gr_xbar_tree: result is not the leaf the select names");

endmodule
