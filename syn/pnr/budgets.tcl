# Block boundary times of the router synthesized with the slice hierarchy kept
foreach lib $::env(FA_WC_LIBS) {
  read_liberty $lib
}
read_verilog $::env(FA_NETLIST)
link_design fa_router
read_sdc $::env(FA_SDC)
report_worst_slack -max

set period 2500
set uncertainty 50
set port_cost 40

# Layout block of a top-level instance. The east input slice stands for the
# four torus input slices and the east output slice for the four output slices.
proc block_of {inst} {
  set name [string map {\\ ""} $inst]
  if {[string match {g_input\[4\].*} $name]} {
    return fa_input_slice_local
  }
  switch -glob -- $name {
    "g_input*" { return fa_input_slice }
    "g_output*" { return fa_output_slice }
    "u_local_slice" { return fa_local_slice }
    "u_flush_unit" { return fa_flush_unit }
    "u_mgmt" { return fa_mgmt }
  }
  return ""
}

# Port name of the flat wrapper: indices dropped, interface and signal joined
proc flat_name {port} {
  regsub -all {\[[0-9]+\]} $port "" name
  regsub -all {[.]} $name "_" name
  return $name
}

# Top-level instance of a leaf pin, or nothing for a router pin
proc owner {pin} {
  if {[$pin is_top_level_port]} {
    return ""
  }
  return [lindex [split [get_full_name $pin] /] 0]
}

# Boundary time of the worst path through a net, at the crossing that leaves
# the driver. The path is cut into one segment per block it passes, and every
# block keeps its share of the path: its own delay plus a fixed cost for each
# of its ports on the path (port buffer and wire), scaled so that the blocks
# together fill the period less the uncertainty. The router's own input and
# output delays at its pins are kept as they are.
proc path_boundary {through driver} {
  set ends [find_timing_paths -through $through -path_delay max]
  if {[llength $ends] == 0} {
    return ""
  }
  set end [lindex $ends 0]

  # Blocks on the path and the arrival at the last pin in each
  set owners {}
  set arrivals {}
  set cut ""
  set previous ""
  foreach point [get_property $end points] {
    set pin [get_property $point pin]
    set here [owner $pin]
    if {[llength $owners] == 0 || $here ne [lindex $owners end]} {
      if {$previous eq $driver && $cut eq ""} {
        set cut [expr {[llength $owners] - 1}]
      }
      lappend owners $here
      lappend arrivals 0
    }
    lset arrivals end [get_property $point arrival]
    set previous [get_full_name $pin]
  }
  if {$cut eq ""} {
    return ""
  }

  # Delay of each segment, the last one up to its required time
  set cycle [expr {$::period - $::uncertainty}]
  set count [llength $owners]
  set delays {}
  set before 0.0
  foreach arrival $arrivals {
    lappend delays [expr {$arrival - $before}]
    set before $arrival
  }
  lset delays end [expr {[lindex $delays end] + $cycle - [$end data_required_time] * 1e12}]

  set fixed 0.0
  set scaled 0.0
  set shares {}
  for {set i 0} {$i < $count} {incr i} {
    set delay [lindex $delays $i]
    if {[lindex $owners $i] eq ""} {
      set fixed [expr {$fixed + $delay}]
      lappend shares [list pin $delay]
    } else {
      set ports [expr {($i > 0) + ($i < $count - 1)}]
      set share [expr {$delay + $ports * $::port_cost}]
      set scaled [expr {$scaled + $share}]
      lappend shares [list block $share]
    }
  }
  set factor [expr {($cycle - $fixed) / $scaled}]
  set time $::uncertainty
  foreach entry [lrange $shares 0 $cut] {
    lassign $entry kind share
    if {$kind eq "block"} {
      set share [expr {$share * $factor}]
    }
    set time [expr {$time + $share}]
  }
  return $time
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

set instances {}
foreach cell [get_cells *] {
  set inst [get_full_name $cell]
  set block [block_of $inst]
  if {$block ne ""} {
    set block_at($inst) $block
    lappend instances $cell
  }
}
if {[llength $instances] != 12} {
  puts "ERROR: [llength $instances] slice instances found, 12 expected"
  exit 1
}
sta::find_requireds

# Arrival at the driver and required time on this block's side, for the bit of
# each flat port of each instance with the least slack. A net that reaches a
# router pin is marked as a pin port.
foreach cell $instances {
  set inst [get_full_name $cell]
  set block $block_at($inst)
  foreach hpin [get_pins -of_objects $cell] {
    set port [flat_name [get_name [$hpin port]]]
    if {$port eq "clk"} {
      continue
    }
    set direction [get_property $hpin direction]
    set key [list $block $direction $port]
    set arrival ""
    set driver ""
    set required ""
    set peer 0
    set others {}
    set iterator [$hpin connected_pin_iterator]
    while {[$iterator has_next]} {
      set pin [$iterator next]
      if {[$pin is_hierarchical]} {
        lappend others [get_full_name $pin] [flat_name [get_name [$pin port]]]
        continue
      }
      if {[$pin is_top_level_port]} {
        set peer 1
      }
      set name [get_full_name $pin]
      set inside [expr {[string first "$inst/" $name] == 0}]
      if {[$pin is_driver]} {
        set arrival [path_time $pin arrival]
        set driver $name
      } elseif {[$pin is_load] && $inside == ($direction eq "input")} {
        set time [path_time $pin required]
        if {$time ne "" && ($required eq "" || $time < $required)} {
          set required $time
        }
      }
    }
    $iterator finish
    if {$peer} {
      set pin_port($key) 1
    }
    set bits($key) [expr {[info exists bits($key)] ? $bits($key) + 1 : 1}]
    if {$arrival eq "" || $required eq ""} {
      continue
    }
    set ikey [list $inst $direction $port]
    set slack [expr {$required - $arrival}]
    if {![info exists worst($ikey)] || $slack < [lindex $worst($ikey) 0]} {
      set worst($ikey) [list $slack $hpin $driver $arrival $required]
    }
    set owner [lindex [split $driver /] 0]
    if {$direction eq "input" && [info exists block_at($owner)]} {
      foreach {name driver_port} $others {
        if {[string first "$owner/" $name] == 0} {
          set feeder($ikey) [list $owner output $driver_port]
        }
      }
    }
  }
}

# Boundary time of each instance port from its worst bit. An input takes the
# later of its own time and that of the output that drives it.
foreach ikey [array names worst] {
  lassign $worst($ikey) slack hpin driver arrival required
  set time [path_boundary $hpin $driver]
  if {$time ne ""} {
    set at($ikey) $time
  }
}
foreach ikey [array names feeder] {
  set okey $feeder($ikey)
  if {[info exists at($ikey)] && [info exists at($okey)] && $at($okey) > $at($ikey)} {
    set at($ikey) $at($okey)
  }
}

# Table of the worst instance per block port, and the same times rounded to
# 10 ps in the form of the budget table of the layout constraints. A port that
# reaches a router pin keeps the router's own constraints there ("pin"), and an
# untimed port is left to the default.
puts [format "%-21s %-6s %-22s %5s %8s %8s %8s %8s  %s" block dir port bits \
  arrival required slack boundary "worst instance"]
foreach key [lsort [array names bits]] {
  lassign $key block direction port
  set time ""
  foreach ikey [array names at] {
    lassign $ikey inst idirection iport
    if {$iport ne $port || $idirection ne $direction || $block_at($inst) ne $block} {
      continue
    }
    if {$time eq "" || ($direction eq "input" ? $at($ikey) > $time : $at($ikey) < $time)} {
      set time $at($ikey)
      set where $inst
      lassign $worst($ikey) slack hpin driver arrival required
    }
  }
  set short [expr {$direction eq "input" ? "in" : "out"}]
  if {[info exists pin_port($key)]} {
    dict set table($block,$short) $port pin
  } elseif {$time ne ""} {
    dict set table($block,$short) $port [expr {int(round($time / 10.0)) * 10}]
  }
  set kind [expr {[info exists pin_port($key)] ? "pin" : ""}]
  if {$time eq ""} {
    puts [format "%-21s %-6s %-22s %5d %8s %8s %8s %8s  %s" $block $direction $port \
      $bits($key) - - - untimed $kind]
    continue
  }
  puts [format "%-21s %-6s %-22s %5d %8.0f %8.0f %8.0f %8.0f  %s %s" $block $direction $port \
    $bits($key) $arrival $required [expr {$required - $arrival}] $time $where $kind]
}

puts ""
foreach name [lsort [array names table]] {
  puts "set budget($name) \{"
  set row " "
  dict for {port time} $table($name) {
    if {[string length "$row  $port $time"] > 80} {
      puts $row
      set row " "
    }
    append row "  $port $time"
  }
  puts $row
  puts "\}"
}
