-F harness.f
lnc_cluster_formal_tb.sv
