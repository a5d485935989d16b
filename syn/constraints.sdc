# ak_pdc timing constraints

set clock_period 2222
set clock_port ak_clk

create_clock -name ak_clk -period $clock_period [get_ports $clock_port]

# Port budgets
# The specification gives no board timing, so a block port gives the logic
# outside 20% of the period at most and 5% at least (hold). A unit laid out on
# its own meets other units at its ports, so it takes the budget of the
# interfaces between units in the unit plan: 30% of the period outside at
# most and 5% at least.
if {$::env(DESIGN_NAME) eq "ak_pdc"} {
  set io_share 0.20
  set io_clock ak_clk
} else {
  set io_share 0.30

  # Take unit port delays from a virtual clock late by the unit's own tree
  # Inside ak_pdc the register on the far side of a unit port hangs off the
  # same balanced clock tree as the unit's own registers. Taken from the clock
  # port, every input of a unit layout would arrive early by the whole
  # insertion delay, and hold repair would buffer every input path. The
  # latency is 0 while the clock is ideal, and after clock-tree synthesis
  # syn/cts_latency.tcl sets it to the mean insertion delay of the unit's
  # tree at the slow corner.
  create_clock -name ak_clk_unit -period $clock_period
  set_clock_latency -source 0 [get_clocks ak_clk_unit]
  set io_clock ak_clk_unit
}
set io_max [expr {$clock_period * $io_share}]
set io_min [expr {$clock_period * 0.05}]
set data_inputs [all_inputs -no_clocks]

set_input_delay -max $io_max -clock $io_clock $data_inputs
set_input_delay -min $io_min -clock $io_clock $data_inputs
set_output_delay -max $io_max -clock $io_clock [all_outputs]
set_output_delay -min $io_min -clock $io_clock [all_outputs]
