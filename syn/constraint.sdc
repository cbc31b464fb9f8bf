set clk_period 2500

# CLOCK
create_clock -name core_clock -period $clk_period [get_ports clk]

# PORT BUDGETS
# Each neighbour of a port keeps a fifth of the cycle for its own logic. The minimum delays are
# kept apart from the maximum ones so that hold is checked on every port at the fast corner.
set input_delay_max [expr {0.2 * $clk_period}]
set input_delay_min 50
set output_delay_max [expr {0.2 * $clk_period}]
set output_delay_min -50

set data_inputs [all_inputs -no_clocks]
set_input_delay -clock core_clock -max $input_delay_max $data_inputs
set_input_delay -clock core_clock -min $input_delay_min $data_inputs
set_output_delay -clock core_clock -max $output_delay_max [all_outputs]
set_output_delay -clock core_clock -min $output_delay_min [all_outputs]
