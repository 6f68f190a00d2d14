// Per-cause drop counters summed over every port's drop records.
module gr_csr_drop #(
    parameter gr_pkg::gr_cfg_t CFG = gr_pkg::GR_CFG_FULL,
    parameter type drop_t = logic,
    localparam int unsigned P = CFG.ports,
    localparam int unsigned CAUSES = gr_pkg::GR_DROP_CAUSES
) (
    input  logic                     clk,
    // The assertions' disable iff reads rst_n, which lint counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                     rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  drop_t [     P-1:0]       drop,
    output logic  [CAUSES-1:0]       cause_seen,  // causes counted this cycle
    output logic  [CAUSES-1:0][31:0] count
);

  // SIZES
  // Records are summed in groups of eight ports, then the group sums are added, so no
  // stage has more than a small adder tree ahead of the 32-bit accumulate.
  localparam int unsigned GROUP_PORTS = 8;
  localparam int unsigned GROUPS = (P + GROUP_PORTS - 1) / GROUP_PORTS;
  localparam int unsigned PART_W = $clog2(GROUP_PORTS + 1);
  localparam int unsigned TOTAL_W = $clog2(P + 1);

  // INPUT REGISTER
  drop_t [P-1:0] drop_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_q <= '0;
    end else begin
      drop_q <= drop;
    end
  end

  // GROUP SUMS
  logic [CAUSES-1:0][GROUPS-1:0][PART_W-1:0] part_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      part_q <= '0;
    end else begin
      for (int cause = 0; cause < CAUSES; cause++) begin
        for (int group = 0; group < GROUPS; group++) begin
          logic [PART_W-1:0] sum;
          sum = '0;
          for (int member = 0; member < GROUP_PORTS; member++) begin
            if (group * GROUP_PORTS + member < P) begin
              sum += PART_W'(drop_q[group*GROUP_PORTS+member].valid &&
                             (drop_q[group*GROUP_PORTS+member].cause == gr_pkg::gr_drop_e'(cause)));
            end
          end
          part_q[cause][group] <= sum;
        end
      end
    end
  end

  // CAUSE TOTALS
  logic [CAUSES-1:0][TOTAL_W-1:0] total_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      total_q <= '0;
    end else begin
      for (int cause = 0; cause < CAUSES; cause++) begin
        logic [TOTAL_W-1:0] sum;
        sum = '0;
        for (int group = 0; group < GROUPS; group++) begin
          sum += TOTAL_W'(part_q[cause][group]);
        end
        total_q[cause] <= sum;
      end
    end
  end

  // ACCUMULATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= '0;
    end else begin
      for (int cause = 0; cause < CAUSES; cause++) begin
        count[cause] <= count[cause] + 32'(total_q[cause]);
      end
    end
  end

  for (genvar cause = 0; cause < CAUSES; cause++) begin : g_seen
    assign cause_seen[cause] = (total_q[cause] != '0);
  end

  // ASSERTIONS
  for (genvar port = 0; port < P; port++) begin : g_check
    a_cause_range :
    assert property (@(posedge clk) disable iff (!rst_n)
      drop[port].valid |-> (drop[port].cause < 4'(CAUSES)))
    else $error("gr_csr_drop: drop record from port %0d with an unknown cause", port);

    a_valid_known :
    assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(drop[port].valid))
    else $error("gr_csr_drop: unknown drop valid from port %0d", port);
  end

endmodule
