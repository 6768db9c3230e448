# Slow-corner timing of the router synthesized with the slice hierarchy kept:
# worst slack, the critical path of each pipeline cycle, and the worst path into
# and out of every block
foreach lib $::env(FA_WC_LIBS) {
  read_liberty $lib
}
read_verilog $::env(FA_NETLIST)
link_design fa_router
read_sdc $::env(FA_SDC)

report_worst_slack -max
report_tns

# Cycle 1 ends at the slot memory read addresses, cycle 2 starts at their data
set read_pins [get_pins -hierarchical -quiet */raddr_in*]
set data_pins [get_pins -hierarchical -quiet */rdata_out*]
if {[llength $read_pins] == 0 || [llength $data_pins] == 0} {
  puts "ERROR: no slot memory pins found"
  exit 1
}
puts "==== cycle 1: table macro to slot memory read address"
report_checks -path_delay max -to $read_pins -format full -digits 3
puts "==== cycle 2: slot memory read data onward"
report_checks -path_delay max -from $data_pins -format full -digits 3
puts "==== cycle 2: grant path from the nomination registers"
set nom_regs [get_cells -hierarchical -quiet *u_alloc_in*valid_q*]
if {[llength $nom_regs] == 0} {
  puts "ERROR: no nomination registers found"
  exit 1
}
report_checks -path_delay max -from $nom_regs -format full -digits 3

# The worst path overall, and the ten worst endpoints
puts "==== worst path"
report_checks -path_delay max -format full -digits 3
puts "==== worst endpoints"
report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 -format end -digits 3
