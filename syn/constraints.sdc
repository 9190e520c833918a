# CLOCK
# ASAP7 Liberty gives times in ps and loads in fF.
set clock_period 3125
create_clock -name clk -period $clock_period [get_ports clk]

# PORT BUDGETS
set input_delay_max  625
set input_delay_min  50
set output_delay_max 625
set output_delay_min 0

# The reset is synchronous, so it is left among the data inputs and gets the
# same budget. Its fanout is unbuffered until placement, which is why no
# reset-specific exception is written here.
set data_inputs [all_inputs -no_clocks]

set_input_delay  -max $input_delay_max  -clock clk $data_inputs
set_input_delay  -min $input_delay_min  -clock clk $data_inputs
set_output_delay -max $output_delay_max -clock clk [all_outputs]
set_output_delay -min $output_delay_min -clock clk [all_outputs]

# PORT ENVIRONMENT
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]
