# PORT BUDGETS AFTER THE CLOCK TREE
# The budgets of constraints.sdc are taken from the ideal clock. Every port of
# a unit meets a register of a neighbouring unit on the same clock tree, so
# once the tree is built the budgets are moved by the earliest clock arrival at
# the unit's own registers. Without the move every input would miss hold by
# the whole insertion delay, and the repair would put a delay chain on each.
# The numbers are those of constraints.sdc.
set input_delay_max  625
set input_delay_min  50
set output_delay_max 625
set output_delay_min 0

set clock_arrival {}
foreach pin [all_registers -clock_pins] {
  set arrival [get_property $pin arrival_min]
  if {$clock_arrival eq "" || $arrival < $clock_arrival} {
    set clock_arrival $arrival
  }
}
if {$clock_arrival eq ""} {
  set clock_arrival 0
}
puts "port budgets moved by the earliest clock arrival, $clock_arrival ps"
set budget_file [open $::env(REPORTS_DIR)/4_port_budget.txt w]
puts $budget_file "clock_arrival_early $clock_arrival"
close $budget_file

# The reset net is buffered by now, so rst_n gets the budget of the data inputs.
set inputs [all_inputs -no_clocks]
set_input_delay -max [expr {$input_delay_max + $clock_arrival}] -clock clk $inputs
set_input_delay -min [expr {$input_delay_min + $clock_arrival}] -clock clk $inputs
set_output_delay -max [expr {$output_delay_max - $clock_arrival}] -clock clk [all_outputs]
set_output_delay -min [expr {$output_delay_min - $clock_arrival}] -clock clk [all_outputs]

# REPAIR
# The flow's own repair after the clock tree is skipped, because it would run
# on the budgets of the ideal clock. It runs here on the moved budgets.
estimate_parasitics -placement
repair_timing_helper
detailed_placement
check_placement -verbose
