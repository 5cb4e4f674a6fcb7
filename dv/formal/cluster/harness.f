-F ../../../rtl/cluster.f
+incdir+.
../../common/lnc_reissue_bound_pkg.sv
lnc_cluster_formal_pkg.sv
lnc_cluster_formal_dut.sv
lnc_cluster_checks.sv
lnc_cluster_formal_core.sv
lnc_cluster_formal_memory.sv
lnc_cluster_formal_dma.sv
lnc_cluster_formal.sv
