# ak_pdc netlist timing report

# Load the netlist at the slow corner as the flow does
source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# Time recovery and removal too
# The reset trees are not buffered before placement, so their slack here
# mostly shows the fan-out that the layout has to buffer.
set ::sta_recovery_removal_checks_enabled 1

# Name the unit of a cell or pin by its top-level instance. The links' units
# sit in u_front[N].u_link, are named by their instance there and are counted
# together over the links. Cells of ak_link itself count as u_link, and the
# units keep their names if the flow flattens ak_link.
proc unit_of {name} {
  set parts [split [string map {"\\" ""} $name] "/"]
  if {[llength $parts] < 2} {
    return "(top)"
  }
  set unit [lindex $parts 0]
  regsub {^u_front\[[0-9]+\]\.(u_link\.)?} $unit "" unit
  if {$unit eq "u_link" && [llength $parts] > 2} {
    set unit [lindex $parts 1]
  }
  return $unit
}

proc unit_of_pin {pin} {
  set name [get_full_name $pin]
  if {[string first "/" $name] < 0} {
    return "(ports)"
  }
  return [unit_of [string range $name 0 [expr {[string last "/" $name] - 1}]]]
}

# Count cells and macros per unit
set total 0
set macros 0
array set cells {}
array set blocks {}
foreach inst [[ord::get_db_block] getInsts] {
  set unit [unit_of [$inst getName]]
  if {![info exists cells($unit)]} {
    set cells($unit) 0
    set blocks($unit) 0
  }
  incr cells($unit)
  incr total
  if {[[$inst getMaster] isBlock]} {
    incr blocks($unit)
    incr macros
  }
}
puts "== Cells"
puts [format "%-12s %8s %7s" unit cells macros]
foreach unit [lsort [array names cells]] {
  puts [format "%-12s %8d %7d" $unit $cells($unit) $blocks($unit)]
}
puts [format "%-12s %8d %7d" total $total $macros]

# Worst setup slack per unit, by endpoint
set ends [find_timing_paths -path_delay max -group_path_count 1000000 \
  -endpoint_path_count 1 -sort_by_slack]
array set worst {}
array set failing {}
set data_ends {}
foreach end $ends {
  if {[$end check_role] eq "recovery"} {
    continue
  }
  lappend data_ends $end
  set unit [unit_of_pin [$end pin]]
  set slack [$end slack]
  if {![info exists worst($unit)] || $slack < $worst($unit)} {
    set worst($unit) $slack
  }
  if {![info exists failing($unit)]} {
    set failing($unit) 0
  }
  if {$slack < 0} {
    incr failing($unit)
  }
}
puts "== Setup slack (ps, slow corner)"
puts [format "%-12s %10s %8s" unit worst failing]
foreach unit [lsort [array names worst]] {
  puts [format "%-12s %10.1f %8d" $unit [expr {$worst($unit) * 1e12}] $failing($unit)]
}
puts "worst [format %.1f [expr {[[lindex $data_ends 0] slack] * 1e12}]]"

# List paths one per register bus, with start point and logic depth
proc list_paths {ends limit} {
  puts [format "%-10s %8s %6s  %s -> %s" unit slack depth start end]
  array set seen {}
  set listed 0
  foreach end $ends {
    if {$listed == $limit} {
      break
    }
    set pins [[$end path] pins]
    set start [get_full_name [lindex $pins end]]
    set depth 0
    if {$start eq "ak_clk"} {
      regsub {/[^/]*$} [get_full_name [lindex $pins end-1]] "" start
      set depth -1
    }
    set finish [get_full_name [$end pin]]
    regsub -all {\[[0-9]+\]} "$start $finish" {[]} bus
    if {[info exists seen($bus)]} {
      continue
    }
    set seen($bus) 1
    incr listed
    foreach pin $pins {
      if {[get_property $pin direction] eq "output" && ![$pin is_top_level_port]} {
        incr depth
      }
    }
    puts [format "%-10s %8.1f %6d  %s -> %s" [unit_of_pin [$end pin]] \
      [expr {[$end slack] * 1e12}] $depth $start $finish]
  }
}

puts "== Worst paths"
list_paths $data_ends 20

# Worst paths from input ports and to output ports
set inputs [all_inputs -no_clocks]
puts "== Input port paths"
list_paths [find_timing_paths -path_delay max -from $inputs -group_path_count 100000 \
  -endpoint_path_count 1 -sort_by_slack] 20
puts "== Output port paths"
list_paths [find_timing_paths -path_delay max -to [all_outputs] -group_path_count 100000 \
  -endpoint_path_count 1 -sort_by_slack] 20

# Every path from an input port straight to an output port, one per bus pair
puts "== Port to port paths"
list_paths [find_timing_paths -path_delay max -from $inputs -to [all_outputs] \
  -group_path_count 1000000 -endpoint_path_count 1000 -unique_paths_to_endpoint \
  -sort_by_slack] 1000000

# Worst recovery and removal slack per unit
puts "== Recovery and removal (ps, slow corner)"
puts [format "%-12s %10s %10s" unit recovery removal]
set async_pins [all_registers -async_pins]
array set reset_slack {}
foreach {delay column} {max 0 min 1} {
  foreach end [find_timing_paths -path_delay $delay -to $async_pins -group_path_count 1000000 \
    -endpoint_path_count 1] {
    set unit [unit_of_pin [$end pin]]
    set slack [expr {[$end slack] * 1e12}]
    if {![info exists reset_slack($unit,$column)] || $slack < $reset_slack($unit,$column)} {
      set reset_slack($unit,$column) $slack
    }
  }
}
set units {}
foreach key [array names reset_slack] {
  lappend units [lindex [split $key ","] 0]
}
foreach unit [lsort -unique $units] {
  set row {}
  foreach column {0 1} {
    if {[info exists reset_slack($unit,$column)]} {
      lappend row [format "%.1f" $reset_slack($unit,$column)]
    } else {
      lappend row none
    }
  }
  puts [format "%-12s %10s %10s" $unit {*}$row]
}
