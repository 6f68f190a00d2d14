// One crossbar output: the full multiplexer tree and the output register.
module gr_xbar_out #(
    parameter int unsigned PORTS = 64,
    parameter type cell_beat_t = logic,
    localparam int unsigned PORT_W = gr_pkg::gr_clog2(PORTS)
) (
    input  logic                    clk,
    // The assertions' disable iff reads rst_n, which lint counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                    rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  cell_beat_t [ PORTS-1:0] inputs,     // stage 2 bus registers, valid already gated
    input  logic                    sel_valid,
    input  logic       [PORT_W-1:0] sel_src,
    output cell_beat_t              out_beat
);

  // TREE
  cell_beat_t leaves[PORTS];
  cell_beat_t winner;

  for (genvar port = 0; port < PORTS; port++) begin : g_leaf
    assign leaves[port] = inputs[port];
  end

  gr_xbar_tree #(
      .T     (cell_beat_t),
      .LEAVES(PORTS)
  ) u_tree (
      .clk   (clk),
      .rst_n (rst_n),
      .leaves(leaves),
      .select(sel_src),
      .result(winner)
  );

  // STAGE 3: OUTPUT REGISTER
  // Only the valid is reset, the winner is payload.
  cell_beat_t out_q;
  logic       out_valid_q;

  always_ff @(posedge clk) begin
    out_q <= winner;
  end

  // A bus register is X until it has been loaded once, so the reset select
  // valid comes first in the AND.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= sel_valid && winner.valid;
    end
  end

  always_comb begin
    out_beat       = out_q;
    out_beat.valid = out_valid_q;
  end

  // ASSERTIONS
  a_select_known :
  assert property (@(posedge clk) disable iff (!rst_n) sel_valid |-> !$isunknown(sel_src))
  else $error("gr_xbar_out: unknown select");

  if (PORTS < (1 << PORT_W)) begin : g_range
    a_select_range :
    assert property (@(posedge clk) disable iff (!rst_n) sel_valid |-> (32'(sel_src) < PORTS))
    else $error("gr_xbar_out: select names no input");
  end

  // The selected input's valid is read apart from the tree, so the check does
  // not lean on the tree it follows.
  logic selected_valid;

  always_comb begin
    selected_valid = 1'b0;
    for (int port = 0; port < PORTS; port++) begin
      if (sel_src == PORT_W'(port)) begin
        selected_valid = inputs[port].valid;
      end
    end
  end

  a_out_named :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid_q |-> $past(sel_valid && selected_valid))
  else $error("gr_xbar_out: output valid without a valid selected input");

endmodule
