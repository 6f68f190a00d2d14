// Drop counters, port status and the interrupt register of the register file.
module gr_csr_events #(
    parameter gr_pkg::gr_cfg_t CFG = gr_pkg::GR_CFG_FULL,
    parameter type drop_t = logic,
    localparam int unsigned P = CFG.ports,
    localparam int unsigned VCS = gr_pkg::gr_vcs(CFG),
    localparam int unsigned INDEX_W = gr_pkg::GR_TABLE_INDEX_W
) (
    input  logic                         clk,
    // The assertions' disable iff reads rst_n, which lint counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                         rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  drop_t [      P-1:0]          drop,
    input  drop_t [      P-1:0]          ib_drop,
    input  drop_t [      P-1:0]          ob_drop,
    input  drop_t [      P-1:0]          eg_drop,
    input  logic  [      P-1:0]          port_ready,
    input  logic  [      P-1:0]          ib_fenced,
    input  logic  [      P-1:0]          ib_fence_raised,
    input  logic  [      P-1:0][VCS-1:0] ob_fence,
    input  logic  [      P-1:0]          disable_busy,
    input  logic  [      P-1:0]          disable_flushed,
    input  logic                         disable_done,
    input  logic                         ecc_corr,
    input  logic                         ecc_uncorr,
    input  logic                         enable_write,     // IRQ_ENABLE write, merged data
    /* verilator lint_off UNUSEDSIGNAL */
    // Register bits above the interrupt bits are reserved.
    input  logic  [       31:0]          enable_data,
    input  logic  [       31:0]          status_clear,     // IRQ_STATUS bits written with 1
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic  [INDEX_W-1:0]          read_index,
    output logic  [       31:0]          irq_status,
    output logic  [       31:0]          irq_enable,
    output logic  [       31:0]          drop_word,        // DROP_COUNT[read_index]
    output logic  [       31:0]          port_word,        // PORT_STATUS[read_index]
    output logic                         irq
);

  import gr_pkg::*;

  // SIZES
  localparam int unsigned CAUSES = GR_DROP_CAUSES;
  localparam int unsigned DROP_SOURCES = 4;  // ingress, ibuf, obuf, egress

  // INTERRUPT BITS
  localparam int unsigned IRQ_W = 20;
  localparam int unsigned IRQ_ECC_CORR = 16;
  localparam int unsigned IRQ_ECC_UNCORR = 17;
  localparam int unsigned IRQ_FENCE = 18;
  localparam int unsigned IRQ_DISABLE = 19;
  localparam logic [IRQ_W-1:0] IRQ_MASK = IRQ_W'((1 << CAUSES) - 1) | IRQ_W'(32'hF_0000);

  // PORT STATUS
  // The ready bit copies port_ready. A bit rebuilt from the enable would run a cycle ahead of
  // it, because the enable reaches the ingress through a register of the statistics unit.
  logic [P-1:0]          port_ready_q;
  logic [P-1:0]          port_busy_q;
  logic [P-1:0]          port_flushed_q;
  logic [P-1:0]          ib_fenced_q;
  logic [P-1:0][VCS-1:0] ob_fence_q;
  logic [P-1:0]          fence_rise_q;
  logic                  fence_event;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_ready_q   <= '0;
      port_busy_q    <= '0;
      port_flushed_q <= '0;
      ib_fenced_q    <= '0;
      ob_fence_q     <= '0;
      fence_rise_q   <= '0;
    end else begin
      port_ready_q   <= port_ready;
      port_busy_q    <= disable_busy;
      port_flushed_q <= disable_flushed;
      ib_fenced_q    <= ib_fenced;
      ob_fence_q     <= ob_fence;
      for (int port = 0; port < P; port++) begin
        fence_rise_q[port] <= ib_fence_raised[port] ||
            ((ob_fence[port] & ~ob_fence_q[port]) != '0);
      end
    end
  end

  assign fence_event = (fence_rise_q != '0);

  always_comb begin
    port_word = '0;
    for (int port = 0; port < P; port++) begin
      if (read_index == INDEX_W'(port)) begin
        port_word[0]       = port_ready_q[port];
        port_word[1]       = port_busy_q[port];
        port_word[2]       = port_flushed_q[port];
        port_word[3]       = ib_fenced_q[port];
        port_word[16+:VCS] = ob_fence_q[port];
      end
    end
  end

  // DROP COUNTERS
  drop_t [DROP_SOURCES*P-1:0]       drop_records;
  logic  [        CAUSES-1:0]       cause_seen;
  logic  [        CAUSES-1:0][31:0] drop_count;

  assign drop_records = {eg_drop, ob_drop, ib_drop, drop};

  gr_csr_drop #(
      .CFG    (CFG),
      .drop_t (drop_t),
      .RECORDS(DROP_SOURCES * P)
  ) u_drop (
      .clk       (clk),
      .rst_n     (rst_n),
      .drop      (drop_records),
      .cause_seen(cause_seen),
      .count     (drop_count)
  );

  always_comb begin
    drop_word = '0;
    for (int cause = 0; cause < CAUSES; cause++) begin
      if (read_index == INDEX_W'(cause)) begin
        drop_word = drop_count[cause];
      end
    end
  end

  // INTERRUPT
  // A new event wins over a clear of the same bit in the same cycle.
  logic             ecc_corr_q;
  logic             ecc_uncorr_q;
  logic             disable_done_q;
  logic [IRQ_W-1:0] irq_event;
  logic [IRQ_W-1:0] irq_status_q;
  logic [IRQ_W-1:0] irq_enable_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ecc_corr_q     <= 1'b0;
      ecc_uncorr_q   <= 1'b0;
      disable_done_q <= 1'b0;
    end else begin
      ecc_corr_q     <= ecc_corr;
      ecc_uncorr_q   <= ecc_uncorr;
      disable_done_q <= disable_done;
    end
  end

  always_comb begin
    irq_event                 = '0;
    irq_event[CAUSES-1:0]     = cause_seen;
    irq_event[IRQ_ECC_CORR]   = ecc_corr_q;
    irq_event[IRQ_ECC_UNCORR] = ecc_uncorr_q;
    irq_event[IRQ_FENCE]      = fence_event;
    irq_event[IRQ_DISABLE]    = disable_done_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
    end else begin
      irq_status_q <= (irq_status_q & ~status_clear[IRQ_W-1:0]) | irq_event;
      if (enable_write) begin
        irq_enable_q <= enable_data[IRQ_W-1:0] & IRQ_MASK;
      end
    end
  end

  assign irq_status = 32'(irq_status_q);
  assign irq_enable = 32'(irq_enable_q);
  assign irq        = |(irq_status_q & irq_enable_q);

  // ASSERTIONS
  a_irq_status_mask :
  assert property (@(posedge clk) disable iff (!rst_n) (irq_status_q & ~IRQ_MASK) == '0)
  else $error("gr_csr_events: IRQ_STATUS bit set outside the defined causes");

  a_irq_event_kept :
  assert property (@(posedge clk) disable iff (!rst_n) irq_event != '0 |=> (irq_status_q & $past(
      irq_event
  )) == $past(
      irq_event
  ))
  else $error("gr_csr_events: interrupt event lost");

  a_events_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {enable_write, status_clear, disable_done, ecc_corr, ecc_uncorr}
  ))
  else $error("gr_csr_events: unknown control input");

endmodule
