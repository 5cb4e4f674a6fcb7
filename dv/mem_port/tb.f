-F ../../rtl/home.f
tb_mem_port_pkg.sv
tb_axi_mem_slave.sv
tb_lnc_mem_port.sv
tb_lnc_mem_port_small.sv
