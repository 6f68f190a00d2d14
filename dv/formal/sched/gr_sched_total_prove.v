module gr_sched_total_prove;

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

  // The step relation of the counts and the booked sum are proved by the admission_step
  // and admission_sum tasks, and are assumed here for the cycle before the one checked.
  reg earlier_started = 1'b0;
  reg earlier_met;

  always @(posedge clk) begin
    earlier_started <= started;
    earlier_met     <= helpers_met && sum_met;
  end

  always @* begin
    if (started) begin
      assume (rules_met);
      assume (units_met);
      if (earlier_started) begin
        assume (earlier_met);
      end
      assert (holds[0]);
      assert (holds[1]);
      assert (holds[2]);
      assert (holds[3]);
    end
  end

endmodule
