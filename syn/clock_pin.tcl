# The clock pin takes the middle of the bottom edge, and no other pin comes within 1 um of
# it, because the router leaves spacing violations between the clock and signal pins placed
# one track apart.
set die_area [[ord::get_db_block] getDieArea]
set dbu [[ord::get_db_block] getDefUnits]
set m5_pitch 48 ;# database units
set clock_track [expr {round(([$die_area xMin] + [$die_area xMax]) / 2.0 / $m5_pitch)}]
set clock_x [expr {$clock_track * $m5_pitch / double($dbu)}]
place_pin -pin_name clk_i -layer M5 -location [list $clock_x 0] -pin_size {0.024 0.084} \
  -force_to_die_boundary
set ::env(PLACE_PINS_ARGS) [concat $::env(PLACE_PINS_ARGS) \
  -exclude bottom:[expr {$clock_x - 1.0}]-[expr {$clock_x + 1.0}]]
