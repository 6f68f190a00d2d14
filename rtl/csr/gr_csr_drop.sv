// Per-cause drop counters summed over the drop records of every port and source.
module gr_csr_drop #(
    parameter gr_pkg::gr_cfg_t CFG = gr_pkg::GR_CFG_FULL,
    parameter type drop_t = logic,
    parameter int unsigned RECORDS = CFG.ports,
    localparam int unsigned CAUSES = gr_pkg::GR_DROP_CAUSES
) (
    input  logic                      clk,
    // The assertions' disable iff reads rst_n, which lint counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                      rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  drop_t [RECORDS-1:0]       drop,
    output logic  [ CAUSES-1:0]       cause_seen,  // causes counted this cycle
    output logic  [ CAUSES-1:0][31:0] count
);

  // SIZES
  // Records are counted in groups of eight, the group counts are summed eight at a time, and
  // those sums are added last, so no stage holds more than an eight-input adder tree ahead of
  // the 32-bit accumulate.
  localparam int unsigned FAN = 8;
  localparam int unsigned GROUPS = (RECORDS + FAN - 1) / FAN;
  localparam int unsigned BLOCKS = (GROUPS + FAN - 1) / FAN;
  localparam int unsigned GROUP_W = $clog2(FAN + 1);
  localparam int unsigned BLOCK_W = $clog2(FAN * FAN + 1);
  localparam int unsigned TOTAL_W = $clog2(RECORDS + 1);

  if (BLOCKS > FAN) begin : g_bad_records
    $error("gr_csr_drop: more drop records than three adder stages can sum");
  end

  // INPUT REGISTER
  drop_t [RECORDS-1:0] drop_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_q <= '0;
    end else begin
      drop_q <= drop;
    end
  end

  // GROUP COUNTS
  logic [CAUSES-1:0][GROUPS-1:0][GROUP_W-1:0] group_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_q <= '0;
    end else begin
      for (int cause = 0; cause < CAUSES; cause++) begin
        for (int group = 0; group < GROUPS; group++) begin
          logic [GROUP_W-1:0] sum;
          sum = '0;
          for (int member = 0; member < FAN; member++) begin
            if (group * FAN + member < RECORDS) begin
              sum += GROUP_W'(drop_q[group*FAN+member].valid &&
                              (drop_q[group*FAN+member].cause == gr_pkg::gr_drop_e'(cause)));
            end
          end
          group_q[cause][group] <= sum;
        end
      end
    end
  end

  // BLOCK SUMS
  logic [CAUSES-1:0][BLOCKS-1:0][BLOCK_W-1:0] block_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_q <= '0;
    end else begin
      for (int cause = 0; cause < CAUSES; cause++) begin
        for (int block = 0; block < BLOCKS; block++) begin
          logic [BLOCK_W-1:0] sum;
          sum = '0;
          for (int member = 0; member < FAN; member++) begin
            if (block * FAN + member < GROUPS) begin
              sum += BLOCK_W'(group_q[cause][block*FAN+member]);
            end
          end
          block_q[cause][block] <= sum;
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
        for (int block = 0; block < BLOCKS; block++) begin
          sum += TOTAL_W'(block_q[cause][block]);
        end
        total_q[cause] <= sum;
      end
    end
  end

  // ACCUMULATE
  // Each counter is a low part that adds the cycle's total and a high part that takes the
  // carry out of it one cycle later, so the low add and the high increment sit in different
  // cycles. The count is read as the high part plus the pending carry, which gives the exact
  // sum in every cycle. A plain 32-bit add here met or missed the clock by some 50 ps
  // depending on unrelated logic beside it.
  localparam int unsigned LOW_W = TOTAL_W + 1;  // a total always fits, so one carry at most
  localparam int unsigned HIGH_W = 32 - LOW_W;

  logic [CAUSES-1:0][ LOW_W-1:0] low_q;
  logic [CAUSES-1:0]             carry_q;
  logic [CAUSES-1:0][HIGH_W-1:0] high_q;
  logic [CAUSES-1:0][HIGH_W-1:0] high;  // high_q with the pending carry added

  for (genvar cause = 0; cause < CAUSES; cause++) begin : g_count
    assign high[cause]  = high_q[cause] + HIGH_W'(carry_q[cause]);
    assign count[cause] = {high[cause], low_q[cause]};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      low_q   <= '0;
      carry_q <= '0;
      high_q  <= '0;
    end else begin
      for (int cause = 0; cause < CAUSES; cause++) begin
        {carry_q[cause], low_q[cause]} <= {1'b0, low_q[cause]} + (LOW_W + 1)'(total_q[cause]);
        high_q[cause] <= high[cause];
      end
    end
  end

  for (genvar cause = 0; cause < CAUSES; cause++) begin : g_seen
    assign cause_seen[cause] = (total_q[cause] != '0);
  end

  // ASSERTIONS
  for (genvar cause = 0; cause < CAUSES; cause++) begin : g_count_check
    a_count_step :
    assert property (@(posedge clk) disable iff (!rst_n) count[cause] == $past(
        count[cause] + 32'(total_q[cause])
    ))
    else $error("gr_csr_drop: count of cause %0d is not the sum of its totals", cause);
  end

  for (genvar record = 0; record < RECORDS; record++) begin : g_check
    a_cause_range :
    assert property (@(posedge clk) disable iff (!rst_n)
      drop[record].valid |-> (drop[record].cause < 4'(CAUSES)))
    else $error("gr_csr_drop: drop record %0d with an unknown cause", record);

    a_valid_known :
    assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(drop[record].valid))
    else $error("gr_csr_drop: unknown valid on drop record %0d", record);
  end

endmodule
