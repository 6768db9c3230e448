# Block boundary times of the router synthesized with the slice hierarchy kept
foreach lib $::env(FA_WC_LIBS) {
  read_liberty $lib
}
read_verilog $::env(FA_NETLIST)
link_design fa_router
read_sdc $::env(FA_SDC)
report_worst_slack -max
sta::find_requireds

set period 2500
set uncertainty 50
set floor 200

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

# Share of the cycle up to the boundary on the worst path through it. Each side
# keeps the fraction of the path it takes, and the path is scaled to the period
# less the uncertainty. The driver of a path with slack keeps at least the floor
# (or half the slack, if less) for its clock tree and output buffer.
proc boundary {arrival required floored} {
  set cycle [expr {$::period - $::uncertainty}]
  set slack [expr {$required - $arrival}]
  set share [expr {$slack * $arrival / ($arrival + $cycle - $required)}]
  if {$floored && $slack > 0} {
    set share [expr {max($share, min($::floor, $slack / 2.0))}]
  }
  return [expr {$::uncertainty + $arrival + $share}]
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

# Arrival at the driver and required time on this block's side, worst over the
# bits of each flat port of each instance. A net that reaches a router pin is
# marked as a pin port.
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
    if {![info exists late($ikey)] || $arrival > $late($ikey)} {
      set late($ikey) $arrival
    }
    if {![info exists early($ikey)] || $required < $early($ikey)} {
      set early($ikey) $required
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

# Boundary time of each instance port. An output's driver keeps the floor. An
# input takes the later of its own time and that of the driving output.
foreach ikey [array names late] {
  set at($ikey) [boundary $late($ikey) $early($ikey) [expr {[lindex $ikey 1] eq "output"}]]
}
foreach ikey [array names feeder] {
  set okey $feeder($ikey)
  if {[info exists at($okey)] && $at($okey) > $at($ikey)} {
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
  set worst ""
  foreach ikey [array names at] {
    lassign $ikey inst idirection iport
    if {$iport ne $port || $idirection ne $direction || $block_at($inst) ne $block} {
      continue
    }
    set time $at($ikey)
    if {$worst eq "" || ($direction eq "input" ? $time > $worst : $time < $worst)} {
      set worst $time
      set where $inst
      set arrival $late($ikey)
      set required $early($ikey)
    }
  }
  set short [expr {$direction eq "input" ? "in" : "out"}]
  if {[info exists pin_port($key)]} {
    dict set table($block,$short) $port pin
  } elseif {$worst ne ""} {
    dict set table($block,$short) $port [expr {int(round($worst / 10.0)) * 10}]
  }
  set kind [expr {[info exists pin_port($key)] ? "pin" : ""}]
  if {$worst eq ""} {
    puts [format "%-21s %-6s %-22s %5d %8s %8s %8s %8s  %s" $block $direction $port \
      $bits($key) - - - untimed $kind]
    continue
  }
  puts [format "%-21s %-6s %-22s %5d %8.0f %8.0f %8.0f %8.0f  %s %s" $block $direction $port \
    $bits($key) $arrival $required [expr {$required - $arrival}] $worst $where $kind]
}

puts ""
foreach name [lsort [array names table]] {
  set line "set budget($name) \{"
  set entries {}
  dict for {port time} $table($name) {
    lappend entries "$port $time"
  }
  set text "  [join $entries {  }]"
  puts "set budget($name) \{"
  set row " "
  foreach entry $entries {
    if {[string length "$row  $entry"] > 80} {
      puts $row
      set row " "
    }
    append row "  $entry"
  }
  puts $row
  puts "\}"
}
