# Lancelet-CRI unit constraints for layout (ASAP7, picoseconds)

set clock_period 2220
set clock_uncertainty 60
set input_max 600
set input_min 40
set output_max 600
set output_min 40

create_clock -name clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty $clock_uncertainty [get_clocks clk]

# Data ports. The reset port gets its delays after placement (reset_delay.tcl),
# because its tree is not buffered before then.
set data_inputs [lsearch -all -inline -not -exact [all_inputs] [get_ports clk_i]]
set data_inputs [lsearch -all -inline -not -exact $data_inputs [get_ports rst_ni]]

set_input_delay -clock clk -max $input_max $data_inputs
set_input_delay -clock clk -min $input_min $data_inputs
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]
