// Grant pointer checker of one scheduler output: first-iteration accepts ahead of an input.
module gr_sched_grant_check #(
    parameter  int unsigned P   = 4,
    parameter  int unsigned C   = 2,
    parameter  int unsigned NE  = 3,
    localparam int unsigned PW  = (P <= 1) ? 1 : $clog2(P),
    localparam int unsigned CLW = (C <= 1) ? 1 : $clog2(C)
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          accept_cycle,
    input  logic [NE-1:0]                 engine_first,
    input  logic [NE-1:0]                 engine_first_last,  // of the slot being accepted
    input  logic [NE-1:0][  C-1:0][P-1:0] eligible,
    input  logic [NE-1:0][  P-1:0]        grant,              // the grant being accepted
    input  logic [NE-1:0][CLW-1:0]        grant_class,
    input  logic [NE-1:0][  P-1:0]        accept,             // registered at the rows
    output logic [ C-1:0][  P-1:0]        watched,
    output logic [ C-1:0][  P-1:0][ PW:0] passed,             // first-iteration accepts of others
    output logic                          holds
);

  // ACCEPTS AHEAD OF AN INPUT
  // While input i is eligible for the first-iteration engine in class c, fewer than P
  // first-iteration accepts of class c at this output go to other inputs before one goes
  // to i. The count restarts when such an accept finds i not eligible in its grant cycle.
  // The rows register their accepts, so the accepts of a slot arrive in the grant cycle of
  // the next one, beside the eligibility of that slot's grant.
  logic [C-1:0][P-1:0]       watch_q;
  logic [C-1:0][P-1:0][PW:0] passed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_q <= '0;
    end else if (!accept_cycle) begin
      watch_q <= '0;
      for (int e = 0; e < NE; e++) begin
        if (engine_first[e]) begin
          watch_q <= eligible[e];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      passed_q <= '0;
    end else if (!accept_cycle) begin
      for (int e = 0; e < NE; e++) begin
        if (engine_first_last[e] && ((grant[e] & accept[e]) != '0)) begin
          for (int c = 0; c < C; c++) begin
            for (int in = 0; in < P; in++) begin
              if (grant_class[e] == CLW'(c)) begin
                if (grant[e][in] || !watch_q[c][in]) begin
                  passed_q[c][in] <= '0;
                end else if (passed_q[c][in] != '1) begin
                  passed_q[c][in] <= passed_q[c][in] + 1'b1;
                end
              end
            end
          end
        end
      end
    end
  end

  logic [C-1:0][P-1:0] in_limit;

  always_comb begin
    for (int c = 0; c < C; c++) begin
      for (int in = 0; in < P; in++) begin
        in_limit[c][in] = int'(passed_q[c][in]) < P;
      end
    end
  end

  // The proof reads these, because its front end takes no implication.
  assign watched = watch_q;
  assign passed  = passed_q;
  assign holds   = &in_limit;

  // ASSERTIONS
  for (genvar c = 0; c < C; c++) begin : g_assert
    for (genvar in = 0; in < P; in++) begin : g_input
      a_accepts_ahead_within :
      assert property (@(posedge clk) !rst_n || in_limit[c][in])
      else $error("gr_sched_grant_check: input %0d passed over %0d times in class %0d", in, P, c);
    end
  end

endmodule
