// Test top: 1 MiB memory, four state-cache entries, eight trackers
module tb_lnc_home_small;
  function automatic lnc_pkg::cfg_t config_of();
    lnc_pkg::cfg_t cfg;
    cfg = lnc_pkg::DefaultCfg;
    cfg.mem_bytes_log2 = 20;
    cfg.state_cache_entries = 4;
    cfg.home_trackers = 8;
    return cfg;
  endfunction

  tb_lnc_home_bench #(.Cfg(config_of())) u_bench ();
endmodule
