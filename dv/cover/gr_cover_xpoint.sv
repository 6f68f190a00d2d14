// Cover points of one scheduler crosspoint: a queue emptied under a later iteration's request.
module gr_cover_xpoint #(
    parameter int unsigned C  = 4,
    parameter int unsigned NE = 3
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic [ C-1:0]        req_loaded,  // request register
    input logic [ C-1:0]        req_spent,   // its VOQ emptied by the accepts of the load cycle
    input logic [NE-1:0][C-1:0] grant,
    input logic [NE-1:0]        grant_room,
    input logic [NE-1:0]        claim_ok
);

  // A grant with room whose claim fails found no unscheduled cell left, because the
  // claims of older engines took the last cells of the VOQ.
  logic [NE-1:0] empty_claim;

  always_comb begin
    for (int e = 0; e < NE; e++) begin
      empty_claim[e] = (grant[e] != '0) && grant_room[e] && !claim_ok[e];
    end
  end

  c_request_spent :
  cover property (@(posedge clk) disable iff (!rst_n) |(req_loaded & req_spent));
  c_grant_on_emptied_queue :
  cover property (@(posedge clk) disable iff (!rst_n) |empty_claim);

endmodule
