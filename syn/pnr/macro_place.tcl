# REGISTER-FILE COLUMNS
# The register files have all their pins on one long edge, about one pin
# for every three M4 tracks. The macro placer left those edges 7 to 13 um
# from another macro, facing its pins or its back, and the router could not
# reach every pin there. So the register files are placed here in
# back-to-back pairs, in two columns at a third and two thirds of the core
# width, and every pin edge faces open core. The other macros are left to
# the macro placer.
set block [ord::get_db_block]
set core [$block getCoreArea]
set gap [ord::microns_to_dbu 1.0]
set row_gap [ord::microns_to_dbu 4.0]

set files {}
foreach inst [$block getInsts] {
  if {[string match fakeregfile_* [[$inst getMaster] getName]]} {
    lappend files [list [$inst getName] $inst]
  }
}
set files [lmap entry [lsort -index 0 $files] { lindex $entry 1 }]

if {[llength $files] > 0} {
  set width 0
  set height 0
  foreach inst $files {
    set width [expr {max($width, [[$inst getMaster] getWidth])}]
    set height [expr {max($height, [[$inst getMaster] getHeight])}]
  }
  set pairs [expr {([llength $files] + 1) / 2}]
  set per_column [expr {($pairs + 1) / 2}]
  set column_height [expr {$per_column * $height + ($per_column - 1) * $row_gap}]
  set pair_width [expr {2 * $width + $gap}]
  if {$column_height > [$core dy]} {
    error "macro_place.tcl: [llength $files] register files do not fit two columns"
  }

  # Pairs in order of name, so the macros of one array stay together
  set bottom [expr {[$core yMin] + ([$core dy] - $column_height) / 2}]
  for {set pair 0} {$pair < $pairs} {incr pair} {
    set column [expr {$pair / $per_column}]
    set row [expr {$pair % $per_column}]
    set x [expr {[$core xMin] + ($column + 1) * [$core dx] / 3 - $pair_width / 2}]
    set y [expr {$bottom + $row * ($height + $row_gap)}]

    # Pins face left in R0 and right in MY
    set left [lindex $files [expr {2 * $pair}]]
    place_macro -macro_name [$left getName] -orientation R0 \
      -location [list [ord::dbu_to_microns $x] [ord::dbu_to_microns $y]]
    set right [lindex $files [expr {2 * $pair + 1}]]
    if {$right ne ""} {
      place_macro -macro_name [$right getName] -orientation MY \
        -location [list [ord::dbu_to_microns [expr {$x + $width + $gap}]] [ord::dbu_to_microns $y]]
    }
  }
}
