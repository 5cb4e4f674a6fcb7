// DMA front-end test with four slots
module tb_lnc_io_axi_small;

  function automatic lnc_pkg::cfg_t small_cfg();
    lnc_pkg::cfg_t cfg;
    cfg = lnc_pkg::DefaultCfg;
    cfg.bridge_inflight = 4;
    return cfg;
  endfunction

  tb_lnc_io_axi #(.Cfg(small_cfg())) u_test ();

endmodule
