# Layout summary at every corner

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set summary [open $::env(REPORTS_DIR)/6_summary.rpt w]

# Count signal nets with and without wires
set routed 0
set unrouted 0
foreach net [$block getNets] {
  if { [$net getSigType] in {POWER GROUND} } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  if { [$net getWire] eq "NULL" } {
    incr unrouted
  } else {
    incr routed
  }
}
puts $summary "nets routed $routed"
puts $summary "nets unrouted $unrouted"

# Count cells and macros, leaving out fillers, taps and end caps
set cells 0
set cell_area 0.0
set macros 0
set macro_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr { double([$master getWidth]) * [$master getHeight] / $dbu / $dbu }]
  if { [$master isBlock] } {
    incr macros
    set macro_area [expr { $macro_area + $area }]
  } elseif { [$master getType] ni {CORE_SPACER CORE_WELLTAP ENDCAP ENDCAP_PRE ENDCAP_POST} } {
    incr cells
    set cell_area [expr { $cell_area + $area }]
  }
}
puts $summary "cells $cells"
puts $summary [format "cell_area %.3f" $cell_area]
puts $summary "macros $macros"
puts $summary [format "macro_area %.3f" $macro_area]

# Measure the core and the die
foreach {name box} [list core [$block getCoreArea] die [$block getDieArea]] {
  set width [expr { double([$box xMax] - [$box xMin]) / $dbu }]
  set height [expr { double([$box yMax] - [$box yMin]) / $dbu }]
  puts $summary [format "%s_area %.3f %.3f %.3f" $name $width $height [expr { $width * $height }]]
}
close $summary

# Count the cells of the routed block by kind
source [file join [file dirname [info script]] census.tcl]

# Report the worst end and the failing ends of each corner
# Each corner gets its own reports, because the worst and total negative
# slack that the flow reports are taken over all corners together.
foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    report_checks -path_delay $delay -corner $corner -format end -no_line_splits \
      -group_path_count 1 > $::env(REPORTS_DIR)/6_worst_${corner}_${delay}.rpt
    report_checks -path_delay $delay -corner $corner -format end -no_line_splits \
      -slack_max 0 -group_path_count 1000000 -endpoint_path_count 1 \
      > $::env(REPORTS_DIR)/6_failing_${corner}_${delay}.rpt
  }
}
