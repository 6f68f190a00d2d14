// Round-robin arbiter; the caller owns the pointer and moves it only when it wants to.
module gr_rr_arb #(
    parameter int unsigned N = 8,
    localparam int unsigned IDX_W = (N <= 1) ? 1 : $clog2(N)
) (
    input  logic [    N-1:0] request,
    input  logic [IDX_W-1:0] pointer,   // highest priority index
    output logic             valid,
    output logic [    N-1:0] grant,     // one-hot
    output logic [IDX_W-1:0] index,
    output logic [IDX_W-1:0] next_pointer  // one past the grant, for the caller's update
);

  // LOOKAHEAD MASK
  // Two priority encoders in parallel, one over requests at or above the pointer and one
  // over all, so the pointer compare is off the encoder's path.
  logic [N-1:0] upper_mask;
  logic [N-1:0] upper_request;
  logic [N-1:0] upper_grant;
  logic [N-1:0] any_grant;

  always_comb begin
    for (int i = 0; i < N; i++) begin
      upper_mask[i] = (IDX_W'(i) >= pointer);
    end
  end

  assign upper_request = request & upper_mask;
  assign upper_grant   = upper_request & ~(upper_request - 1'b1);
  assign any_grant     = request & ~(request - 1'b1);
  assign grant         = (|upper_request) ? upper_grant : any_grant;
  assign valid         = |request;

  // ENCODE
  always_comb begin
    index = '0;
    for (int i = 0; i < N; i++) begin
      if (grant[i]) begin
        index = IDX_W'(i);
      end
    end
  end

  assign next_pointer = (index == IDX_W'(N - 1)) ? '0 : index + 1'b1;

  // ASSERTIONS
  // The arbiter has no clock, so its checks are immediate.
`ifndef SYNTHESIS
  always_comb begin
    if (!$isunknown(request) && !$isunknown(pointer)) begin
      a_one_grant : assert ($onehot0(grant) && (valid == (grant != '0)))
      else $error("gr_rr_arb: grant not one-hot or valid without a grant");
      a_grant_requested : assert ((grant & ~request) == '0)
      else $error("gr_rr_arb: grant without a request");
    end
  end
`endif

endmodule
