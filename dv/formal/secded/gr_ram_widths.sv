// Elaboration top that holds one build's core, so its RAM wrapper widths can be listed.
module gr_ram_widths #(
    parameter int unsigned BUILD = 0
);

  localparam gr_pkg::gr_cfg_t CFG = (BUILD == 1) ? gr_pkg::GR_CFG_LAYOUT :
      (BUILD == 2) ? gr_pkg::GR_CFG_R8 : (BUILD == 3) ? gr_pkg::GR_CFG_R16 :
      (BUILD == 4) ? gr_pkg::GR_CFG_FORMAL : gr_pkg::GR_CFG_FULL;

  // Ports are left open, because only the parameters are read
  gr_core #(.CFG(CFG)) u_core ();

endmodule
