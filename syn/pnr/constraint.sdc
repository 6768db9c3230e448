# Unit constraints: the router clock, and port delays budgeted from the full router
set unit $::env(FA_UNIT)
set clk_period 2500
set clk_name clk
set uncertainty 50

# Every port between two units gets a boundary time T on the router clock (ps).
# The driver gets an output delay of period - T and the receiver an input delay
# of T - uncertainty. The uncertainty is then charged once per register to
# register path, at the launching unit, and not again in each unit the path
# passes through.
#
# Boundary times on the allocator path, in its order: input port register,
# allocator, slot read in the input port, crossbar, output register. The full
# router after make synth arrives at 2163 ps on this path (slack 268 ps), and
# the allocator alone needs about 1400 ps at the slow corner. The slack is
# shared among the units in proportion to their delay.
set t_alloc_in  300
set t_alloc_out 1850
set t_slot_read 2100
set t_xbar_out  2250

# Other ports between units split the cycle 1000/1500 between the driver and
# the receiver.
set t_default 1000

# Router pins keep the budget of the full router's constraints
set pin_in  500
set pin_out 500

# Minimum delays. A neighbouring register sits behind a clock tree of about
# the same insertion delay as ours (three buffer levels, about 100 ps at the
# fast corner), so it launches no earlier than that plus its clock to output.
# Leaving the insertion delay out made hold repair pad every input path of the
# allocator with buffers.
set in_min 120
set out_min -10

# Boundary time per unit and port, first match wins: {direction pattern time}.
# A time of "pin" marks a router pin.
set budget(fa_mc_alloc) [list \
  in  *                $t_alloc_in \
  out *                $t_alloc_out]
set budget(fa_input_port) [list \
  in  link_*           pin \
  in  slot_*           $t_alloc_out \
  out link_*           pin \
  out slot_sel_flit    $t_slot_read \
  out slot_*           $t_alloc_in]
set budget(fa_route_unit) [list]
set budget(fa_crossbar) [list \
  in  xbar_*           $t_alloc_out \
  in  slot_*           $t_slot_read \
  out *                $t_xbar_out]
set budget(fa_output_port) [list \
  in  out_send_*       $t_xbar_out \
  in  link_*           pin \
  out out_cred_*       $t_alloc_in \
  out out_mark_last    $t_alloc_in \
  in  out_enter_wait   $t_alloc_out \
  in  up_*             pin \
  out up_*             pin \
  out link_*           pin]
set budget(fa_flush_unit) [list \
  out tok_*            $t_alloc_in]
set budget(fa_local_port) [list \
  in  ej_push_*        $t_xbar_out \
  in  inj_t*           pin \
  in  ej_tready        pin \
  in  link_*           pin \
  out ej_room          $t_alloc_in \
  out ej_t*            pin \
  out inj_tready       pin \
  out release_*        pin \
  out link_*           pin]
set budget(fa_mgmt) [list \
  in  mq_push_*        $t_xbar_out \
  in  p*               pin \
  out mq_room          $t_alloc_in \
  out p*               pin]

# Ports of every unit, ahead of its own list. The configuration comes straight
# from registers of the management unit, and the error increments only feed
# the small group adders in front of the error counter registers, so a unit
# that passes configuration through to an error increment keeps most of the
# cycle for it.
set common_budget [list \
  in  cfg*             150 \
  out err*             1500]

proc boundary {unit direction name} {
  foreach {dir pattern time} [concat $::common_budget $::budget($unit)] {
    if {$dir eq $direction && [string match $pattern $name]} {
      return $time
    }
  }
  return $::t_default
}

# The crossbar has no register, so it is timed against a virtual clock
if {[llength [get_ports -quiet clk]] > 0} {
  create_clock -name $clk_name -period $clk_period [get_ports clk]
} else {
  create_clock -name $clk_name -period $clk_period
}
set_clock_uncertainty $uncertainty [get_clocks $clk_name]

foreach port [all_inputs] {
  set name [get_name $port]
  if {$name eq "clk"} {
    continue
  }
  set time [boundary $unit in $name]
  if {$time eq "pin"} {
    set delay $pin_in
  } else {
    set delay [expr {$time - $uncertainty}]
  }
  set_input_delay -max $delay -clock $clk_name $port
  set_input_delay -min $in_min -clock $clk_name $port
}
foreach port [all_outputs] {
  set name [get_name $port]
  set time [boundary $unit out $name]
  if {$time eq "pin"} {
    set delay $pin_out
  } else {
    set delay [expr {$clk_period - $time}]
  }
  set_output_delay -max $delay -clock $clk_name $port
  set_output_delay -min $out_min -clock $clk_name $port
}
