// Accept pointer checker of one scheduler row: refusals of one output's grant in a row.
module gr_sched_accept_check #(
    parameter  int unsigned P  = 4,
    parameter  int unsigned C  = 2,
    parameter  int unsigned NE = 3,
    localparam int unsigned PW = (P <= 1) ? 1 : $clog2(P)
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        accept_cycle,
    input  logic [NE-1:0]               engine_first,
    input  logic [ C-1:0]               class_strict,
    input  logic [NE-1:0][P-1:0][C-1:0] grant,
    input  logic [NE-1:0][P-1:0]        claim_ok,
    input  logic [NE-1:0][P-1:0]        accept,
    output logic [ P-1:0][ PW:0]        refused,       // first-iteration refusals per output
    output logic                        holds
);

  // REFUSALS PER OUTPUT
  // While no strict-class grant reaches the input, an output whose first-iteration grant
  // is a valid candidate in P slots in a row is accepted in one of them. The count
  // restarts on an accept of the output, on a first-iteration slot without its candidate
  // grant, and on any strict candidate. Slots without a first-iteration engine leave it.
  logic [P-1:0][PW:0] refused_q;
  logic [P-1:0]       candidate;
  logic [P-1:0]       taken;
  logic               strict_seen;
  logic               first_slot;

  always_comb begin
    candidate   = '0;
    taken       = '0;
    strict_seen = 1'b0;
    first_slot  = 1'b0;
    for (int e = 0; e < NE; e++) begin
      if (engine_first[e]) begin
        first_slot = accept_cycle;
        for (int out = 0; out < P; out++) begin
          candidate[out] = (grant[e][out] != '0) && claim_ok[e][out];
          taken[out] = accept[e][out];
          strict_seen = strict_seen || (candidate[out] && ((grant[e][out] & class_strict) != '0));
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refused_q <= '0;
    end else if (first_slot) begin
      for (int out = 0; out < P; out++) begin
        if (strict_seen || !candidate[out] || taken[out]) begin
          refused_q[out] <= '0;
        end else if (refused_q[out] != '1) begin
          refused_q[out] <= refused_q[out] + 1'b1;
        end
      end
    end
  end

  logic [P-1:0] in_limit;

  always_comb begin
    for (int out = 0; out < P; out++) begin
      in_limit[out] = int'(refused_q[out]) < P;
    end
  end

  // The proof reads these, because its front end takes no implication.
  assign refused = refused_q;
  assign holds   = &in_limit;

  // ASSERTIONS
  for (genvar out = 0; out < P; out++) begin : g_assert
    a_refusals_within :
    assert property (@(posedge clk) !rst_n || in_limit[out])
    else $error("gr_sched_accept_check: output %0d refused in %0d first-iteration slots", out, P);
  end

endmodule
