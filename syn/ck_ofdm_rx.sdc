# Receive engine timing constraints, in picoseconds as the ASAP7 libraries

set clock_period 1739
set input_max 350
set input_min 50
set output_max 350
set output_min 50

# Create the block clock
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# Constrain data inputs and outputs
set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay -max $input_max -clock clk $data_inputs
set_input_delay -min $input_min -clock clk $data_inputs
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]

# The reset tree is built after placement, so the reset input is not timed here.
set_false_path -from [get_ports rst_n]
