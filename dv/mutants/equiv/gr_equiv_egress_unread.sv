// The read issue state of the egress is written by a packet start before any read uses it.
module gr_equiv_egress_unread
  import gr_equiv_types::*;
#(
    localparam int unsigned PORT_W = gr_pkg::gr_port_w(CFG),
    localparam int unsigned VCS = gr_pkg::gr_vcs(CFG),
    localparam int unsigned STIMULUS_W = 4096
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic [STIMULUS_W-1:0] stimulus,
    output logic                  trigger
);

  // INPUTS
  typedef struct packed {
    logic [PORT_W-1:0]  port_index;
    csr_cfg_t           cfg;
    logic               link_up;
    logic               tx_ready;
    crd_t               tx_crd;
    ob_head_t [VCS-1:0] head;
    cell_beat_t         rd_beat;
  } inputs_t;

  if ($bits(inputs_t) > STIMULUS_W) begin : g_width_check
    $error("gr_equiv_egress_unread: stimulus port too narrow");
  end

  inputs_t inputs;

  assign inputs = stimulus[$bits(inputs_t)-1:0];

  // RESET FIRST
  logic started_q = 1'b0;
  logic reset_n;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  assign reset_n = rst_n && started_q;

  // DUT
  logic   tx_valid;
  beat_t  tx_beat;
  ob_rd_t rd;

  gr_egress #(
      .CFG        (CFG),
      .beat_t     (beat_t),
      .crd_t      (crd_t),
      .ob_head_t  (ob_head_t),
      .ob_rd_t    (ob_rd_t),
      .cell_beat_t(cell_beat_t),
      .csr_cfg_t  (csr_cfg_t)
  ) u_dut (
      .clk       (clk),
      .rst_n     (reset_n),
      .port_index(inputs.port_index),
      .cfg       (inputs.cfg),
      .link_up   (inputs.link_up),
      .tx_valid  (tx_valid),
      .tx_ready  (inputs.tx_ready),
      .tx_beat   (tx_beat),
      .tx_crd    (inputs.tx_crd),
      .head      (inputs.head),
      .rd        (rd),
      .rd_beat   (inputs.rd_beat)
  );

  // WRITTEN SINCE RESET
  logic written_q;

  always_ff @(posedge clk or negedge reset_n) begin
    if (!reset_n) begin
      written_q <= 1'b0;
    end else if (u_dut.start) begin
      written_q <= 1'b1;
    end
  end

  // Continuation reads, the only readers of the state, need reading_q, so reading_q is
  // checked instead. That form holds by induction.
  assign trigger = started_q && reset_n && (u_dut.reading_q || u_dut.next_read) && !written_q;

endmodule
