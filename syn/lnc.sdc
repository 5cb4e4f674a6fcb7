# Lancelet-CRI timing constraints (ASAP7, picoseconds)

set clock_period 2220
set clock_uncertainty 60
set input_max 600
set input_min 40
set output_max 600
set output_min 40

create_clock -name clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty $clock_uncertainty [get_clocks clk]

# Data ports only: the reset is synchronized inside the block and its tree
# is not buffered before placement. The units' layouts give the cluster's
# ports the same 600 ps.
set data_inputs [lsearch -all -inline -not -exact [all_inputs] [get_ports clk_i]]
set data_inputs [lsearch -all -inline -not -exact $data_inputs [get_ports rst_ni]]

set_input_delay -clock clk -max $input_max $data_inputs
set_input_delay -clock clk -min $input_min $data_inputs
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]

# The reset input feeds only the synchronizer's asynchronous pins
set_false_path -from [get_ports rst_ni]
