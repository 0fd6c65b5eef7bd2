# 333 MHz core clock; ASAP7 units are picoseconds.
current_design sav_top

set clock_period 3000
set input_max_delay 600
set input_min_delay 50
set output_max_delay 600
set output_min_delay 50

create_clock -name core_clock -period $clock_period [get_ports clk_i]

set data_inputs [delete_from_list [all_inputs -no_clocks] [get_ports rst_ni]]
set_input_delay -max $input_max_delay -clock core_clock $data_inputs
set_input_delay -min $input_min_delay -clock core_clock $data_inputs
set_output_delay -max $output_max_delay -clock core_clock [all_outputs]
set_output_delay -min $output_min_delay -clock core_clock [all_outputs]

# The reset pin is asynchronous and enters through the synchronizer.
set_false_path -from [get_ports rst_ni]
