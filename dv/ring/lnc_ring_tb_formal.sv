// Ring testbench at the proof size
module lnc_ring_tb_formal;

  lnc_ring_bench #(.Cfg(lnc_pkg::FormalCfg)) u_bench ();

endmodule
