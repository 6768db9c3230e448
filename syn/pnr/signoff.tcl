# Sign-off figures of one block, written after the flow's final report
set block [ord::get_db_block]
set report [open $::env(REPORTS_DIR)/6_signoff.rpt w]

# Logic cells without fillers, tap cells and end caps, and the macros
set cells 0
set macros 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    incr macros
  } elseif {[$master getType] ni {CORE_SPACER CORE_WELLTAP} &&
      ![string match "ENDCAP*" [$master getType]]} {
    incr cells
  }
}
puts $report "cells $cells"
puts $report "macros $macros"

set die [$block getDieArea]
set microns [$block getDbUnitsPerMicron]
set area [expr {double([$die dx]) * [$die dy] / $microns / $microns}]
puts $report "die_area [format %.0f $area]"

# Slack per corner. A corner without a timed path reports none, which the
# check counts as a failure.
proc slack_text {slack} {
  if {abs($slack) > 1e20} {
    return none
  }
  return [format %.1f $slack]
}
foreach corner $::env(CORNERS) {
  puts $report "setup_ws $corner [slack_text [worst_slack -max -corner $corner]]"
  puts $report "hold_ws $corner [slack_text [worst_slack -min -corner $corner]]"
}

# Signal nets with more than one pin and no routed wire
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins > 1 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "unrouted_nets $unrouted"
close $report
