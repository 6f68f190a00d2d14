// Fixed-latency register pipe; stage contents reset to zero.
module gr_delay #(
    parameter type T = logic,
    parameter int unsigned STAGES = 1
) (
    input  logic clk,
    input  logic rst_n,
    input  T     in,
    output T     out
);

  if (STAGES == 0) begin : g_wire
    assign out = in;
  end else begin : g_pipe
    T stage_q[STAGES];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        for (int i = 0; i < STAGES; i++) begin
          stage_q[i] <= '0;
        end
      end else begin
        stage_q[0] <= in;
        for (int i = 1; i < STAGES; i++) begin
          stage_q[i] <= stage_q[i-1];
        end
      end
    end

    assign out = stage_q[STAGES-1];
  end

endmodule
