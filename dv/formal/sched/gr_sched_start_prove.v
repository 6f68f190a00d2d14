module gr_sched_start_prove;

  (* gclk *) reg clk;
  (* anyseq *) reg [1023:0] free;
  wire       started;
  wire       rules_met;
  wire [3:0] holds;
  wire       helpers_met;
  wire       vc_holds;

  gr_sched_start_formal u_harness (
      .clk      (clk),
      .free     (free),
      .started  (started),
      .rules_met(rules_met),
      .holds    (holds),
      .helpers_met(helpers_met),
      .vc_holds(vc_holds)
  );

  always @* begin
    if (started) begin
      assume (rules_met);
      assert (holds[0]);
      assert (holds[1]);
      assert (holds[2]);
      assert (holds[3]);
      assert (helpers_met);
    end
  end

endmodule
