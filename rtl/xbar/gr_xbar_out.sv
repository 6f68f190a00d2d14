// One crossbar output: group trees, middle register, output tree and register.
module gr_xbar_out #(
    parameter int unsigned PORTS = 64,
    parameter type cell_beat_t = logic,
    localparam int unsigned PORT_W = gr_pkg::gr_clog2(PORTS),
    // The low select bits pick within a group before the middle register, the
    // high bits pick the group after it. The low half gets the extra bit.
    localparam int unsigned LOW_W = (PORT_W + 1) / 2,
    localparam int unsigned GROUP_SIZE = 1 << LOW_W,
    localparam int unsigned GROUPS = (PORTS + GROUP_SIZE - 1) / GROUP_SIZE,
    localparam int unsigned GROUP_W = gr_pkg::gr_clog2(GROUPS)
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  cell_beat_t [ PORTS-1:0] inputs,     // stage 1 registers, valid already gated
    input  logic                    sel_valid,
    input  logic       [PORT_W-1:0] sel_src,
    output cell_beat_t              out_beat
);

  typedef logic [LOW_W-1:0] low_sel_t;
  typedef logic [GROUP_W-1:0] group_sel_t;

  if (PORT_W - LOW_W < 1) begin : g_size_check
    $fatal(1, "gr_xbar_out: needs at least four ports");
  end

  // STAGE 2: GROUP TREES
  // One registered winner per input group. Only the valid and group select
  // are reset, the winners are payload.
  low_sel_t   low_sel;
  cell_beat_t mid_q       [GROUPS];
  logic       mid_valid_q;
  group_sel_t mid_group_q;

  assign low_sel = sel_src[LOW_W-1:0];

  for (genvar group = 0; group < GROUPS; group++) begin : g_group
    localparam int unsigned FIRST = group * GROUP_SIZE;
    localparam int unsigned MEMBERS = (PORTS - FIRST < GROUP_SIZE) ? PORTS - FIRST : GROUP_SIZE;

    cell_beat_t members[MEMBERS];
    cell_beat_t winner;

    for (genvar member = 0; member < MEMBERS; member++) begin : g_member
      assign members[member] = inputs[FIRST+member];
    end

    gr_xbar_tree #(
        .T     (cell_beat_t),
        .LEAVES(MEMBERS)
    ) u_tree (
        .leaves(members),
        .select(low_sel[gr_pkg::gr_clog2(MEMBERS)-1:0]),
        .result(winner)
    );

    always_ff @(posedge clk) begin
      mid_q[group] <= winner;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mid_valid_q <= 1'b0;
      mid_group_q <= '0;
    end else begin
      mid_valid_q <= sel_valid;
      mid_group_q <= group_sel_t'(sel_src >> LOW_W);
    end
  end

  // STAGE 3: OUTPUT TREE
  cell_beat_t out_winner;
  cell_beat_t out_q;
  logic       out_valid_q;

  gr_xbar_tree #(
      .T     (cell_beat_t),
      .LEAVES(GROUPS)
  ) u_tree (
      .leaves(mid_q),
      .select(mid_group_q),
      .result(out_winner)
  );

  always_ff @(posedge clk) begin
    out_q <= out_winner;
  end

  // A winner is X until its stage has been loaded once, so the reset select
  // valid comes first in the AND.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= mid_valid_q && out_winner.valid;
    end
  end

  always_comb begin
    out_beat       = out_q;
    out_beat.valid = out_valid_q;
  end

endmodule
