source $::env(SCRIPTS_DIR)/load.tcl
source $::env(SCRIPTS_DIR)/read_liberty.tcl

# LINK
read_lef $::env(TECH_LEF)
read_lef $::env(SC_LEF)
foreach lef $::env(ADDITIONAL_LEFS) {
  read_lef $lef
}
foreach netlist $::env(AGD_UNIT_NETLISTS) {
  if { ![file exists $netlist] } {
    error "missing unit netlist $netlist"
  }
  read_verilog $netlist
}
read_verilog $::env(RESULTS_DIR)/1_2_yosys.v
link_design $::env(DESIGN_NAME)

# Every cell must have a Liberty view, or its paths would silently go untimed.
set missing 0
foreach cell [get_cells *] {
  if { [llength [get_lib_cells -quiet -of_objects $cell]] == 0 } {
    incr missing
  }
}
if { $missing > 0 } {
  error "$missing cells without a Liberty view"
}

read_sdc $::env(SDC_FILE)
source $::env(PLATFORM_DIR)/setRC.tcl

# The design is in memory, so load_design in the shared report returns at once.
source [file join [file dirname [info script]] synth_timing.tcl]
