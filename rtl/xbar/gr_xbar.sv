// Crossbar of per-output multiplexer trees in three register stages.
module gr_xbar #(
    parameter gr_pkg::gr_cfg_t CFG = gr_pkg::GR_CFG_FULL,
    parameter type cell_beat_t = logic,
    parameter type xb_sel_t = logic,
    localparam int unsigned P = CFG.ports,
    localparam int unsigned PORT_W = gr_pkg::gr_port_w(CFG)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  cell_beat_t [P-1:0] in_beat,
    input  xb_sel_t    [P-1:0] sel,
    output cell_beat_t [P-1:0] out_beat
);

  typedef logic [PORT_W-1:0] port_t;

  // STAGE 1: INPUT BUSES AND SELECTS
  // Payload flops have no reset. Valid bits and selects do, and every later
  // valid is gated by a reset flop so stale payload never shows as valid.
  cell_beat_t [P-1:0] in_q;
  logic       [P-1:0] in_valid_q;
  logic       [P-1:0] sel_valid_q;
  port_t      [P-1:0] sel_src_q;

  always_ff @(posedge clk) begin
    in_q <= in_beat;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_q  <= '0;
      sel_valid_q <= '0;
      sel_src_q   <= '0;
    end else begin
      for (int port = 0; port < P; port++) begin
        in_valid_q[port]  <= in_beat[port].valid;
        sel_valid_q[port] <= sel[port].valid;
        sel_src_q[port]   <= sel[port].src;
      end
    end
  end

  // STAGE 2: BUSES HALF WAY ACROSS THE ARRAY
  // Every input bus and output select is registered again at the middle of
  // the array, so the wire from either edge is cut. No stage holds per-output
  // partial results.
  cell_beat_t [P-1:0] bus_q;
  logic       [P-1:0] bus_valid_q;
  cell_beat_t [P-1:0] bus_view;
  logic       [P-1:0] mid_sel_valid_q;
  port_t      [P-1:0] mid_sel_src_q;

  always_ff @(posedge clk) begin
    bus_q <= in_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bus_valid_q     <= '0;
      mid_sel_valid_q <= '0;
      mid_sel_src_q   <= '0;
    end else begin
      bus_valid_q     <= in_valid_q;
      mid_sel_valid_q <= sel_valid_q;
      mid_sel_src_q   <= sel_src_q;
    end
  end

  always_comb begin
    for (int port = 0; port < P; port++) begin
      bus_view[port]       = bus_q[port];
      bus_view[port].valid = bus_valid_q[port];
    end
  end

  // STAGE 3: ONE TREE PER OUTPUT
  for (genvar out = 0; out < P; out++) begin : g_out
    gr_xbar_out #(
        .PORTS      (P),
        .cell_beat_t(cell_beat_t)
    ) u_out (
        .clk      (clk),
        .rst_n    (rst_n),
        .inputs   (bus_view),
        .sel_valid(mid_sel_valid_q[out]),
        .sel_src  (mid_sel_src_q[out]),
        .out_beat (out_beat[out])
    );
  end

  // ASSERTIONS
  for (genvar out = 0; out < P; out++) begin : g_check_out
    a_sel_valid_known :
    assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(sel[out].valid))
    else $error("gr_xbar: unknown select valid at output %0d", out);

    a_sel_src_known :
    assert property (@(posedge clk) disable iff (!rst_n) sel[out].valid |-> !$isunknown(
        sel[out].src
    ))
    else $error("gr_xbar: unknown select at output %0d", out);

    if (P < (1 << PORT_W)) begin : g_range
      a_sel_range :
      assert property (@(posedge clk) disable iff (!rst_n)
        sel[out].valid |-> (sel[out].src < port_t'(P)))
      else $error("gr_xbar: select out of range at output %0d", out);
    end

    a_sel_input_valid :
    assert property (@(posedge clk) disable iff (!rst_n)
      sel[out].valid |-> in_beat[sel[out].src].valid)
    else $error("gr_xbar: output %0d selects an idle input", out);

    a_sel_two_beats :
    assert property (@(posedge clk) disable iff (!rst_n)
      (sel[out].valid && !in_beat[sel[out].src].beat)
      |=> (sel[out].valid && $stable(
        sel[out].src
    ) && in_beat[sel[out].src].beat))
    else $error("gr_xbar: select at output %0d not held for beat 1", out);

    a_out_from_valid :
    assert property (@(posedge clk) disable iff (!rst_n) out_beat[out].valid |-> $past(
        sel[out].valid, gr_pkg::GR_XBAR_LAT
    ))
    else $error("gr_xbar: output %0d valid without a select", out);
  end

  for (genvar port = 0; port < P; port++) begin : g_check_in
    logic [P-1:0] taken_by;

    always_comb begin
      for (int out = 0; out < P; out++) begin
        taken_by[out] = sel[out].valid && (sel[out].src == port_t'(port));
      end
    end

    a_one_output :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(taken_by))
    else $error("gr_xbar: input %0d selected by more than one output", port);
  end

endmodule
