# The small units take the clock at the middle of the south edge. A unit
# that is much wider (RPA_CLOCK_PIN = center) takes it on an M7 pin over the
# middle of its core, where the chip tree can drop it, because a trunk of
# half the die would make its insertion delay exceed that of the small units
# by more than the partner latency range can hold.
set block [ord::get_db_block]
set die [$block getDieArea]
set core [$block getCoreArea]
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]

if { [info exists ::env(RPA_CLOCK_PIN)] && $::env(RPA_CLOCK_PIN) == "center" } {
  set clock_x [expr {([$core xMin] + [$core xMax]) / 2.0 / $dbu}]
  set clock_y [expr {([$core yMin] + [$core yMax]) / 2.0 / $dbu}]
  place_pin -pin_name clk -layer M7 -location [list $clock_x $clock_y] -pin_size {0.5 0.5}
} else {
  set clock_x [expr {([$die xMin] + [$die xMax]) / 2.0 / $dbu}]
  place_pin -pin_name clk -layer M5 -location [list $clock_x 0] -force_to_die_boundary
}
