# Allow hold repair more buffers than the flow's default of a fifth of the cells
# (AGD_HOLD_BUFFER_PERCENT, set per unit in config.mk). Inputs launch for hold at the BC
# insertion delay of the smallest clock tree, so at WC a unit with a deeper tree still needs a
# delay buffer on most inputs that it registers directly, and the fake RAM macros ask for 50 ps
# of hold on every pin.
if { [info commands repair_timing_flow] eq "" } {
  rename repair_timing_helper repair_timing_flow
  proc repair_timing_helper { args } {
    repair_timing_flow -max_buffer_percent $::env(AGD_HOLD_BUFFER_PERCENT) {*}$args
  }
}
