// Interface types of the layout build, for the unit tops.
`include "gr_typedef.svh"

package gr_layout_pkg;

  `GR_TYPEDEF_ALL(gr_pkg::GR_CFG_LAYOUT)

endpackage
