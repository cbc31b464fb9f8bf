# Allow hold repair more buffers than the flow's default of a fifth of the cells
# (AGD_HOLD_BUFFER_PERCENT, set per unit in config.mk), because the fake RAM macros ask for 50 ps
# of hold on every pin. Before each repair the inputs are referred to the earliest sink of the
# tree that CTS has built.
source [file join [file dirname [info script]] input_hold.tcl]

if { [info commands repair_timing_flow] eq "" } {
  rename repair_timing_helper repair_timing_flow
  proc repair_timing_helper { args } {
    lassign [agd_refer_input_hold] pin delay earliest_wc earliest_bc
    puts [format "Input hold reference %s, minimum delay %.3f ps, earliest sink %.1f ps at WC\
      and %.1f ps at BC" $pin $delay $earliest_wc $earliest_bc]
    repair_timing_flow -max_buffer_percent $::env(AGD_HOLD_BUFFER_PERCENT) {*}$args
  }
}
