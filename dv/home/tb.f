-F ../../rtl/home.f
../../rtl/ring/lnc_ring_stop.sv
tb_lnc_home_mem.sv
tb_lnc_home_bench.sv
tb_lnc_home_small.sv
tb_lnc_home_full.sv
