// Test top: two homes, a 512-entry cache over 1,024 entries of a 16 MiB memory
module tb_lnc_home_state_large;
  function automatic lnc_pkg::cfg_t config_of();
    lnc_pkg::cfg_t cfg;
    cfg = lnc_pkg::DefaultCfg;
    cfg.mem_bytes_log2 = 24;
    return cfg;
  endfunction

  tb_lnc_home_state_env #(
      .Cfg      (config_of()),
      .HomeIndex(0)
  ) u_env ();
endmodule
