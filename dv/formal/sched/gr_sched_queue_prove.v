module gr_sched_queue_prove;

  (* gclk *) reg clk;
  (* anyseq *) reg [1023:0] free;
  (* anyconst *) reg [1:0] watch_out;
  wire       started;
  wire       rules_met;
  wire [7:0] holds;
  wire       pend_holds;

  gr_sched_queue_formal u_harness (
      .clk      (clk),
      .free     (free),
      .watch_out(watch_out),
      .started  (started),
      .rules_met(rules_met),
      .holds    (holds),
      .pend_holds(pend_holds)
  );

  always @* begin
    if (started) begin
      assume (rules_met);
      assert (holds[0]);
      assert (holds[1]);
      assert (holds[2]);
      assert (holds[3]);
      assert (holds[4]);
      assert (holds[5]);
      assert (holds[6]);
    end
  end

endmodule
