module gr_sched_slot_prove;

  (* gclk *) reg clk;
  (* anyseq *) reg [1023:0] free;
  (* anyconst *) reg [1:0] watch_in;
  (* anyconst *) reg [1:0] watch_out;
  (* anyconst *) reg watch_vc;
  wire started;
  wire rules_met;
  wire units_met;
  wire link_units_met;
  wire slot_rules_met;
  wire link_holds;
  wire slot_holds;

  gr_sched_slot_formal u_harness (
      .clk           (clk),
      .free          (free),
      .watch_in      (watch_in),
      .watch_out     (watch_out),
      .watch_vc      (watch_vc),
      .started       (started),
      .rules_met     (rules_met),
      .units_met     (units_met),
      .link_units_met(link_units_met),
      .slot_rules_met(slot_rules_met),
      .link_holds    (link_holds),
      .slot_holds    (slot_holds)
  );

  always @* begin
    if (started) begin
      assume (rules_met);
      assume (units_met);
      assume (link_units_met);
      assume (slot_rules_met);
      assume (link_holds);
      assert (slot_holds);
    end
  end

endmodule
