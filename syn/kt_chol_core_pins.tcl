# PIN SIDES
# The core is a hard macro of kt_chol_flat, which turns each core so that
# the context pins of all five meet near the middle of the engine. The A'
# rows enter at the top edge, the X rows leave along the bottom edge, and the
# context pins, the clock and the reset sit at the left end of the bottom
# edge.
set load_pins {}
set read_pins {}
set context_pins {}
foreach port [get_ports *] {
  set name [get_name $port]
  if { [string match load_* $name] } {
    lappend load_pins $name
  } elseif { [string match x_rd_* $name] } {
    lappend read_pins $name
  } else {
    lappend context_pins $name
  }
}
set_io_pin_constraint -pin_names $load_pins -region top:*
set_io_pin_constraint -pin_names $read_pins -region bottom:60-360
set_io_pin_constraint -pin_names $context_pins -region bottom:8-50
