set clk_period 2500

# CLOCK
create_clock -name core_clock -period $clk_period [get_ports clk]

# I/O CLOCKS
# Ports are timed against virtual clocks that arrive with the insertion delay of our clock tree,
# because the flops of the neighbouring unit sit behind the same tree. The figures are the
# earliest sink of agd_reconfig after CTS, 90 ps at WC and 45 ps at BC. An input launches at the
# WC figure for setup and at the BC one for hold, the corners where those checks bind. Outputs
# are captured at the BC figure, since a range there would put the WC figure on their hold check.
# Source latency is kept when the flow propagates the clocks.
set io_latency_wc 90
set io_latency_bc 45
create_clock -name io_in_clock -period $clk_period
set_clock_latency -source -early $io_latency_bc [get_clocks io_in_clock]
set_clock_latency -source -late $io_latency_wc [get_clocks io_in_clock]
create_clock -name io_out_clock -period $clk_period
set_clock_latency -source $io_latency_bc [get_clocks io_out_clock]

# PORT BUDGETS
# Each neighbour of a port keeps a fifth of the cycle for its own logic. The minimum delays are
# kept apart from the maximum ones so that hold is checked on every port at the fast corner.
set input_delay_max [expr {0.2 * $clk_period}]
set input_delay_min 50
set output_delay_max [expr {0.2 * $clk_period}]
set output_delay_min -50

set data_inputs [all_inputs -no_clocks]
set_input_delay -clock io_in_clock -max $input_delay_max $data_inputs
set_input_delay -clock io_in_clock -min $input_delay_min $data_inputs
set_output_delay -clock io_out_clock -max $output_delay_max [all_outputs]
set_output_delay -clock io_out_clock -min $output_delay_min [all_outputs]
