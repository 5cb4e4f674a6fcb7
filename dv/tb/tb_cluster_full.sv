// The top-level testbench at the product configuration, full 4 GiB memory
module tb_cluster_full;

  tb_cluster #(.Cfg(lnc_pkg::DefaultCfg)) u_tb ();

endmodule
