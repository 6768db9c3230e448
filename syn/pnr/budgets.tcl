# Unit boundary timing of the full router, for the layout budgets
foreach lib $::env(FA_WC_LIBS) {
  read_liberty $lib
}
read_verilog $::env(FA_NETLIST)
link_design fa_router
read_sdc $::env(FA_SDC)
report_worst_slack -max
sta::find_requireds

set units {fa_mc_alloc fa_input_port fa_route_unit fa_crossbar fa_output_port
  fa_flush_unit fa_local_port fa_mgmt}

# Unit of a top-level instance, from its module name
proc unit_of {cell} {
  set module [get_property $cell ref_name]
  foreach unit $::units {
    if {$module eq $unit || [string first "${unit}\$" $module] == 0} {
      return $unit
    }
  }
  return ""
}

# Port name of the flat-port layout wrapper: interface array indices and bit
# indices dropped, and the interface instance names the wrappers shorten
proc flat_name {port} {
  regsub -all {\[[0-9]+\]} $port "" name
  regsub -all {[.]} $name "_" name
  regsub {^flush_src_} $name "flush_" name
  regsub {^table_port_} $name "table_" name
  return $name
}

proc path_time {pin kind} {
  set vertex [lindex [$pin vertices] 0]
  if {$vertex eq "" || $vertex eq "NULL"} {
    return ""
  }
  if {$kind eq "arrival"} {
    set path [sta::vertex_worst_arrival_path $vertex max]
  } else {
    set path [sta::vertex_worst_slack_path $vertex max]
  }
  if {$path eq "NULL"} {
    return ""
  }
  set value [$path $kind]
  if {abs($value) > 1e-6} {
    return ""
  }
  return [expr {$value * 1e12}]
}

# Arrival at the driver and required time at the loads outside (output) or
# inside (input) the unit, worst over the bits and instances of each wrapper
# port. A port whose net reaches a router pin is kept apart (peer "pin").
set instances {}
foreach cell [get_cells *] {
  set unit [unit_of $cell]
  if {$unit eq ""} {
    continue
  }
  set inst [get_full_name $cell]
  set unit_at($inst) $unit
  lappend instances $cell
}

foreach cell $instances {
  set inst [get_full_name $cell]
  set unit $unit_at($inst)
  foreach hpin [get_pins -of_objects $cell] {
    set port [flat_name [get_name [$hpin port]]]
    if {$port in {clk rst_n}} {
      continue
    }
    set direction [get_property $hpin direction]
    set arrival ""
    set driver ""
    set loads {}
    set ports {}
    set peer unit
    set iterator [$hpin connected_pin_iterator]
    while {[$iterator has_next]} {
      set pin [$iterator next]
      set name [get_full_name $pin]
      if {[$pin is_hierarchical]} {
        lappend ports $name [flat_name [get_name [$pin port]]]
        continue
      }
      if {[$pin is_top_level_port]} {
        set peer pin
      }
      if {[$pin is_driver]} {
        set arrival [path_time $pin arrival]
        set driver $name
      } elseif {[$pin is_load]} {
        set time [path_time $pin required]
        if {$time ne ""} {
          lappend loads $name $time
        }
      }
    }
    $iterator finish

    # Required time on this unit's side of the boundary
    set required ""
    foreach {name time} $loads {
      set inside [expr {[string first "$inst/" $name] == 0}]
      if {$inside == ($direction eq "input") && ($required eq "" || $time < $required)} {
        set required $time
      }
    }
    if {$arrival eq "" || $required eq ""} {
      continue
    }
    set key [list $unit $direction $port $peer]

    # Port of the driving unit, for an input
    set owner [lindex [split $driver /] 0]
    if {$direction eq "input" && [info exists unit_at($owner)]} {
      foreach {name driver_port} $ports {
        if {$name eq "$owner/[lindex [split $name /] end]" && [string first "$owner/" $name] == 0} {
          set from($key,[list $unit_at($owner) output $driver_port $peer]) 1
        }
      }
    }

    # Worst over bits and instances
    if {![info exists nets($key)]} {
      set nets($key) 0
      set late($key) $arrival
      set early($key) $required
      set where($key) $inst
    }
    incr nets($key)
    if {$arrival > $late($key)} {
      set late($key) $arrival
      set where($key) $inst
    }
    if {$required < $early($key)} {
      set early($key) $required
    }
  }
}

# Boundary time: the driver's share of the cycle on its worst path, where every
# unit keeps the fraction of the path it takes here and the path is scaled to
# the period less the uncertainty. A register output takes little of any path,
# but its layout adds a clock tree and an output buffer, so the driver of a path
# with slack keeps at least the floor (or half the slack, if less). An input
# takes the later of its own share and its driver's time.
set period 2500
set uncertainty 50
set floor 200
proc boundary {arrival required floored} {
  set cycle [expr {$::period - $::uncertainty}]
  set slack [expr {$required - $arrival}]
  set share [expr {$slack * $arrival / ($arrival + $cycle - $required)}]
  if {$floored && $slack > 0} {
    set share [expr {max($share, min($::floor, $slack / 2.0))}]
  }
  return [expr {$::uncertainty + $arrival + $share}]
}

foreach key [array names nets] {
  set floored [expr {[lindex $key 1] eq "output"}]
  set boundary_at($key) [boundary $late($key) $early($key) $floored]
}
foreach name [array names from] {
  lassign [split $name ,] key driver
  if {[info exists boundary_at($driver)] && $boundary_at($driver) > $boundary_at($key)} {
    set boundary_at($key) $boundary_at($driver)
  }
}

puts [format "%-15s %-6s %-22s %-4s %5s %8s %8s %8s %8s  %s" unit dir port peer nets \
  arrival required slack boundary "latest instance"]
foreach key [lsort [array names nets]] {
  lassign $key unit direction port peer
  puts [format "%-15s %-6s %-22s %-4s %5d %8.0f %8.0f %8.0f %8.0f  %s" $unit $direction \
    $port $peer $nets($key) $late($key) $early($key) [expr {$early($key) - $late($key)}] \
    $boundary_at($key) $where($key)]
}
