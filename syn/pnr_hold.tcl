# Allow hold repair more buffers than the flow's default of a fifth of the cells. Every input is
# checked for hold with its 50 ps minimum delay against a clock that reaches the flops through
# the tree, so a unit that registers its inputs directly needs a delay buffer on most of them.
if { [info commands repair_timing_flow] eq "" } {
  rename repair_timing_helper repair_timing_flow
  proc repair_timing_helper { args } {
    repair_timing_flow -max_buffer_percent 60 {*}$args
  }
}
