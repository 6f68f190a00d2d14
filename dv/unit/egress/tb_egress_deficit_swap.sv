module tb_egress_deficit_swap;
  import gr_pkg::*;

  localparam gr_cfg_t CFG = gr_pkg::GR_CFG_R8;
  localparam int unsigned CLASSES = CFG.classes;
  localparam int unsigned OLD_QUANTUM = 100;
  localparam int unsigned NEW_QUANTUM = 1000;
  localparam int unsigned PACKET_BYTES = 600;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic                                              slot_phase;
  logic [CLASSES-1:0][gr_pkg::GR_EGRESS_QUANTUM_W-1:0] quantum;
  logic [CLASSES-1:0]                                refill_mask;
  logic [CLASSES-1:0]                                class_idle;
  logic [CLASSES-1:0]                                deficit_ok;
  logic [CLASSES-1:0]                                refill_ok;
  logic                                              start;
  logic                                              start_drr;
  logic [gr_pkg::gr_clog2(CLASSES)-1:0]              start_class;
  logic [gr_pkg::GR_LEN_W-1:0]                       start_bytes;

  gr_egress_deficit #(.CFG(CFG)) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .slot_phase   (slot_phase),
      .egress_quantum(quantum),
      .refill_mask  (refill_mask),
      .class_idle   (class_idle),
      .start        (start),
      .start_drr    (start_drr),
      .start_class  (start_class),
      .start_bytes  (start_bytes),
      .deficit_ok   (deficit_ok),
      .refill_ok    (refill_ok)
  );

  // SLOT PHASE
  // As in gr_egress, 0 in the first cycle after reset and then toggling.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) slot_phase <= 1'b0;
    else slot_phase <= !slot_phase;
  end

  int pass_count = 0;
  int fail_count = 0;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      pass_count++;
    end else begin
      fail_count++;
      $error("tb_egress_deficit_swap: %s", what);
    end
  endtask

  // One slot in which every class is refilled and class 0 is charged a packet. The quanta
  // change at the edge that starts the slot, as the active profile does at a swap.
  task automatic refill_slot(input int unsigned bytes_per_class, input bit charge);
    quantum     <= '{default: 16'(bytes_per_class)};
    refill_mask <= '1;
    @(posedge clk);
    start       <= charge;
    start_drr   <= charge;
    start_class <= '0;
    start_bytes <= gr_pkg::GR_LEN_W'(PACKET_BYTES);
    @(posedge clk);
    refill_mask <= '0;
    start       <= 1'b0;
    start_drr   <= 1'b0;
  endtask

  initial begin
    quantum     = '{default: 16'(OLD_QUANTUM)};
    refill_mask = '0;
    class_idle  = '0;
    start       = 1'b0;
    start_drr   = 1'b0;
    start_class = '0;
    start_bytes = '0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    while (slot_phase !== 1'b1) @(posedge clk);

    // OLD QUANTA
    // A packet larger than the old quantum leaves class 0 negative.
    refill_slot(OLD_QUANTUM, 1'b1);
    @(posedge clk);
    check(!deficit_ok[0], "a 600-byte packet on a 100-byte refill left the deficit not negative");
    @(posedge clk);

    // Clear the debt with quiet refills before the swap.
    repeat (8) begin
      refill_slot(OLD_QUANTUM, 1'b0);
    end
    check(deficit_ok == '1, "deficits not restored by refills of the old quantum");

    // SWAP SLOT
    // The refill of the slot that brings the new quanta must already give 1,000 bytes, so the
    // same packet leaves the deficit at 400.
    refill_slot(NEW_QUANTUM, 1'b1);
    @(posedge clk);
    check(deficit_ok[0], "the refill in the slot of the swap did not use the new quantum");
    check(u_dut.deficit_q[0] == $signed(NEW_QUANTUM - PACKET_BYTES),
          $sformatf("deficit of class 0 after the swap slot is %0d, expected %0d",
                    $signed(u_dut.deficit_q[0]), NEW_QUANTUM - PACKET_BYTES));
    for (int cls = 1; cls < CLASSES; cls++) begin
      check(u_dut.deficit_q[cls] == $signed(NEW_QUANTUM),
            $sformatf("deficit of class %0d after the swap slot is %0d, expected %0d", cls,
                      $signed(u_dut.deficit_q[cls]), NEW_QUANTUM));
    end

    repeat (4) @(posedge clk);
    $display("tb_egress_deficit_swap: %0d passed, %0d failed", pass_count, fail_count);
    if (fail_count != 0) $fatal(1, "tb_egress_deficit_swap: %0d checks failed", fail_count);
    $finish;
  end

  initial begin
    #100000;
    $fatal(1, "watchdog: the test did not finish");
  end
endmodule
