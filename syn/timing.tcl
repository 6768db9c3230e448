# Post-synthesis timing of the router at the slow corner, worst paths per unit
set results $::env(FA_SYN_RESULTS)
foreach lib $::env(FA_WC_LIBS) {
  read_liberty $lib
}
read_verilog $results/1_2_yosys.v
link_design fa_router
read_sdc $::env(FA_SDC)

report_worst_slack -max
report_tns
report_checks -path_delay max -format full_clock_expanded -fields {fanout} -digits 3

# Worst path ending in each unit
foreach unit {g_input g_output u_local_slice u_flush_unit u_mgmt} {
  set pins [get_pins -hierarchical -quiet "${unit}*/D"]
  if {[llength $pins] == 0} {
    puts "unit $unit: no register endpoints"
    continue
  }
  puts "==== worst path into $unit"
  report_checks -path_delay max -to $pins -format end -digits 3
}
