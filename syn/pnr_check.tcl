source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

set spef $::env(RESULTS_DIR)/6_final.spef
if { ![file exists $spef] } {
  error "no extracted parasitics $spef"
}
read_spef $spef
set_propagated_clock [all_clocks]
source [file join [file dirname [info script]] input_hold.tcl]
lassign [agd_refer_input_hold] hold_pin hold_delay earliest_wc earliest_bc

# Slack is rounded down, so that a miss of less than 0.05 ps still reads as negative.
proc slack_text { slack } {
  return [format %.1f [expr { floor($slack * 10) / 10.0 }]]
}

# CONSTRAINT COVERAGE
# An unclocked register, an unconstrained endpoint or a port without its delays would drop out of
# the slack below without a word, so each of them is counted as a constraint issue.
sta::redirect_string_begin
check_setup -verbose -unconstrained_endpoints -no_clock -no_input_delay -no_output_delay -loops \
  -generated_clocks
set setup_issues [string trim [sta::redirect_string_end]]
set issues [expr { $setup_issues eq "" ? 0 : [llength [split $setup_issues "\n"]] }]

# Every data port needs a minimum and a maximum delay of its own, which check_setup does not tell
# apart, so they are read back from the constraints as written.
set sdc_copy $::env(OBJECTS_DIR)/agd_pnr_check.sdc
write_sdc -no_timestamp $sdc_copy
set sdc_channel [open $sdc_copy r]
set sdc_text [read $sdc_channel]
close $sdc_channel
set bounds [dict create]
foreach line [split $sdc_text "\n"] {
  if { [regexp {^set_(input|output)_delay\s.*\[get_ports \{(.*)\}\]\s*$} $line -> direction name] } {
    foreach bound {min max} {
      if { [string first "-$bound" $line] >= 0 || ![regexp -- {-min|-max} $line] } {
        dict set bounds $direction $name $bound 1
      }
    }
  }
}
set port_issues {}
foreach {direction ports} [list input [all_inputs -no_clocks] output [all_outputs]] {
  foreach port $ports {
    set name [get_full_name $port]
    foreach bound {min max} {
      if { ![dict exists $bounds $direction $name $bound] } {
        lappend port_issues "$direction $name has no -$bound delay"
      }
    }
  }
}
incr issues [llength $port_issues]

set report [open $::env(REPORTS_DIR)/agd_pnr_check.rpt.tmp w]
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
    puts $report "${check}_$corner [slack_text [get_property [lindex $path_ends 0] slack]]"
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
# A driver whose extracted net does not reach all its loads is counted as well. A driver with no
# extracted net is not, because the dummy loads of the clock tree leave their outputs open.
sta::redirect_string_begin
report_parasitic_annotation
set annotation [sta::redirect_string_end]
if { ![regexp {Found (\d+) partially unannotated drivers} $annotation -> partial] } {
  error "no parasitic annotation count"
}
incr unrouted $partial
puts $report "unrouted $unrouted"

set drc_report $::env(REPORTS_DIR)/5_route_drc.rpt
if { ![file exists $drc_report] } {
  error "no router DRC report $drc_report"
}
set drc_channel [open $drc_report r]
set drc [regexp -all -line {^\s*violation type:} [read $drc_channel]]
close $drc_channel
puts $report "drc $drc"
puts $report "constraint_issues $issues"
if { $setup_issues ne "" } {
  puts $report $setup_issues
}
foreach issue $port_issues {
  puts $report $issue
}
puts $report ""
close $report

# The report gets its name only once it is whole, so that a check that stops part way leaves none.
sta::redirect_file_append_begin $::env(REPORTS_DIR)/agd_pnr_check.rpt.tmp
foreach corner {WC BC} {
  report_checks -path_delay max -scenes $corner -fields {fanout cap slew} -digits 1
  report_checks -path_delay min -scenes $corner -fields {fanout cap slew} -digits 1
}
sta::redirect_file_end
file rename -force $::env(REPORTS_DIR)/agd_pnr_check.rpt.tmp $::env(REPORTS_DIR)/agd_pnr_check.rpt
