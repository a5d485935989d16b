# ak_pdc netlist timing report

# Load the netlist at the slow corner as the flow does
source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# Time data pins only. The reset tree is not buffered before placement, so
# recovery and removal checks are left to the layout.
set sta_recovery_removal_checks_enabled 0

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
foreach end $ends {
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
puts "worst [format %.1f [expr {[[lindex $ends 0] slack] * 1e12}]]"

# Twenty worst paths, one per register bus, with start point and logic depth
puts "== Worst paths"
puts [format "%-10s %8s %6s  %s -> %s" unit slack depth start end]
array set seen {}
set listed 0
foreach end $ends {
  if {$listed == 20} {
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
