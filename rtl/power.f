-F common.f
power/lnc_power_pkg.sv
power/lnc_power_node.sv
power/lnc_power.sv
