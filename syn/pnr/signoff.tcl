# Sign-off figures of one unit, written after the flow's final report
set block [ord::get_db_block]
set report [open $::env(REPORTS_DIR)/6_signoff.rpt w]

# Logic cells, without fillers and tap cells
set cells 0
foreach inst [$block getInsts] {
  set type [[$inst getMaster] getType]
  if {![string match "CORE_SPACER" $type] && ![string match "CORE_WELLTAP" $type] &&
      ![string match "ENDCAP*" $type]} {
    incr cells
  }
}
puts $report "cells $cells"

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
