// Error collection of the buffer memories: counters and interrupt causes.
module gr_ecc #(
    parameter gr_pkg::gr_cfg_t CFG = gr_pkg::GR_CFG_FULL,
    parameter type ecc_evt_t = logic,
    parameter type reg_req_t = logic,
    parameter type reg_rsp_t = logic,
    localparam int unsigned P = CFG.ports
) (
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic             clk,
    input  logic             rst_n,
    input  ecc_evt_t [P-1:0] ib_ecc,
    input  ecc_evt_t [P-1:0] ob_ecc,
    input  reg_req_t         reg_req,
    /* verilator lint_on UNUSEDSIGNAL */
    output reg_rsp_t         reg_rsp,
    output logic             irq_corr,
    output logic             irq_uncorr
);

  // Tied off until the error collection lands.
  assign reg_rsp    = '0;
  assign irq_corr   = 1'b0;
  assign irq_uncorr = 1'b0;

endmodule
