-F ../../rtl/io.f
../../rtl/ring/lnc_ring_stop.sv
../../rtl/ring/lnc_ring_master.sv
tb_lnc_io_bridge.sv
tb_lnc_io_bridge_small.sv
