# units are picoseconds and femtofarads, as in the asap7 standard-cell libraries

set clk_period 1739
set input_delay_max 520
set input_delay_min 50
set output_delay_max 520
set output_delay_min -20

create_clock -name clk -period $clk_period [get_ports clk]

set data_inputs [delete_from_list [all_inputs] [get_ports clk]]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2 [all_outputs]

# every port is synchronous to clk, including the synchronous reset
set_input_delay -clock clk -max $input_delay_max $data_inputs
set_input_delay -clock clk -min $input_delay_min $data_inputs

# the negative minimum is the receiving flop's hold time
set_output_delay -clock clk -max $output_delay_max [all_outputs]
set_output_delay -clock clk -min $output_delay_min [all_outputs]
