// Statistics accumulators of one port slice, flushed into the counter RAM.
module gr_stats_acc #(
    parameter gr_pkg::gr_cfg_t CFG = gr_pkg::GR_CFG_FULL,
    /* verilator lint_off UNUSEDPARAM */
    parameter bit OUTPUT_SIDE = 1'b0,
    /* verilator lint_on UNUSEDPARAM */
    parameter type st_pkt_t = logic,
    parameter type drop_t = logic,
    parameter type st_upd_t = logic
) (
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                      clk,
    input  logic                      rst_n,
    input  st_pkt_t                   pkt,
    input  drop_t   [            1:0] drop,
    input  st_pkt_t                   mark,
    input  logic    [CFG.classes-1:0] stall,
    /* verilator lint_on UNUSEDSIGNAL */
    output st_upd_t                   upd
);

  // Tied off until the statistics land.
  assign upd = '0;

endmodule
