-F common.f
home/lnc_home_state_pkg.sv
home/lnc_home_state_fill.sv
home/lnc_home_state.sv
