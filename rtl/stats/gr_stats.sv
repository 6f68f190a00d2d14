// Per-port, per-class 64-bit counters and the port disable sequence.
module gr_stats #(
    parameter gr_pkg::gr_cfg_t CFG = gr_pkg::GR_CFG_FULL,
    parameter type st_upd_t = logic,
    parameter type reg_req_t = logic,
    parameter type reg_rsp_t = logic,
    parameter type fl_cmd_t = logic,
    localparam int unsigned P = CFG.ports
) (
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic             clk,
    input  logic             rst_n,
    input  logic     [P-1:0] port_en,
    output logic     [P-1:0] port_active,
    output fl_cmd_t          fl_cmd,
    input  logic             fl_busy,
    input  st_upd_t  [P-1:0] in_upd,
    input  st_upd_t  [P-1:0] out_upd,
    input  reg_req_t         reg_req,
    /* verilator lint_on UNUSEDSIGNAL */
    output reg_rsp_t         reg_rsp,
    output logic     [P-1:0] disable_busy,
    output logic     [P-1:0] disable_flushed,
    output logic             disable_done,
    output logic             init_done
);

  // Tied off until the statistics and the disable sequence land.
  assign port_active     = port_en;
  assign fl_cmd          = '0;
  assign reg_rsp         = '0;
  assign disable_busy    = '0;
  assign disable_flushed = '0;
  assign disable_done    = 1'b0;
  assign init_done       = 1'b1;

endmodule
