// Prover top of a formal check: free inputs, and the trigger must stay low.
module gr_equiv_check;

  (* gclk *) reg clk;
  (* anyseq *) reg rst_n;
  (* anyseq *) reg [4095:0] stimulus;
  wire trigger;

  `MITER u_miter (
      .clk     (clk),
      .rst_n   (rst_n),
      .stimulus(stimulus),
      .trigger (trigger)
  );

  always @* begin
    assert (!trigger);
  end

endmodule
