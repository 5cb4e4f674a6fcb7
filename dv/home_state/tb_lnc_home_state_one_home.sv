// Test top: one home, 8 entries, two fill slots and pins, a longer update
// window and a one-entry update queue
module tb_lnc_home_state_one_home;
  function automatic lnc_pkg::cfg_t config_of();
    lnc_pkg::cfg_t cfg;
    cfg = lnc_pkg::DefaultCfg;
    cfg.num_homes = 1;
    cfg.mem_bytes_log2 = 18;
    cfg.state_cache_entries = 8;
    return cfg;
  endfunction

  tb_lnc_home_state_env #(
      .Cfg             (config_of()),
      .HomeIndex       (0),
      .NumFills        (2),
      .MaxPins         (2),
      .UpdateWindow    (3),
      .UpdateQueueDepth(1),
      .TagBase         (5)
  ) u_env ();
endmodule
