source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

if { [file exists $::env(RESULTS_DIR)/6_final.spef] } {
  read_spef $::env(RESULTS_DIR)/6_final.spef
} else {
  estimate_parasitics -global_routing
}
set_propagated_clock [all_clocks]
source [file join [file dirname [info script]] input_hold.tcl]
lassign [agd_refer_input_hold] hold_pin hold_delay earliest_wc earliest_bc

set report [open $::env(REPORTS_DIR)/agd_pnr_check.rpt w]
puts $report "design $::env(DESIGN_NAME)"
puts $report "commit $::env(AGD_COMMIT)"
puts $report "cells [llength [get_cells *]]"
puts $report "area [sta::format_area [rsz::design_area] 1]"
puts $report "input_hold_reference $hold_pin"
puts $report "input_hold_delay [format %.3f $hold_delay]"
puts $report "earliest_sink_WC [format %.1f $earliest_wc]"
puts $report "earliest_sink_BC [format %.1f $earliest_bc]"

# WORST SLACK PER CORNER
foreach corner {WC BC} {
  foreach {check delay} {setup max hold min} {
    set path_ends [find_timing_paths -path_delay $delay -scenes $corner -group_path_count 1 -sort_by_slack]
    if { [llength $path_ends] == 0 } {
      error "no constrained $check path at $corner"
    }
    puts $report "${check}_$corner [format %.1f [get_property [lindex $path_ends 0] slack]]"
  }
}

# ROUTING
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if { [$net isSpecial] || [$net getSigType] in {POWER GROUND} } {
    continue
  }
  set terminals [expr { [llength [$net getITerms]] + [llength [$net getBTerms]] }]
  if { $terminals > 1 && [$net getWire] == "NULL" } {
    incr unrouted
  }
}
puts $report "unrouted $unrouted"

set drc_report $::env(REPORTS_DIR)/5_route_drc.rpt
if { ![file exists $drc_report] } {
  error "no router DRC report $drc_report"
}
set drc_channel [open $drc_report r]
set drc [regexp -all -line {^\s*violation type:} [read $drc_channel]]
close $drc_channel
puts $report "drc $drc"
close $report

sta::redirect_file_append_begin $::env(REPORTS_DIR)/agd_pnr_check.rpt
foreach corner {WC BC} {
  report_checks -path_delay max -scenes $corner -fields {fanout cap slew} -digits 1
  report_checks -path_delay min -scenes $corner -fields {fanout cap slew} -digits 1
}
sta::redirect_file_end
