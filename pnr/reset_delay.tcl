# Reset port delays, once the reset tree is placed and buffered. The reset
# comes from the cluster's synchronizer or, for a node, from the power
# manager's register through an AND gate, so it gets the budget of a
# registered output with room for that gate.
set reset_port [get_ports rst_ni]
set_input_delay -clock clk -max 660 $reset_port
set_input_delay -clock clk -min 40 $reset_port
