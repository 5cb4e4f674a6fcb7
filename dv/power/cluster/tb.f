-F ../../../rtl/cluster.f
../tb_lnc_power_node_model.sv
tb_lnc_power_cluster.sv
