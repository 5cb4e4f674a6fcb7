// Bridge testbench with four table entries
module tb_lnc_io_bridge_small;

  tb_lnc_io_bridge #(.Inflight(4)) u_bench ();

endmodule
