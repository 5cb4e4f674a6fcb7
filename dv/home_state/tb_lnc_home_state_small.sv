// Test top: two homes, a 32-entry cache over 64 entries of a 1 MiB memory
module tb_lnc_home_state_small;
  function automatic lnc_pkg::cfg_t config_of();
    lnc_pkg::cfg_t cfg;
    cfg = lnc_pkg::DefaultCfg;
    cfg.mem_bytes_log2 = 20;
    cfg.state_cache_entries = 32;
    return cfg;
  endfunction

  tb_lnc_home_state_env #(
      .Cfg      (config_of()),
      .HomeIndex(1)
  ) u_env ();
endmodule
