module gr_sched_total_step_prove;

  (* gclk *) reg clk;
  (* anyseq *) reg [1023:0] free;
  wire       started;
  wire       rules_met;
  wire       units_met;
  wire [3:0] holds;
  wire       helpers_met;
  wire       quiet_met;
  wire       sum_met;
  wire       booked_met;
  wire       pending_met;
  wire       link_units_met;
  wire       link_holds;

  gr_sched_total_formal u_harness (
      .clk        (clk),
      .free       (free),
      .started    (started),
      .rules_met  (rules_met),
      .units_met  (units_met),
      .holds      (holds),
      .helpers_met(helpers_met),
      .quiet_met(quiet_met),
      .sum_met(sum_met),
      .booked_met(booked_met),
      .pending_met(pending_met),
      .link_units_met(link_units_met),
      .link_holds(link_holds)
  );

  always @* begin
    if (started) begin
      assume (rules_met);
      assume (units_met);
      assert (helpers_met);
    end
  end

endmodule
