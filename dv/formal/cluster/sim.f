+incdir+.
lnc_cluster_checks.sv
lnc_cluster_sva.sv
lnc_cluster_bind.sv
