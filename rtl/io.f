-F common.f
io/lnc_io_pkg.sv
io/lnc_io_axi_decode.sv
io/lnc_io_axi_slots.sv
io/lnc_io_axi_read.sv
io/lnc_io_axi_write.sv
io/lnc_io_axi.sv
io/lnc_io_bridge_dma_write.sv
io/lnc_io_bridge.sv
