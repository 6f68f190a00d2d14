// Interface types of the formal configuration, for the equivalence miters.
`include "gr_typedef.svh"

package gr_equiv_types;

  localparam gr_pkg::gr_cfg_t CFG = gr_pkg::GR_CFG_FORMAL;
  `GR_TYPEDEF_ALL(CFG)

endpackage
