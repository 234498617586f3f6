# Receive engine timing constraints, in picoseconds as the ASAP7 libraries

set clock_period 1739
set setup_uncertainty 50
set hold_uncertainty 20
set input_max 350
set input_min 50
set output_max 350
set output_min 50

# Create the block clock
create_clock -name clk -period $clock_period [get_ports clk]

# Keep period jitter out of hold
# A hold check compares launch and capture on the same edge, which see skew
# but no period jitter, so hold takes a smaller margin than setup.
set_clock_uncertainty -setup $setup_uncertainty [get_clocks clk]
set_clock_uncertainty -hold $hold_uncertainty [get_clocks clk]

# Time data ports against their neighbours
# Every top takes its data ports on a virtual clock, which the layout keeps at
# the arrival of the block's own clock tree, because the logic that drives and
# loads these ports sits on the same balanced tree: a unit's neighbours in the
# receiver, and the chip logic around the whole receiver. Timed against clk at
# the port instead, every input path of the receiver took about 250 ps of hold
# buffers at the fast corner, which cost the slow corner its setup margin. The
# reset stays on clk at the port, where its release window is specified.
set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set port_clock neighbour_clk
create_clock -name $port_clock -period $clock_period
set_clock_uncertainty -setup $setup_uncertainty [get_clocks $port_clock]
set_clock_uncertainty -hold $hold_uncertainty [get_clocks $port_clock]

# Constrain data inputs and outputs
set_input_delay -max $input_max -clock $port_clock $data_inputs
set_input_delay -min $input_min -clock $port_clock $data_inputs
set_output_delay -max $output_max -clock $port_clock [all_outputs]
set_output_delay -min $output_min -clock $port_clock [all_outputs]

# Constrain the reset release as a data input
set_input_delay -max $input_max -clock clk [get_ports rst_n]
set_input_delay -min $input_min -clock clk [get_ports rst_n]

# Leave the reset out of synthesis timing
# Synthesis sets ck_before_placement. Before placement the reset is one
# unbuffered net to every register, so its recovery and removal slack mean
# nothing there. The layout times rst_n once the net is buffered.
if {[info exists ck_before_placement]} {
  set_false_path -from [get_ports rst_n]
}
