// Class choice of one output: strict-priority classes first, then round robin.
module gr_sched_class_pick #(
    parameter  int unsigned C   = 4,
    localparam int unsigned CLW = (C <= 1) ? 1 : $clog2(C)
) (
    input  logic [  C-1:0] summary,
    input  logic [  C-1:0] strict,
    input  logic [CLW-1:0] pointer,
    output logic           valid,
    output logic [CLW-1:0] pick
);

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

  // ROUND ROBIN CLASSES
  logic           shared_valid;
  logic [  C-1:0] shared_grant;
  logic [CLW-1:0] shared_pick;
  logic [CLW-1:0] shared_next;

  gr_rr_arb #(
      .N(C)
  ) u_arb (
      .request     (summary & ~strict),
      .pointer     (pointer),
      .valid       (shared_valid),
      .grant       (shared_grant),
      .index       (shared_pick),
      .next_pointer(shared_next)
  );

  // The class pointer moves when the grant is accepted, one slot later, so the arbiter's
  // own next pointer and one-hot grant are not used here.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_arb;
  assign unused_arb = ^{shared_grant, shared_next};
  /* verilator lint_on UNUSEDSIGNAL */

  assign valid      = strict_valid || shared_valid;
  assign pick       = strict_valid ? strict_pick : shared_pick;

endmodule
