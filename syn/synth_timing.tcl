source $::env(SCRIPTS_DIR)/load.tcl
load_design 2_1_floorplan.odb 2_1_floorplan.sdc

# The reset tree is not buffered until placement, so recovery checks are left to the placed
# design and only data pins are timed here.
set sta_recovery_removal_checks_enabled 0

# WORST SETUP PATH
set path_ends [find_timing_paths -path_delay max -scenes WC -group_path_count 1 -sort_by_slack]
if { [llength $path_ends] == 0 } {
  error "no constrained setup path in $::env(DESIGN_NAME)"
}
set worst [lindex $path_ends 0]
set worst_slack [get_property $worst slack]
set start_name [get_full_name [get_property $worst startpoint]]
set end_name [get_full_name [get_property $worst endpoint]]

# LOGIC DEPTH
# Cells whose output lies on the path, without the launching register.
proc path_depth { path_end } {
  set depth 0
  foreach point [get_property $path_end points] {
    set pin [get_property $point pin]
    if { ![get_property $pin is_port] && [get_property $pin direction] == "output" } {
      incr depth
    }
  }
  if { [get_property [get_property $path_end startpoint] is_register_clock] } {
    incr depth -1
  }
  return $depth
}

set depth [path_depth $worst]

# ENDPOINTS UNDER THE MARGIN
# Placement takes slack away, so every endpoint with less than 250 ps is listed. A new search
# frees the path ends of the one before, so nothing above is read from $worst after this.
set margin 250
set near [find_timing_paths -path_delay max -scenes WC -group_path_count 100000 \
  -endpoint_path_count 1 -slack_max $margin -sort_by_slack]

# REPORT
set report [open $::env(REPORTS_DIR)/agd_synth_timing.rpt w]
puts $report "design $::env(DESIGN_NAME)"
puts $report "corner WC"
puts $report "cells [llength [get_cells *]]"
# Rounded down, so that a miss of less than 0.05 ps still reads as negative
puts $report "slack [format %.1f [expr { floor($worst_slack * 10) / 10.0 }]]"
puts $report "startpoint $start_name"
puts $report "endpoint $end_name"
puts $report "depth $depth"
puts $report "near [llength $near]"
puts $report ""
puts $report "Endpoints under $margin ps, worst first (slack, depth, startpoint, endpoint)"
foreach path_end [lrange $near 0 199] {
  puts $report [format "%8.1f %3d %s %s" [get_property $path_end slack] [path_depth $path_end] \
    [get_full_name [get_property $path_end startpoint]] \
    [get_full_name [get_property $path_end endpoint]]]
}
puts $report ""
close $report

sta::redirect_file_append_begin $::env(REPORTS_DIR)/agd_synth_timing.rpt
report_checks -path_delay max -scenes WC -fields {fanout cap slew} -digits 1
report_wns -digits 1
report_tns -digits 1
sta::redirect_file_end
