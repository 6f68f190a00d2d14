module gr_sched_accept_prove;

  (* gclk *) reg clk;
  (* anyseq *) reg [1023:0] free;
  wire       started;
  wire       rules_met;
  wire [1:0] holds;
  wire       accept_met;

  gr_sched_accept_formal u_harness (
      .clk      (clk),
      .free     (free),
      .started  (started),
      .rules_met(rules_met),
      .holds    (holds),
      .accept_met(accept_met)
  );

  always @* begin
    if (started) begin
      assume (rules_met);
      assert (holds[0]);
      assert (holds[1]);
      assert (accept_met);
    end
  end

endmodule
