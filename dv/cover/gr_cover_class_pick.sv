// Cover points of one output's class choice: strict and deficit round robin turns.
module gr_cover_class_pick #(
    parameter int unsigned C   = 4,
    parameter int unsigned CLW = 2,
    parameter int unsigned NW  = 2
) (
    input logic           clk,
    input logic           rst_n,
    input logic [  C-1:0] strict,
    input logic [CLW-1:0] accept_class,
    input logic [ NW-1:0] accept_count
);

  c_strict_turn :
  cover property (@(posedge clk) disable iff (!rst_n) (accept_count != '0) && strict[accept_class]);
  c_drr_turn :
  cover property (@(posedge clk) disable iff (!rst_n)
      (accept_count != '0) && !strict[accept_class]);

endmodule
