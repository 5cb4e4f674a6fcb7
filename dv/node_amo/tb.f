../../rtl/pkg/lnc_pkg.sv
../../rtl/pkg/lnc_node_pkg.sv
../../rtl/node/lnc_node_amo.sv
tb_lnc_node_amo.sv
