# CLOCK PIN
# The clock pin is placed in the middle of the bottom edge with no other pin
# within 1 um of it. With pins on neighbouring tracks the router could not keep
# the M5 spacing between the clock pin's wire and the next pin.
set clock_pin_clearance 1.0
set block [ord::get_db_block]
set die [$block getDieArea]
set dbu [$block getDefUnits]
set clock_x [expr {([$die xMin] + [$die xMax]) / 2.0 / $dbu}]
set clock_y [expr {[$die yMin] / double($dbu)}]

place_pin -pin_name clk_i -layer $::env(IO_PLACER_V) -location [list $clock_x $clock_y] \
  -force_to_die_boundary
set exclude_start [expr {$clock_x - $clock_pin_clearance}]
set exclude_end [expr {$clock_x + $clock_pin_clearance}]
set ::env(PLACE_PINS_ARGS) [concat [env_var_or_empty PLACE_PINS_ARGS] \
  -exclude bottom:[format %.3f $exclude_start]-[format %.3f $exclude_end]]
