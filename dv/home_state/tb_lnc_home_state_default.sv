// Test top: the full-size configuration, whose initialization zeroes 8 MiB
module tb_lnc_home_state_default;
  tb_lnc_home_state_env #(
      .Cfg      (lnc_pkg::DefaultCfg),
      .HomeIndex(1)
  ) u_env ();
endmodule
