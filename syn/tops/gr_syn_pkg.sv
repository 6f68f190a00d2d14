// Interface types of the full build, for the synthesis tops.
`include "gr_typedef.svh"

package gr_syn_pkg;

  `GR_TYPEDEF_ALL(gr_pkg::GR_CFG_FULL)

endpackage
