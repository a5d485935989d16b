# ak_pdc timing constraints

set clock_period 2222
set clock_port ak_clk

create_clock -name ak_clk -period $clock_period [get_ports $clock_port]

# Port budgets
# The specification gives no board timing, so every port is given 20% of the
# period for the logic outside at most and 5% at least (hold).
set io_max [expr {$clock_period * 0.20}]
set io_min [expr {$clock_period * 0.05}]
set data_inputs [all_inputs -no_clocks]

set_input_delay -max $io_max -clock ak_clk $data_inputs
set_input_delay -min $io_min -clock ak_clk $data_inputs
set_output_delay -max $io_max -clock ak_clk [all_outputs]
set_output_delay -min $io_min -clock ak_clk [all_outputs]
