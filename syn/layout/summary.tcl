set summary_file $::env(REPORTS_DIR)/6_summary.txt
set summary [open $summary_file w]
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]

# routed nets
set signal_nets 0
set unrouted_nets 0
foreach net [$block getNets] {
  if {[$net getSigType] eq "POWER" || [$net getSigType] eq "GROUND"} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted_nets
  }
}
puts $summary "signal nets: $signal_nets"
puts $summary "unrouted nets: $unrouted_nets"

# router violations
# The router writes one "violation type" line for each violation left after
# its last iteration, and an empty report when none is left.
set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
if {[file exists $drc_file]} {
  set channel [open $drc_file r]
  set violations [regexp -all -line {^\s*violation type:} [read $channel]]
  close $channel
  puts $summary "router violations: $violations"
}

# slack at each corner
foreach corner $::env(CORNERS) {
  puts $summary "setup slack $corner: [format %.1f [sta::worst_slack -max -corner $corner]]"
  puts $summary "hold slack $corner: [format %.1f [sta::worst_slack -min -corner $corner]]"
}

# input launch against the earliest rising arrival of each corner
source [file join [file dirname [info script]] input_launch.tcl]
set offset [launch_offset]
set reference [tree_reference $::env(CORNERS)]
foreach corner $::env(CORNERS) {
  set launch [input_launch $corner]
  set latest [expr {[dict get $reference earliest $corner] + $offset}]
  puts $summary "input launch slack $corner: [format %.1f [expr {$latest - $launch}]]"
}

# cells and area
set physical_only [find_physical_only_masters]
set cells 0
set macros 0
set cell_area 0.0
set macro_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[lsearch -exact $physical_only [$master getName]] >= 0} {
    continue
  }
  set area [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  if {[$master isBlock]} {
    incr macros
    set macro_area [expr {$macro_area + $area}]
  } else {
    incr cells
    set cell_area [expr {$cell_area + $area}]
  }
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]
puts $summary "cells: $cells"
puts $summary "macros: $macros"
puts $summary "cell area: [format %.1f $cell_area]"
puts $summary "macro area: [format %.1f $macro_area]"
puts $summary "core area: [format %.1f $core_area]"
close $summary
