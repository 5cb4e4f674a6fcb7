# Reset port delays, once the reset tree is placed and buffered
set reset_port [get_ports rst_ni]
set_input_delay -clock clk -max 600 $reset_port
set_input_delay -clock clk -min 40 $reset_port
