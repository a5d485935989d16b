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
} else {
  set io_share 0.30
}
set io_max [expr {$clock_period * $io_share}]
set io_min [expr {$clock_period * 0.05}]
set data_inputs [all_inputs -no_clocks]

set_input_delay -max $io_max -clock ak_clk $data_inputs
set_input_delay -min $io_min -clock ak_clk $data_inputs
set_output_delay -max $io_max -clock ak_clk [all_outputs]
set_output_delay -min $io_min -clock ak_clk [all_outputs]
