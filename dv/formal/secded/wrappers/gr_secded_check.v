// Prover top of the SECDED proof: reset first, then free reset and stimulus, and the trigger must stay low.
module gr_secded_check;

  (* gclk *) reg clk;
  (* anyseq *) reg rst_n;
  (* anyseq *) reg [4095:0] stimulus;
  wire trigger;

  gr_secded_miter u_miter (
      .clk     (clk),
      .rst_n   (rst_n),
      .stimulus(stimulus),
      .trigger (trigger)
  );

  initial assume (!rst_n);

  always @* begin
    assert (!trigger);
  end

endmodule
