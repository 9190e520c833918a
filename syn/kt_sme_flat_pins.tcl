# PORT SIDES
# Every data input feeds registers straight, and its hold budget is taken
# from the earliest clock arrival in the unit. Inputs therefore sit on the
# bottom edge and the lower halves of the sides, next to the clock port, so
# that the registers behind them are on short branches of the tree. Outputs
# take the top edge.
proc port_names { pattern direction } {
  set names {}
  foreach port [get_ports $pattern] {
    if { [get_property $port direction] eq $direction } {
      lappend names [get_property $port name]
    }
  }
  return $names
}

set die [[ord::get_db_block] getDieArea]
set dbu [[ord::get_db_block] getDbUnitsPerMicron]
set die_width [expr {[$die dx] / double($dbu)}]
set die_height [expr {[$die dy] / double($dbu)}]
set low_half [format %.0f [expr {$die_height / 2.0}]]

place_pin -pin_name clk -layer $::env(IO_PLACER_V) \
  -location [list [expr {$die_width / 2.0}] 0] -force_to_die_boundary

set_io_pin_constraint -pin_names [concat [port_names ctx_* input] [port_names rst_n input] \
  [port_names *_ready input]] -region bottom:*
set_io_pin_constraint -pin_names [port_names mat_* input] -region left:0-$low_half
set_io_pin_constraint -pin_names [port_names req_* input] -region right:0-$low_half
set_io_pin_constraint -direction output -region top:*
