// Round-robin arbiter; the caller owns the pointer and moves it only when it wants to.
module gr_rr_arb #(
    parameter int unsigned N = 8,
    localparam int unsigned IDX_W = (N <= 1) ? 1 : $clog2(N)
) (
    input  logic [    N-1:0] request,
    input  logic [IDX_W-1:0] pointer,      // highest priority index
    output logic             valid,
    output logic [    N-1:0] grant,        // one-hot
    output logic [IDX_W-1:0] index,
    output logic [IDX_W-1:0] next_pointer  // one past the grant, for the caller's update
);

  // LOOKAHEAD MASK
  // Two searches in parallel, one over requests at or above the pointer and one over all,
  // so the pointer compare is off the search path. Each search is a prefix OR of log depth,
  // because the carry chain of a subtract is too long for 64 requests at the core clock.
  function automatic logic [N-1:0] lowest_one(logic [N-1:0] bits);
    logic [N-1:0] below;
    below = bits << 1;
    for (int step = 1; step < N; step = step * 2) begin
      below = below | (below << step);
    end
    return bits & ~below;
  endfunction

  logic [N-1:0] upper_mask;
  logic [N-1:0] upper_request;

  always_comb begin
    for (int i = 0; i < N; i++) begin
      upper_mask[i] = (IDX_W'(i) >= pointer);
    end
  end

  assign upper_request = request & upper_mask;
  assign grant         = (|upper_request) ? lowest_one(upper_request) : lowest_one(request);
  assign valid         = |request;

  // ENCODE
  // The grant is one-hot, so both encodings are an OR over its bits. With no request the
  // encodings are those of index 0.
  always_comb begin
    index        = '0;
    next_pointer = valid ? '0 : IDX_W'(1 % N);
    for (int i = 0; i < N; i++) begin
      if (grant[i]) begin
        index        = index | IDX_W'(i);
        next_pointer = next_pointer | IDX_W'((i + 1) % N);
      end
    end
  end

  // ASSERTIONS
  // The arbiter has no clock, so its checks are immediate, and skipped while an input is
  // unknown.
`ifndef SYNTHESIS
  always_comb begin
    if (!$isunknown(request) && !$isunknown(pointer)) begin
      a_grant_onehot :
      assert ($onehot0(grant) && (valid == (grant != '0)))
      else $error("gr_rr_arb: grant not one-hot");
      a_grant_requested :
      assert ((grant & ~request) == '0)
      else $error("gr_rr_arb: grant without a request");
      a_valid_request :
      assert (valid == (request != '0))
      else $error("gr_rr_arb: valid does not match the requests");
    end
  end
`endif

endmodule
