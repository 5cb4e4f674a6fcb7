+define+LNC_FORMAL_SMALL_MEMORY
-F harness.f
lnc_cluster_trace_tb.sv
