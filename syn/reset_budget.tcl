# RESET BUDGET
# The placer has buffered the reset net by now, so rst_n is timed from here on
# with the budget of the data inputs in constraints.sdc. A unit without a
# reset (the demapper lane) has no such port.
set reset_port [get_ports -quiet rst_n]
if {[llength $reset_port] > 0} {
  set_input_delay -max 625 -clock clk $reset_port
  set_input_delay -min 50 -clock clk $reset_port
}
