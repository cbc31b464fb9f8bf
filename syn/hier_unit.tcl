source $::env(SCRIPTS_DIR)/load.tcl
load_design 2_1_floorplan.odb 2_1_floorplan.sdc

write_verilog $::env(RESULTS_DIR)/agd_hier_unit.v
