# Clock pin in the middle of the bottom edge, with no other pin within 1 um of it
set block [ord::get_db_block]
set die [$block getDieArea]
set dbu [$block getDefUnits]
set middle [expr { ([$die xMin] + [$die xMax]) / 2.0 / $dbu }]
set bottom [expr { [$die yMin] / double($dbu) }]
place_pin -pin_name clk -layer M5 -location [list $middle $bottom] -force_to_die_boundary
append ::env(PLACE_PINS_ARGS) [format " -exclude bottom:%.3f-%.3f" [expr { $middle - 1 }] \
  [expr { $middle + 1 }]]
