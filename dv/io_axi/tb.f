-F ../../rtl/io.f
tb_io_axi_pkg.sv
tb_io_ring_model.sv
tb_lnc_io_axi.sv
tb_lnc_io_axi_small.sv
tb_lnc_io_axi_formal.sv
