module gr_sched_prove;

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
      assume (rules_met);
      assert (holds[0]);
      assert (holds[1]);
      assert (holds[2]);
      assert (holds[3]);
      assert (holds[4]);
    end
  end

endmodule
