// Class arbitration checker of one output: other classes' turns between two accepts of a class.
module gr_sched_class_check #(
    parameter  int unsigned C       = 4,
    parameter  int unsigned NE      = 3,
    localparam int unsigned CLW     = (C <= 1) ? 1 : $clog2(C),
    localparam int unsigned QW      = gr_pkg::GR_SCHED_QUANTUM_W,
    localparam int unsigned NW      = $clog2(NE + 1),
    localparam int unsigned COUNT_W = QW + $clog2(C) + 1
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic [  C-1:0]              summary,
    input  logic [  C-1:0]              strict,
    input  logic [  C-1:0][     QW-1:0] quantum,
    input  logic [CLW-1:0]              accept_class,
    input  logic [ NW-1:0]              accept_count,
    input  logic                        accept_first,
    output logic [  C-1:0][COUNT_W-1:0] others,        // first-iteration accepts of others
    output logic                        holds
);

  // OTHER CLASSES BETWEEN TWO OF ONE
  // While class c requests, no class is strict and the quanta hold, at most S_c (the sum of
  // the other classes' quanta, 0 read as 1) first-iteration accepts of other classes come
  // between two of class c. The count restarts whenever one of these conditions lapses.
  logic [C-1:0][     QW-1:0] quantum_q;
  logic [C-1:0][COUNT_W-1:0] others_q;
  logic [C-1:0][COUNT_W-1:0] limit;
  logic [C-1:0]              in_limit;
  logic                      steady;

  always_ff @(posedge clk) begin
    quantum_q <= quantum;
  end

  assign steady = (strict == '0) && (quantum == quantum_q);

  always_comb begin
    for (int c = 0; c < C; c++) begin
      limit[c] = '0;
      for (int k = 0; k < C; k++) begin
        if (k != c) begin
          limit[c] = limit[c] + ((quantum[k] == '0) ? COUNT_W'(1) : COUNT_W'(quantum[k]));
        end
      end
      in_limit[c] = others_q[c] <= limit[c];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      others_q <= '0;
    end else begin
      for (int c = 0; c < C; c++) begin
        if (!summary[c] || !steady) begin
          others_q[c] <= '0;
        end else if (accept_first && (accept_count != '0)) begin
          if (accept_class == CLW'(c)) begin
            others_q[c] <= '0;
          end else if (others_q[c] != '1) begin
            others_q[c] <= others_q[c] + 1'b1;
          end
        end
      end
    end
  end

  // The proof reads these, because its front end takes no implication.
  assign others = others_q;
  assign holds  = &in_limit;

  // ASSERTIONS
  for (genvar c = 0; c < C; c++) begin : g_assert
    a_other_classes_within :
    assert property (@(posedge clk) !rst_n || in_limit[c])
    else $error("gr_sched_class_check: class %0d waited past the other classes' quanta", c);
  end

endmodule
