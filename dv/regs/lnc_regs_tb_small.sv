// Register block testbench at the proof size: three nodes, one home
module lnc_regs_tb_small;

  lnc_regs_tb #(.Cfg(lnc_pkg::FormalCfg)) i_tb ();

endmodule
