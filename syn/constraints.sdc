# ak_pdc timing constraints

set clock_period 2222
set clock_port ak_clk

create_clock -name ak_clk -period $clock_period [get_ports $clock_port]
set data_inputs [all_inputs -no_clocks]

# Block ports
# The specification gives no board timing, so a block port gives the logic
# outside 20% of the period at most and 5% at least (hold). The block's reset
# input is asynchronous and only reaches the synchronizer, which takes care of
# its release, so it is not timed.
if {$::env(DESIGN_NAME) eq "ak_pdc"} {
  set io_max [expr {$clock_period * 0.20}]
  set io_min [expr {$clock_period * 0.05}]
  set_input_delay -max $io_max -clock ak_clk $data_inputs
  set_input_delay -min $io_min -clock ak_clk $data_inputs
  set_output_delay -max $io_max -clock ak_clk [all_outputs]
  set_output_delay -min $io_min -clock ak_clk [all_outputs]
  set_false_path -from [get_ports ak_rst_n]
} else {
  # Take unit port delays from a virtual clock late by the unit's own tree
  # Inside ak_pdc the register on the far side of a unit port hangs off a tree
  # like the unit's own. Taken from the clock port, every input of a unit layout
  # would arrive early by the whole insertion delay, and hold repair would
  # buffer every input path. The latency is 0 while the clock is ideal, and
  # after clock-tree synthesis syn/cts_latency.tcl sets it to the mean insertion
  # delay of the unit's tree at the slow corner.
  create_clock -name ak_clk_unit -period $clock_period
  set_clock_latency -source 0 [get_clocks ak_clk_unit]

  # Split every path between two units in half
  # The unit on each side gets half the period less half the skew between the
  # two trees, so the two shares of a path add up to one period less the skew,
  # and a path through a third unit is left no time at all. The minimum delays
  # are 0 because each side must hold its own half of the path.
  set tree_skew 100
  set io_max [expr {$clock_period * 0.50}]
  set_input_delay -max $io_max -clock ak_clk_unit $data_inputs
  set_input_delay -min 0 -clock ak_clk_unit $data_inputs
  set_output_delay -max $io_max -clock ak_clk_unit [all_outputs]
  set_output_delay -min 0 -clock ak_clk_unit [all_outputs]
  foreach {from to} {ak_clk_unit ak_clk ak_clk ak_clk_unit ak_clk_unit ak_clk_unit} {
    set_clock_uncertainty -from [get_clocks $from] -to [get_clocks $to] [expr {$tree_skew / 2.0}]
  }

  # Keep the block's ports that a unit drives or reads at the block's budget
  set block_inputs [get_ports -quiet {ak_*_i ak_link_data ak_link_valid ak_zone_tready ak_l1a_* ak_ro_tready}]
  set block_outputs [get_ports -quiet {ak_*_o ak_zone_tvalid ak_zone_tdata ak_zone_tlast ak_ro_tvalid ak_ro_tdata ak_ro_tlast}]
  if {[llength $block_inputs] > 0} {
    set_input_delay -max [expr {$clock_period * 0.20}] -clock ak_clk_unit $block_inputs
    set_input_delay -min [expr {$clock_period * 0.05}] -clock ak_clk_unit $block_inputs
  }
  if {[llength $block_outputs] > 0} {
    set_output_delay -max [expr {$clock_period * 0.20}] -clock ak_clk_unit $block_outputs
    set_output_delay -min [expr {$clock_period * 0.05}] -clock ak_clk_unit $block_outputs
  }

  # Give the reset tree the period less a register's delay
  # Every unit's ak_rst_n comes straight from its own copy of the synchronizer's
  # last stage, which is placed at the unit's edge.
  set_input_delay -max [expr {$clock_period * 0.10}] -clock ak_clk_unit [get_ports ak_rst_n]
  set_input_delay -min 0 -clock ak_clk_unit [get_ports ak_rst_n]
}
