-F ../../rtl/power.f
tb_lnc_power_node_model.sv
tb_lnc_power.sv
