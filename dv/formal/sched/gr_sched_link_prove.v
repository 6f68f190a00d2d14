module gr_sched_link_prove;

  (* gclk *) reg clk;
  (* anyseq *) reg [1023:0] free;
  wire       started;
  wire       rules_met;
  wire [1:0] holds;
  wire       helpers_met;
  wire       link_rules_met;
  wire [2:0] link_holds;
  reg        earlier_started = 1'b0;
  reg        earlier_met;

  gr_sched_room_formal u_harness (
      .clk           (clk),
      .free          (free),
      .started       (started),
      .rules_met     (rules_met),
      .holds         (holds),
      .helpers_met   (helpers_met),
      .link_rules_met(link_rules_met),
      .link_holds    (link_holds)
  );

  // The admission bounds and the count equality are proved by the column and counts
  // tasks, and are assumed here for the cycles before the one checked.
  always @(posedge clk) begin
    earlier_started <= started;
    earlier_met     <= holds[0] && holds[1] && link_holds[1];
  end

  always @* begin
    if (started) begin
      assume (rules_met);
      assume (link_rules_met);
      if (earlier_started) begin
        assume (earlier_met);
      end
      assert (link_holds[0]);
      assert (link_holds[2]);
      assert (helpers_met);
    end
  end

endmodule
