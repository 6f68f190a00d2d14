// Cover points of one output's admission: a VC that fills in the slot its first cell is granted.
module gr_cover_admit #(
    parameter int unsigned V     = 12,
    parameter int unsigned NE    = 3,
    parameter int unsigned VIW   = 4,
    parameter int unsigned RANKS = 6
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic [NE-1:0]            reserve_valid,
    input logic [NE-1:0][  VIW-1:0] reserve_vc,
    input logic [RANKS-1:0][ V-1:0] room  // rank by VC, as the admission drives it
);

  logic [V-1:0] reserved;

  always_comb begin
    reserved = '0;
    for (int e = 0; e < NE; e++) begin
      for (int v = 0; v < V; v++) begin
        if (reserve_valid[e] && (reserve_vc[e] == VIW'(v))) begin
          reserved[v] = 1'b1;
        end
      end
    end
  end

  // The reserve reaches the registered room two cycles later.
  for (genvar v = 0; v < V; v++) begin : g_vc
    c_vc_fills_on_grant :
    cover property (@(posedge clk) disable iff (!rst_n) reserved[v] && room[0][v] ##2 !room[0][v]);
  end

endmodule
