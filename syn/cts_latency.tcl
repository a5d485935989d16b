# Unit port delays from the unit's own tree

# Pick the register clock pin nearest the mean insertion delay at the slow corner
set pins {}
set sum 0.0
foreach pin [all_registers -clock_pins] {
  if {[string first "\\" [get_full_name $pin]] >= 0} {
    continue
  }
  set arrival [get_property $pin arrival_max_rise]
  lappend pins [list $pin $arrival]
  set sum [expr {$sum + $arrival}]
}
if {[llength $pins] == 0} {
  error "no register clock pins to measure the insertion delay on"
}
set mean [expr {$sum / [llength $pins]}]
set reference {}
foreach entry $pins {
  lassign $entry pin arrival
  if {$reference eq {} || abs($arrival - $mean) < abs($best - $mean)} {
    set reference $pin
    set best $arrival
  }
}
set name [get_full_name $reference]
puts [format "ak_clk mean insertion delay %.1f ps over %d register clock pins, reference pin %s at %.1f ps (WC) and %.1f ps (BC)" \
  $mean [llength $pins] $name $best [get_property $reference arrival_min_rise]]
set file [open $::env(AK_REFERENCE_FILE) w]
puts $file $name
close $file

# Issue every port delay again relative to the reference pin
# The delays are read back through write_sdc so that the budgets stay written
# once, in syn/constraints.sdc.
set before $::env(RESULTS_DIR)/4_ports_ideal.sdc
set after $::env(RESULTS_DIR)/4_ports_reference.sdc
write_sdc -no_timestamp $before
set in [open $before]
set out [open $after w]
set count 0
foreach line [split [read $in] "\n"] {
  if {[regexp {^set_(input|output)_delay } $line]} {
    if {![regsub { -add_delay } $line " -add_delay -reference_pin \[get_pins {$name}\] " line]} {
      error "unparsed port delay: $line"
    }
    puts $out $line
    incr count
  }
}
close $in
close $out
if {$count == 0} {
  error "no port delays found in $before"
}
unset_input_delay -clock ak_clk [all_inputs]
unset_output_delay -clock ak_clk [all_outputs]
source $after
puts "issued $count port delays relative to $name"

# Repair timing as the flow does after clock-tree synthesis, with recovery and removal timed
set ::sta_recovery_removal_checks_enabled 1
repair_timing_helper
detailed_placement
check_placement -verbose
