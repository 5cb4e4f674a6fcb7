-F common.f
home/lnc_mem_port.sv
home/lnc_home_state_pkg.sv
home/lnc_home_state_fill.sv
home/lnc_home_state.sv
home/lnc_home_blocks.sv
home/lnc_home_records.sv
home/lnc_home_replies.sv
home/lnc_home.sv
