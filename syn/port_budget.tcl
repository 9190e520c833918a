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

set reference_pin ""
set clock_arrival {}
foreach pin [all_registers -clock_pins] {
  set arrival [get_property $pin arrival_min]
  if {$clock_arrival eq "" || $arrival < $clock_arrival} {
    set clock_arrival $arrival
    set reference_pin $pin
  }
}
if {$clock_arrival eq ""} {
  set clock_arrival 0
}
set budget_file [open $::env(REPORTS_DIR)/4_port_budget.txt w]
puts $budget_file "clock_arrival_early $clock_arrival"
close $budget_file

# The reset net is buffered by now, so rst_n gets the budget of the data inputs.
set inputs [all_inputs -no_clocks]
set outputs [all_outputs]

# PER-CORNER BUDGETS
# The earliest arrival is one number over both corners, which is the fast
# corner's. A unit whose tree is much slower at WC than at BC then misses hold
# at WC on every input by that difference. With PORT_BUDGET_PER_CORNER=1 the
# budgets count instead from the clock's arrival at that earliest register
# clock pin in each corner, because a neighbour's register sees the same corner.
if {[env_var_equals PORT_BUDGET_PER_CORNER 1] && $reference_pin ne ""} {
  puts "port budgets count from [get_full_name $reference_pin] in each corner"
  foreach corner $::env(CORNERS) {
    report_clock_latency -corner $corner
  }
  set_input_delay  -max $input_delay_max  -reference_pin $reference_pin -clock clk $inputs
  set_input_delay  -min $input_delay_min  -reference_pin $reference_pin -clock clk $inputs
  set_output_delay -max $output_delay_max -reference_pin $reference_pin -clock clk $outputs
  set_output_delay -min $output_delay_min -reference_pin $reference_pin -clock clk $outputs
} else {
  puts "port budgets moved by the earliest clock arrival, $clock_arrival ps"
  set_input_delay -max [expr {$input_delay_max + $clock_arrival}] -clock clk $inputs
  set_input_delay -min [expr {$input_delay_min + $clock_arrival}] -clock clk $inputs
  set_output_delay -max [expr {$output_delay_max - $clock_arrival}] -clock clk $outputs
  set_output_delay -min [expr {$output_delay_min - $clock_arrival}] -clock clk $outputs
}

# REPAIR
# The flow's own repair after the clock tree is skipped, because it would run
# on the budgets of the ideal clock. It runs here on the moved budgets.
estimate_parasitics -placement
repair_timing_helper
detailed_placement
check_placement -verbose
