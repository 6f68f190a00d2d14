module gr_sched_room_prove;

  (* gclk *) reg clk;
  (* anyseq *) reg [1023:0] free;
  wire       started;
  wire       rules_met;
  wire [1:0] holds;
  wire       helpers_met;
  wire       link_rules_met;
  wire [2:0] link_holds;

  gr_sched_room_formal u_harness (
      .clk        (clk),
      .free       (free),
      .started    (started),
      .rules_met  (rules_met),
      .holds      (holds),
      .helpers_met(helpers_met),
      .link_rules_met(link_rules_met),
      .link_holds(link_holds)
  );

  always @* begin
    if (started) begin
      assume (rules_met);
      assert (holds[0]);
      assert (holds[1]);
      assert (helpers_met);
    end
  end

endmodule
