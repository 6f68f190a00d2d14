set top ""
set out ""
set sdc ""
set threads 1
set libs {}
set includes {}
set defines {}
set boxes {}
set keeps {}
set sources {}
set stages ""

# ARGUMENTS
set index 0
while {$index < [llength $argv]} {
  set word [lindex $argv $index]
  set value [lindex $argv [expr {$index + 1}]]
  switch -- $word {
    -top      { set top $value }
    -out      { set out $value }
    -sdc      { set sdc $value }
    -threads  { set threads $value }
    -lib      { lappend libs $value }
    -include  { lappend includes $value }
    -define   { lappend defines $value }
    -blackbox { lappend boxes $value }
    -keep     { lappend keeps $value }
    -stages   { set stages $value }
    -- {
      set sources [lrange $argv [expr {$index + 1}] end]
      break
    }
    default {
      puts stderr "gr_synth.tcl: unknown word $word"
      exit 2
    }
  }
  incr index 2
}
foreach name {top out sdc} {
  if {[set $name] eq "" } {
    puts stderr "gr_synth.tcl: -$name is missing"
    exit 2
  }
}
file mkdir $out

# LIBRARIES
# The standard cells come first, because the first library sets the time unit.
set_thread_count $threads
foreach lib $libs {
  read_liberty $lib
}

# DESIGN
set options [list -top $top]
foreach dir $includes {
  lappend options -include $dir
}
foreach name $defines {
  lappend options -define $name
}
foreach name $boxes {
  lappend options -blackbox $name
}
read_rtl {*}$options {*}$sources

# Kept modules are built once for all their places, with their own ports.
if {[llength $keeps] > 0} {
  set_keep_hierarchy -ports {*}$keeps
}
set_design_rules -same_polarity
read_sdc $sdc

# The stages folder lets the equivalence check pair the netlist with the RTL.
if {$stages eq ""} {
  synthesize
} else {
  synthesize -stages $stages
}

# REPORTS
report_results > $out/results.txt
report_cell_usage > $out/cells.txt
report_checks -path_count 5 > $out/paths.txt
set endpoint_limit 1000000
report_checks -path_count $endpoint_limit -slack_max 0 -format end > $out/failing.txt
report_estimate > $out/estimate.txt
write_netlist $out/netlist.v

# SUMMARY
# A neutral form of the figures for the report reader.
proc read_text {path} {
  set handle [open $path r]
  set text [read $handle]
  close $handle
  return $text
}

proc figure {text label} {
  if {![regexp -line "^$label (\[-0-9.]+)" $text -> value]} {
    puts stderr "gr_synth.tcl: no $label in the results"
    exit 2
  }
  return $value
}

set results [read_text $out/results.txt]
set macros 0
foreach line [split [read_text $out/cells.txt] "\n"] {
  if {[regexp {^\s*(\d+)\s+[0-9.]+\s+(fake\w+)$} $line -> count cell]} {
    incr macros $count
  }
}

# Failing endpoints are grouped by register, without bit indexes and cell
# suffixes, and each group keeps its worst slack.
proc register_of {pin} {
  regsub {\$_\w+_?/\w+$} $pin {} name
  regsub {/\w+$} $name {} name
  regsub -all {\[\d+\]} $name {} name
  return $name
}

set groups [dict create]
foreach line [split [read_text $out/failing.txt] "\n"] {
  if {![regexp {^Endpoint (\S+), slack ([-0-9.]+)(?:, from (\S+))?} $line -> end slack start]} {
    continue
  }
  if {$start eq ""} {
    set start "-"
  }
  set key [list [register_of $start] [register_of $end]]
  set worst $slack
  set count 0
  if {[dict exists $groups $key]} {
    lassign [dict get $groups $key] worst count
  }
  dict set groups $key [list [expr {min($worst, $slack)}] [incr count]]
}
# The layout estimate's worst slack counts the buffers and sizes that repair
# will add, so it stands beside the slack of the timing report.
set estimate ""
foreach line [split [read_text $out/estimate.txt] "\n"] {
  if {[regexp {^Path from .* slack (-?[0-9.]+)$} $line -> slack]} {
    if {$estimate eq "" || $slack < $estimate} {
      set estimate $slack
    }
  }
}
if {$estimate eq ""} {
  puts stderr "gr_synth.tcl: no path in the layout estimate"
  exit 2
}

set failing 0
set rows {}
dict for {key value} $groups {
  incr failing [lindex $value 1]
  lappend rows [concat $value $key]
}
if {$failing >= $endpoint_limit} {
  puts stderr "gr_synth.tcl: failing endpoints reach the report limit of $endpoint_limit"
  exit 2
}

set handle [open $out/summary.txt w]
puts $handle "unit $top"
puts $handle "worst_slack [format %.1f [worst_slack -max]]"
puts $handle "total_negative_slack [format %.1f [total_negative_slack -max]]"
puts $handle "estimate_slack [format %.1f $estimate]"
puts $handle "failing_endpoints $failing"
puts $handle "cells [figure $results cells]"
puts $handle "flops [figure $results registers]"
puts $handle "area [figure $results area]"
puts $handle "macros $macros"
foreach row [lsort -real -index 0 $rows] {
  lassign $row slack count start end
  puts $handle "path [format %.1f $slack] $count $start $end"
}
puts $handle "end"
close $handle
