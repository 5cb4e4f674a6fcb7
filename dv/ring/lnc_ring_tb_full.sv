// Ring testbench at the product size
module lnc_ring_tb_full;

  lnc_ring_bench #(.Cfg(lnc_pkg::DefaultCfg)) u_bench ();

endmodule
