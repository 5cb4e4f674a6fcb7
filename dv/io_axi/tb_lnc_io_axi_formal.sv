// DMA front-end test in the proof configuration: two slots, 64 KiB of memory
module tb_lnc_io_axi_formal;

  tb_lnc_io_axi #(.Cfg(lnc_pkg::FormalCfg)) u_test ();

endmodule
