-F common.f
home/lnc_mem_port.sv
