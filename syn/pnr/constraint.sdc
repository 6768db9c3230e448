# Unit constraints: the router clock, and port delays budgeted from the full router
set unit $::env(FA_UNIT)
set clk_period 2500
set clk_name clk

# Delays in ps. A port between two units is given one boundary time T on the
# router clock: the driver gets an output delay of period - T and the receiver
# an input delay of T. Ports not listed below use the default pair, which
# splits the cycle 1000/1500 between driver and receiver.
set default_in_max 1000
set default_out_max 1500

# Minimum delays: a neighbouring register launches no earlier than its clock to
# output at the fast corner, and a receiving register needs its hold time.
set in_min 20
set out_min -10

# Boundary times on the allocator path (register, allocator, slot read,
# crossbar, output register), from the full router's worst path
set t_alloc_in  250
set t_alloc_out 1650
set t_slot_read 1950
set t_xbar_out  2150

# Router pins keep the top-level budget
set t_pin_in  500
set t_pin_out 500

# Per unit: {direction port-pattern max-delay}, first match wins
set budget(fa_mc_alloc) [list \
  in  *            $t_alloc_in \
  out *            [expr {$clk_period - $t_alloc_out}]]
set budget(fa_input_port) [list \
  in  link_*       $t_pin_in \
  in  slot_*       $t_alloc_out \
  out link_*       $t_pin_out \
  out slot_sel_flit [expr {$clk_period - $t_slot_read}] \
  out slot_*       [expr {$clk_period - $t_alloc_in}]]
set budget(fa_crossbar) [list \
  in  xbar_*       $t_alloc_out \
  in  slot_*       $t_slot_read \
  out *            [expr {$clk_period - $t_xbar_out}]]
set budget(fa_output_port) [list \
  in  out_send_*   $t_xbar_out \
  in  link_*       $t_pin_in \
  out out_cred_*   [expr {$clk_period - $t_alloc_in}] \
  out link_*       $t_pin_out]
set budget(fa_route_unit) [list]
set budget(fa_flush_unit) [list \
  out tok_*        [expr {$clk_period - $t_alloc_in}]]
set budget(fa_local_port) [list \
  in  ej_push_*    $t_xbar_out \
  in  inj_t*       $t_pin_in \
  in  ej_tready    $t_pin_in \
  in  link_*       $t_pin_in \
  out ej_room      [expr {$clk_period - $t_alloc_in}] \
  out ej_t*        $t_pin_out \
  out inj_tready   $t_pin_out \
  out release_*    $t_pin_out \
  out link_*       $t_pin_out]
set budget(fa_mgmt) [list \
  in  mq_push_*    $t_xbar_out \
  in  p*           $t_pin_in \
  out mq_room      [expr {$clk_period - $t_alloc_in}] \
  out p*           $t_pin_out]

# The crossbar has no register, so it is timed against a virtual clock
if {[llength [get_ports -quiet clk]] > 0} {
  create_clock -name $clk_name -period $clk_period [get_ports clk]
} else {
  create_clock -name $clk_name -period $clk_period
}
set_clock_uncertainty 50 [get_clocks $clk_name]

proc port_budget {unit direction name default} {
  foreach {dir pattern delay} $::budget($unit) {
    if {$dir eq $direction && [string match $pattern $name]} {
      return $delay
    }
  }
  return $default
}

foreach port [all_inputs] {
  set name [get_name $port]
  if {$name eq "clk"} {
    continue
  }
  set delay [port_budget $unit in $name $default_in_max]
  set_input_delay -max $delay -clock $clk_name $port
  set_input_delay -min $in_min -clock $clk_name $port
}
foreach port [all_outputs] {
  set name [get_name $port]
  set delay [port_budget $unit out $name $default_out_max]
  set_output_delay -max $delay -clock $clk_name $port
  set_output_delay -min $out_min -clock $clk_name $port
}
