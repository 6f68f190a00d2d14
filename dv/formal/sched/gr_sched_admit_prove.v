module gr_sched_admit_prove;

  (* gclk *) reg clk;
  (* anyseq *) reg [1023:0] free;
  wire started;
  wire rules_met;
  wire holds;

  gr_sched_admit_formal u_harness (
      .clk      (clk),
      .free     (free),
      .started  (started),
      .rules_met(rules_met),
      .holds    (holds)
  );

  always @* begin
    if (started) begin
      assume (rules_met);
      assert (holds);
    end
  end

endmodule
