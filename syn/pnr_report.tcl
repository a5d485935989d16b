# Layout report of one unit

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set ::sta_recovery_removal_checks_enabled 1
set_propagated_clock [all_clocks]

# Take parasitics from extraction where the flow ran it
if {[file exists $::env(RESULTS_DIR)/6_final.spef]} {
  read_spef $::env(RESULTS_DIR)/6_final.spef
  set parasitics extracted
} else {
  estimate_parasitics -global_routing
  set parasitics global_routing
}

# Name the tree and the clock latency of the port delays at each corner
set reference_file [open $::env(AK_REFERENCE_FILE)]
set reference [get_pins [string trim [read $reference_file]]]
close $reference_file
sta::find_timing_cmd 1
puts "== Stamp"
puts "stamp $::env(AK_STAMP)"
puts "commit $::env(AK_COMMIT)"
puts "reference_pin [get_full_name $reference]"
puts [format "latency_WC %.1f" [get_property $reference arrival_max_rise]]
puts [format "latency_BC %.1f" [get_property $reference arrival_min_rise]]

# Join names, none for an empty list
proc ak_list {names} {
  if {[llength $names] == 0} {
    return none
  }
  return [join $names ,]
}

# Name the clock of the worst setup path at each corner
puts "== Constraints"
foreach corner {WC BC} {
  set ends [find_timing_paths -path_delay max -corner $corner -group_path_count 1 \
    -endpoint_path_count 1 -sort_by_slack]
  if {[llength $ends] == 0 || [set clock [[lindex $ends 0] target_clk]] eq "NULL"} {
    error "no clock times a setup path at the $corner corner"
  }
  puts "clock_$corner [get_name $clock]"
  puts [format "period_%s %.1f" $corner [get_property $clock period]]
  puts "clock_port_$corner [ak_list [lmap pin [get_property $clock sources] {get_full_name $pin}]]"
}

# List the ports that lack a minimum or a maximum delay
# The delays are read back through write_sdc, because this OpenSTA has no
# command that returns the delays set on a port.
set sdc_file $::env(REPORTS_DIR)/ak_pnr_ports.sdc
write_sdc -no_timestamp $sdc_file
set sdc [open $sdc_file]
set bounds {}
foreach line [split [read $sdc] "\n"] {
  if {[regexp {^set_(?:input|output)_delay (.*) \[get_ports \{(.*)\}\]$} $line -> options port]} {
    set given [regexp -all -inline -- {-m(?:in|ax)\M} $options]
    if {[llength $given] == 0} {
      set given {-min -max}
    }
    foreach bound $given {
      dict set bounds $port $bound 1
    }
  }
}
close $sdc
set ports [concat [all_inputs -no_clocks] [all_outputs]]
set no_min {}
set no_max {}
foreach port $ports {
  set name [get_full_name $port]
  if {![dict exists $bounds $name -min]} {
    lappend no_min $name
  }
  if {![dict exists $bounds $name -max]} {
    lappend no_max $name
  }
}
puts "ports [llength $ports]"
puts "no_min_delay [ak_list $no_min]"
puts "no_max_delay [ak_list $no_max]"

# List the unconstrained endpoints
# The flags of check_timing_cmd are those of check_setup in order, with only
# -unconstrained_endpoints set.
set unconstrained {}
foreach check [sta::check_timing_cmd 0 0 0 0 1 0 0] {
  lappend unconstrained {*}[lrange $check 1 end]
}
puts "unconstrained [ak_list $unconstrained]"

# Count cells, macros and area
set block [ord::get_db_block]
set cells 0
set macros 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] eq "CORE_WELLTAP"} {
    continue
  }
  incr cells
  if {[$master isBlock]} {
    incr macros
  }
  set area [expr {$area + [$master getWidth] * [$master getHeight]}]
}
set dbu [$block getDbUnitsPerMicron]
puts "== Cells"
puts "cells $cells"
puts "macros $macros"
puts [format "area_um2 %.1f" [expr {$area / $dbu / $dbu}]]

# Report worst slack per corner
puts "== Slack"
puts "parasitics $parasitics"
foreach corner {WC BC} {
  puts [format "setup_%s %.1f" $corner [sta::worst_slack -max -corner $corner]]
  puts [format "hold_%s %.1f" $corner [sta::worst_slack -min -corner $corner]]
}

# Report worst recovery and removal slack per corner, none where no check was found
set async_pins [all_registers -async_pins]
foreach corner {WC BC} {
  foreach {delay check} {max recovery min removal} {
    set ends [find_timing_paths -path_delay $delay -corner $corner -to $async_pins \
      -group_path_count 1 -endpoint_path_count 1 -sort_by_slack]
    set slack none
    if {[llength $ends] > 0 && [[lindex $ends 0] check_role] eq $check} {
      set slack [format "%.1f" [expr {[[lindex $ends 0] slack] * 1e12}]]
    }
    puts "${check}_$corner $slack"
  }
}

# Count signal nets and those with no routed wire
set nets 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] ne "SIGNAL"} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts "== Routing"
puts "nets $nets"
puts "unrouted $unrouted"
puts "== End"
