# Unit clock latency from its own tree

# Measure the mean insertion delay at the slow corner
set sum 0.0
set sinks 0
foreach pin [all_registers -clock_pins] {
  set sum [expr {$sum + [get_property $pin arrival_max_rise]}]
  incr sinks
}
if {$sinks == 0} {
  error "no register clock pins to measure the insertion delay on"
}
set latency [format "%.1f" [expr {$sum / $sinks}]]
puts "ak_clk insertion delay $latency ps, mean over $sinks register clock pins at the slow corner"
set file [open $::env(AK_LATENCY_FILE) w]
puts $file $latency
close $file

# Move the unit port clock to the measured latency
set_clock_latency -source $latency [get_clocks ak_clk_unit]

# Repair timing as the flow does after clock-tree synthesis, with recovery and removal timed
set ::sta_recovery_removal_checks_enabled 1
repair_timing_helper
detailed_placement
check_placement -verbose
