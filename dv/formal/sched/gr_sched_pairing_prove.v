module gr_sched_pairing_prove;

  (* gclk *) reg clk;
  (* anyseq *) reg [1023:0] free;
  wire       started;
  wire       rules_met;
  wire [4:0] holds;
  wire [6:0] pairing;

  gr_sched_formal u_harness (
      .clk      (clk),
      .free     (free),
      .started  (started),
      .rules_met(rules_met),
      .holds    (holds),
      .pairing  (pairing)
  );

  always @* begin
    if (started) begin
      assert (holds[0]);
      assert (pairing[0]);
      assert (pairing[1]);
      assert (pairing[2]);
      assert (pairing[3]);
      assert (pairing[4]);
      assert (pairing[5]);
      assert (pairing[6]);
    end
  end

endmodule
