+define+BLOCK_BOUND
-F ../../../../rtl/ring.f
+incdir+..
../lnc_ring_formal.sv
lnc_ring_bound_tb.sv
