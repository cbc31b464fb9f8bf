yosys -import

set checkpoint $::env(RESULTS_DIR)/1_1_yosys_canonicalize.rtlil
read_rtlil $checkpoint
hierarchy -top $::env(DESIGN_NAME)

# UNITS AS BLACK BOXES
# The slang frontend refuses to black-box a module with type parameters (the AXI units), so
# the units are emptied after elaboration. The frontend names each module after its
# instance, and the emptied module takes the plain name that the unit's own netlist carries.
# Renaming a module does not retype its instances, and some units sit below agd_status, so the
# instances are retyped in every module and not only in the top.
foreach unit $::env(AGD_UNITS) {
  set modules [tee -q -s result.string select -list-mod "=${unit}\$$::env(DESIGN_NAME).*"]
  set modules [split [string trim $modules] "\n"]
  if { [llength $modules] != 1 } {
    error "expected one instance of $unit, found [llength $modules]"
  }
  set module [lindex $modules 0]
  blackbox =$module
  chtype -set $unit t:$module
  yosys rename $module $unit
}
hierarchy -top $::env(DESIGN_NAME)

write_rtlil $checkpoint
