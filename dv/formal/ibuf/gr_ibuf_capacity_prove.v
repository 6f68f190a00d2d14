module gr_ibuf_capacity_prove;

  (* gclk *) reg clk;
  (* anyseq *) reg [1023:0] free;
  wire       started;
  wire       rules_met;
  wire [14:0] holds;

  gr_ibuf_capacity_formal u_harness (
      .clk      (clk),
      .free     (free),
      .started  (started),
      .rules_met(rules_met),
      .holds    (holds),
      .rules    ()
  );

  always @* begin
    if (started) begin
      assume (rules_met);
`ifdef POOL
      assert (holds[3]);
      assert (holds[4]);
      assert (holds[6]);
      assert (holds[13]);
`else
      assert (holds[0]);
      assert (holds[1]);
      assert (holds[2]);
      assert (holds[5]);
      assert (holds[7]);
`ifndef BOUNDED
      assert (holds[8]);
      assert (holds[9]);
      assert (holds[10]);
      assert (holds[11]);
      assert (holds[12]);
      assert (holds[14]);
`endif
`endif
    end
  end

endmodule
