// Byte deficits of the egress classes for deficit round robin.
module gr_egress_deficit #(
    parameter gr_pkg::gr_cfg_t CFG = gr_pkg::GR_CFG_FULL,
    localparam int unsigned CLASSES = CFG.classes,
    localparam int unsigned CLASS_INDEX_W = gr_pkg::gr_clog2(CLASSES),
    localparam int unsigned QUANTUM_W = gr_pkg::GR_EGRESS_QUANTUM_W,
    localparam int unsigned LEN_W = gr_pkg::GR_LEN_W
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    slot_phase,
    input  logic [      CLASSES-1:0][QUANTUM_W-1:0] egress_quantum,
    input  logic [      CLASSES-1:0]                refill_mask,
    input  logic [      CLASSES-1:0]                class_idle,
    input  logic                                    start,
    input  logic                                    start_drr,
    input  logic [CLASS_INDEX_W-1:0]                start_class,
    input  logic [        LEN_W-1:0]                start_bytes,
    output logic [      CLASSES-1:0]                deficit_ok,
    output logic [      CLASSES-1:0]                refill_ok
);

  localparam int unsigned DEFICIT_W = QUANTUM_W + 3;  // signed bytes, two quanta
  localparam int unsigned MAX_BYTES = gr_pkg::gr_max_pkt_bytes(CFG);
  localparam int unsigned QUANTUM_MAX = (1 << QUANTUM_W) - 1;

  typedef logic signed [DEFICIT_W-1:0] deficit_t;

  // QUANTA
  // Taken straight from the active profile and not registered, so the refill of the slot that
  // a swap starts already uses the new quanta. A zero quantum counts as one byte.
  deficit_t [CLASSES-1:0] quantum;
  deficit_t [CLASSES-1:0] double_quantum;

  always_comb begin
    for (int cls = 0; cls < CLASSES; cls++) begin
      logic [QUANTUM_W-1:0] bytes;
      bytes = {egress_quantum[cls][QUANTUM_W-1:1],
               egress_quantum[cls][0] | (egress_quantum[cls] == '0)};
      quantum[cls]        = deficit_t'({1'b0, bytes});
      double_quantum[cls] = deficit_t'({1'b0, bytes, 1'b0});
    end
  end

  // DEFICITS
  // A class may be picked while its deficit is not negative and pays the packet's bytes
  // at its start, so the deficit can go below zero by up to one packet. When no eligible
  // class is left with a deficit, every class gets its quantum, capped at one quantum so
  // a class that cannot send does not bank rounds. A class with no head at all is cleared.
  deficit_t [CLASSES-1:0] deficit_q;
  logic     [CLASSES-1:0] deficit_ok_q;
  logic     [CLASSES-1:0] refill_ok_q;

  // The refilled deficit and both deficits plus a quantum are registered in the first
  // cycle of a slot, while the deficits hold still, so the second cycle only subtracts the
  // packet and compares.
  deficit_t [CLASSES-1:0] topped_q;
  deficit_t [CLASSES-1:0] topped_plus_q;
  deficit_t [CLASSES-1:0] deficit_plus_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      topped_q       <= '0;
      topped_plus_q  <= '0;
      deficit_plus_q <= '0;
    end else begin
      for (int cls = 0; cls < CLASSES; cls++) begin
        topped_q[cls] <= (deficit_q[cls] > 0) ? quantum[cls] : deficit_q[cls] + quantum[cls];
        topped_plus_q[cls] <= (deficit_q[cls] > 0) ? double_quantum[cls] :
            deficit_q[cls] + double_quantum[cls];
        deficit_plus_q[cls] <= deficit_q[cls] + quantum[cls];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      deficit_q    <= '0;
      deficit_ok_q <= '1;
      refill_ok_q  <= '1;
    end else if (slot_phase) begin
      for (int cls = 0; cls < CLASSES; cls++) begin
        logic     take_topped;
        logic     take_deficit;
        deficit_t base;
        deficit_t base_plus;
        deficit_t charge;
        // The clear of an idle class is folded into the base select, which starts at flops,
        // and not placed after the subtract, so the charge path is no longer. An idle class
        // is never charged in the same slot.
        take_topped = refill_mask[cls] && !class_idle[cls];
        take_deficit = !refill_mask[cls] && !class_idle[cls];
        base = ({DEFICIT_W{take_topped}} & topped_q[cls]) |
            ({DEFICIT_W{take_deficit}} & deficit_q[cls]);
        base_plus = ({DEFICIT_W{take_topped}} & topped_plus_q[cls]) |
            ({DEFICIT_W{take_deficit}} & deficit_plus_q[cls]);
        charge = (start && start_drr && (start_class == CLASS_INDEX_W'(cls))) ?
            deficit_t'({1'b0, start_bytes}) : '0;
        deficit_q[cls]    <= base - charge;
        deficit_ok_q[cls] <= (base >= charge);
        refill_ok_q[cls]  <= (base_plus >= charge);
      end
    end
  end

  assign deficit_ok = deficit_ok_q;
  assign refill_ok  = refill_ok_q;

  // ASSERTIONS
  a_start_in_phase :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> slot_phase)
  else $error("gr_egress_deficit: packet charged outside the second cycle of a slot");

  a_charge_size :
  assert property (@(posedge clk) disable iff (!rst_n)
    start && start_drr |-> (start_bytes != '0) && (32'(start_bytes) <= MAX_BYTES))
  else $error("gr_egress_deficit: charge of an empty or oversized packet");

  // A class is charged from a deficit or refill that is not negative, so with
  // fixed quanta it stays within one packet below zero. A quantum lowered under
  // traffic can leave a refilled deficit up to one old quantum short, hence the
  // wider floor.
  for (genvar cls = 0; cls < CLASSES; cls++) begin : g_class_checks
    a_deficit_ceiling :
    assert property (@(posedge clk) disable iff (!rst_n) deficit_q[cls] <= deficit_t'(QUANTUM_MAX))
    else $error("gr_egress_deficit: deficit of class %0d above one quantum", cls);

    a_deficit_floor :
    assert property (@(posedge clk) disable iff (!rst_n)
      deficit_q[cls] >= -deficit_t'(MAX_BYTES + QUANTUM_MAX))
    else $error("gr_egress_deficit: deficit of class %0d below its floor", cls);

    a_idle_no_charge :
    assert property (@(posedge clk) disable iff (!rst_n)
      start && start_drr && (start_class == CLASS_INDEX_W'(cls)) |-> !class_idle[cls])
    else $error("gr_egress_deficit: class %0d charged while it has no head", cls);

    a_idle_cleared :
    assert property (@(posedge clk) disable iff (!rst_n)
      slot_phase && class_idle[cls] |=> (deficit_q[cls] == '0) && refill_ok_q[cls])
    else $error("gr_egress_deficit: deficit of idle class %0d not cleared", cls);

    a_ok_sign :
    assert property (@(posedge clk) disable iff (!rst_n) deficit_ok_q[cls] == (deficit_q[cls] >= 0))
    else $error("gr_egress_deficit: deficit flag of class %0d disagrees with its sign", cls);
  end

endmodule
