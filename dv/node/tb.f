-F ../../rtl/node.f
../../rtl/ring/lnc_ring_master.sv
../../rtl/ring/lnc_ring_stop.sv
tb_lnc_node.sv
