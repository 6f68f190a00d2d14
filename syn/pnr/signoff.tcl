# CELLS AND AREA
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set cells 0
set macros 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] in {CORE_WELLTAP CORE_SPACER ENDCAP ENDCAP_PRE ENDCAP_POST}} {
    continue
  }
  incr cells
  if {[$master isBlock]} {
    incr macros
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
}

# ROUTING
# A signal net with two or more pins and no wire is unrouted.
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND} || [$net isSpecial]} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}

set handle [open $::env(REPORTS_DIR)/6_signoff.txt w]
puts $handle "design $::env(DESIGN_NAME)"
puts $handle "cells $cells"
puts $handle "area [format %.1f $area]"
puts $handle "macros $macros"
foreach corner $::env(CORNERS) {
  puts $handle "setup_worst $corner [format %.1f [worst_slack -max -corner $corner]]"
  puts $handle "setup_total $corner [format %.1f [total_negative_slack -max -corner $corner]]"
  puts $handle "hold_worst $corner [format %.1f [worst_slack -min -corner $corner]]"
  puts $handle "hold_total $corner [format %.1f [total_negative_slack -min -corner $corner]]"
}
puts $handle "unrouted $unrouted"
puts $handle "end"
close $handle

# FAILING PATHS
# The worst setup and hold paths of each corner, for the unit designers.
foreach corner $::env(CORNERS) {
  report_checks -path_delay max -corner $corner -group_path_count 20 -format end \
    > $::env(REPORTS_DIR)/6_signoff_setup_$corner.rpt
  report_checks -path_delay min -corner $corner -group_path_count 20 -format end \
    > $::env(REPORTS_DIR)/6_signoff_hold_$corner.rpt
  report_checks -path_delay max -corner $corner -fields {fanout} \
    > $::env(REPORTS_DIR)/6_signoff_worst_$corner.rpt
}
