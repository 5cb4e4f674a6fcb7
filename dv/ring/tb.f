-F ../../rtl/ring.f
lnc_ring_tb_pkg.sv
lnc_ring_bench.sv
lnc_ring_tb_full.sv
lnc_ring_tb_formal.sv
