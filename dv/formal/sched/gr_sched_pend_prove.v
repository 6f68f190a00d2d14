module gr_sched_pend_prove;

  (* gclk *) reg clk;
  (* anyseq *) reg [1023:0] free;
  (* anyconst *) reg [1:0] watch_out;
  wire       started;
  wire       rules_met;
  wire [7:0] holds;
  wire       pend_holds;
  reg        earlier_started = 1'b0;
  reg        earlier_met;

  gr_sched_queue_formal u_harness (
      .clk      (clk),
      .free     (free),
      .watch_out(watch_out),
      .started  (started),
      .rules_met(rules_met),
      .holds    (holds),
      .pend_holds(pend_holds)
  );

  // The queue helpers are proved by the queues task and are assumed here for the cycle
  // before the one checked.
  always @(posedge clk) begin
    earlier_started <= started;
    earlier_met     <= &holds[6:0];
  end

  always @* begin
    if (started) begin
      assume (rules_met);
      if (earlier_started) begin
        assume (earlier_met);
      end
      assert (pend_holds);
    end
  end

endmodule
