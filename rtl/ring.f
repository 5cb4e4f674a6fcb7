-F common.f
ring/lnc_ring_stop.sv
ring/lnc_ring_master.sv
