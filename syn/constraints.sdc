# CLOCK
# ASAP7 Liberty gives times in ps and loads in fF.
set clock_period 3125
create_clock -name clk -period $clock_period [get_ports clk]

# PORT BUDGETS
set input_delay_max  625
set input_delay_min  50
set output_delay_max 625
set output_delay_min 0

# The reset net is unbuffered until placement, so a budget on rst_n here would
# be timed against one huge fanout. It is left out of the data inputs and gets
# the same budget from port_budget.tcl, which the layout flow sources once the
# clock tree is built.
set data_inputs {}
foreach port [all_inputs -no_clocks] {
  if {[get_name $port] ne "rst_n"} {
    lappend data_inputs $port
  }
}

set_input_delay  -max $input_delay_max  -clock clk $data_inputs
set_input_delay  -min $input_delay_min  -clock clk $data_inputs
set_output_delay -max $output_delay_max -clock clk [all_outputs]
set_output_delay -min $output_delay_min -clock clk [all_outputs]

# PORT ENVIRONMENT
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 2.0 [all_outputs]
