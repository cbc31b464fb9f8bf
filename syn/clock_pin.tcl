# Clock pin of a die with pins on every track
place_pin -pin_name clk -layer M5 -location [list $::env(AGD_CLOCK_PIN_X) 0] -force_to_die_boundary
