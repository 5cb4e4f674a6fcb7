// The top-level testbench at the proof configuration
module tb_cluster_formal;

  tb_cluster #(.Cfg(lnc_pkg::FormalCfg)) u_tb ();

endmodule
