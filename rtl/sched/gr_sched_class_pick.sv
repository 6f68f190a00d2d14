// Class choice of one output: strict-priority classes first, then deficit round robin.
module gr_sched_class_pick #(
    parameter  int unsigned C   = 4,
    parameter  int unsigned NE  = 3,
    localparam int unsigned CLW = (C <= 1) ? 1 : $clog2(C),
    localparam int unsigned QW  = gr_pkg::GR_SCHED_QUANTUM_W,
    localparam int unsigned NW  = $clog2(NE + 1),
    localparam int unsigned DW  = QW + 3
) (
    input logic clk,
    input logic rst_n,

    // PICK
    input  logic [  C-1:0]         summary,
    input  logic [  C-1:0]         strict,
    input  logic [  C-1:0][QW-1:0] quantum,
    output logic                   valid,
    output logic [CLW-1:0]         pick,

    // ACCEPT RESULT
    input logic [CLW-1:0] accept_class,  // class of the grants being accepted
    input logic [ NW-1:0] accept_count,  // accepts at this output, all engines
    input logic           accept_first   // one of them is a first-iteration accept
);

  localparam logic signed [DW-1:0] DEFICIT_FLOOR = -(2 ** (DW - 1));
  localparam logic signed [DW:0] FLOOR_WIDE = -(2 ** (DW - 1));

  // STRICT CLASSES
  // Lowest class index first among the strict ones.
  logic [  C-1:0] strict_request;
  logic           strict_valid;
  logic [CLW-1:0] strict_pick;

  assign strict_request = summary & strict;
  assign strict_valid   = |strict_request;

  always_comb begin
    strict_pick = '0;
    for (int c = C - 1; c >= 0; c--) begin
      if (strict_request[c]) begin
        strict_pick = CLW'(c);
      end
    end
  end

  // DEFICIT ROUND ROBIN
  // The class in turn keeps the output while it has requests. A class without requests is
  // passed over from the turn pointer without moving it.
  typedef logic signed [DW-1:0] deficit_t;

  logic     [CLW-1:0] turn_q;
  deficit_t           deficit_q    [C];
  deficit_t           refill       [C];
  logic               shared_valid;
  logic     [  C-1:0] shared_grant;
  logic     [CLW-1:0] shared_pick;
  logic     [CLW-1:0] shared_next;

  always_comb begin
    for (int c = 0; c < C; c++) begin
      refill[c] = (quantum[c] == '0) ? deficit_t'(1) : deficit_t'({1'b0, quantum[c]});
    end
  end

  // ACCEPT RESULT REGISTER
  // The accepts arrive at the end of the accept cycle, too late for the deficit arithmetic.
  // They are registered, and the turn and deficits are updated in the grant cycle that
  // follows. The pick of that cycle reads the turn as updated, so it sees what it would
  // have seen had the update been made at once. The strict flags and quanta of the accept
  // cycle are kept with them, because a profile swap at the slot boundary must not reach
  // the accepts of the slot before.
  logic     [CLW-1:0] pending_class;
  logic     [ NW-1:0] pending_count;
  logic               pending_first;
  logic     [  C-1:0] pending_strict;
  deficit_t           pending_refill [C];
  logic     [CLW-1:0] turn_now;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_class  <= '0;
      pending_count  <= '0;
      pending_first  <= 1'b0;
      pending_strict <= '0;
      for (int c = 0; c < C; c++) begin
        pending_refill[c] <= deficit_t'(1);
      end
    end else begin
      pending_class  <= accept_class;
      pending_count  <= accept_count;
      pending_first  <= accept_first;
      pending_strict <= strict;
      pending_refill <= refill;
    end
  end

  gr_rr_arb #(
      .N(C)
  ) u_arb (
      .request     (summary & ~strict),
      .pointer     (turn_now),
      .valid       (shared_valid),
      .grant       (shared_grant),
      .index       (shared_pick),
      .next_pointer(shared_next)
  );

  // The turn pointer follows the deficits, not the arbiter's one-hot grant or next pointer.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_arb;
  assign unused_arb = ^{shared_grant, shared_next};
  /* verilator lint_on UNUSEDSIGNAL */

  assign valid = strict_valid || shared_valid;
  assign pick = strict_valid ? strict_pick : shared_pick;

  // SPENT FLAGS
  // The deficits hold through an accept cycle, so whether each class is spent by each
  // accept count is known before the accepts arrive. The flags are registered beside them,
  // and the grant cycle only selects one instead of waiting for the subtract.
  logic [C-1:0][NE:0] spent_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spent_q <= '0;
    end else begin
      for (int c = 0; c < C; c++) begin
        for (int n = 0; n <= NE; n++) begin
          spent_q[c][n] <= ((DW + 1)'(deficit_q[c]) - (DW + 1)'(n)) <= 0;
        end
      end
    end
  end

  // CHARGE PER ACCEPT COUNT
  deficit_t           charged_by  [NE+1];
  logic     [   NE:0] spent_by;
  deficit_t           charged;
  logic               spent;
  logic               spent_now;
  logic     [CLW-1:0] after_class;
  logic     [  C-1:0] passed_over;

  always_comb begin
    for (int n = 0; n <= NE; n++) begin
      logic signed [DW:0] wide;
      wide = (DW + 1)'(deficit_q[pending_class]) - (DW + 1)'(n);
      charged_by[n] = (wide < FLOOR_WIDE) ? DEFICIT_FLOOR : deficit_t'(wide);
      spent_by[n] = (charged_by[n] <= 0);
    end
    charged   = charged_by[0];
    spent_now = spent_by[0];
    spent     = spent_q[pending_class][0];
    for (int n = 1; n <= NE; n++) begin
      if (pending_count == NW'(n)) begin
        charged   = charged_by[n];
        spent_now = spent_by[n];
        spent     = spent_q[pending_class][n];
      end
    end
    after_class = (pending_class == CLW'(C - 1)) ? '0 : pending_class + 1'b1;
  end

  // Classes from the turn pointer up to the accepted class had no requests at the pick.
  always_comb begin
    logic in_range;
    in_range    = 1'b0;
    passed_over = '0;
    for (int lap = 0; lap < 2; lap++) begin
      for (int c = 0; c < C; c++) begin
        if (CLW'(c) == turn_q) begin
          in_range = 1'b1;
        end
        if (CLW'(c) == pending_class) begin
          in_range = 1'b0;
        end
        if (lap == 1) begin
          passed_over[c] = in_range;
        end
      end
    end
  end

  // TURN AND DEFICIT UPDATE
  // Every accepted cell is charged to its class. The turn ends only on a first-iteration
  // accept with the deficit spent, so the output keeps granting the input its class pointer
  // names until that input accepts. Older engines can overdraw the deficit meanwhile, and
  // the overdraft is carried into the next turn. Passed-over classes restart from a full
  // quantum, as an emptied queue does in plain deficit round robin.
  logic     [CLW-1:0] turn_d;
  deficit_t           deficit_d[C];

  always_comb begin
    turn_d    = turn_q;
    deficit_d = deficit_q;
    if ((pending_count != '0) && !pending_strict[pending_class]) begin
      deficit_d[pending_class] = charged;
      if (pending_first) begin
        for (int c = 0; c < C; c++) begin
          if (passed_over[c]) begin
            deficit_d[c] = pending_refill[c];
          end
        end
        if (spent) begin
          deficit_d[pending_class] = charged + pending_refill[pending_class];
          turn_d                   = after_class;
        end else begin
          turn_d = pending_class;
        end
      end
    end
  end

  assign turn_now = turn_d;

  // The first turn of each class after reset is one cell, because the quanta are not known
  // at reset.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn_q <= '0;
      for (int c = 0; c < C; c++) begin
        deficit_q[c] <= deficit_t'(1);
      end
    end else begin
      turn_q    <= turn_d;
      deficit_q <= deficit_d;
    end
  end

  // ASSERTIONS
  assert property (@(posedge clk) disable iff (!rst_n) (pending_count != '0) |-> (spent == spent_now))
  else $error("registered spent flag disagrees with the deficit");

  assert property (@(posedge clk) disable iff (!rst_n) valid |-> summary[pick])
  else $error("class picked without a request");

  for (genvar c = 0; c < C; c++) begin : g_assert_deficit
    assert property (@(posedge clk) disable iff (!rst_n) deficit_q[c] <= deficit_t'(1 << QW))
    else $error("deficit above one quantum");
  end

endmodule
