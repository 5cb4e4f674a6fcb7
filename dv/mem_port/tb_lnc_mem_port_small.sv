// Memory-port test with a four-transaction limit, below the tag count
module tb_lnc_mem_port_small;

  function automatic lnc_pkg::cfg_t small_cfg();
    lnc_pkg::cfg_t cfg;
    cfg = lnc_pkg::DefaultCfg;
    cfg.mem_outstanding = 4;
    return cfg;
  endfunction

  tb_lnc_mem_port #(.Cfg(small_cfg())) u_test ();

endmodule
