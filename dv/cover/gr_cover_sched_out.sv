// Cover points of one scheduler output: every input requesting it in every class at once.
module gr_cover_sched_out #(
    parameter int unsigned P = 8,
    parameter int unsigned C = 4
) (
    input logic                clk,
    input logic                rst_n,
    input logic [P-1:0][C-1:0] req_next
);

  c_all_inputs_all_classes :
  cover property (@(posedge clk) disable iff (!rst_n) &req_next);

endmodule
