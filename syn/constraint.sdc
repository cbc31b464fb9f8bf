set clk_period 2500

# CLOCK
create_clock -name core_clock -period $clk_period [get_ports clk]

# I/O CLOCKS
# Inputs launch for setup and outputs are captured at virtual clocks that arrive with the
# insertion delay of our clock tree, because the flops on the far side of a port sit behind the
# same tree. The figures are the earliest sink of agd_reconfig after CTS, 90 ps at WC and 45 ps at
# BC. Source latency is kept when the flow propagates the clocks.
set io_latency_wc 90
set io_latency_bc 45
create_clock -name io_in_clock -period $clk_period
set_clock_latency -source $io_latency_wc [get_clocks io_in_clock]
create_clock -name io_out_clock -period $clk_period
set_clock_latency -source $io_latency_bc [get_clocks io_out_clock]

# PORT BUDGETS
# Each neighbour of a port keeps a fifth of the cycle for its own logic. The minimum delays are
# kept apart from the maximum ones so that hold is checked on every port at both corners.
set input_delay_max [expr {0.2 * $clk_period}]
set input_delay_min $::env(AGD_INPUT_DELAY_MIN)
set output_delay_max [expr {0.2 * $clk_period}]
set output_delay_min -50

# Inputs launch for hold at the clock pin of a register, so that the launch follows our tree at
# each corner. Every sink is at the clock edge while the clock is ideal, and after CTS the flow
# scripts move the reference to the earliest sink (syn/input_hold.tcl).
set data_inputs [all_inputs -no_clocks]
set hold_reference [lindex [all_registers -edge_triggered -clock_pins] 0]
set_input_delay -clock io_in_clock -max $input_delay_max $data_inputs
set_input_delay -clock core_clock -min $input_delay_min -reference_pin $hold_reference \
  -add_delay $data_inputs
set_output_delay -clock io_out_clock -max $output_delay_max [all_outputs]
set_output_delay -clock io_out_clock -min $output_delay_min [all_outputs]
